#include <fstream>
#include <sstream>

#include "model_common.h"

namespace cuwb {

bool Stimulus::load(const std::string& dir) {
  adc.clear();
  sts.clear();
  truth.clear();
  regs = RegFile();
  error.clear();

  // register writes
  std::ifstream reg_file(dir + "/regs.txt");
  if (!reg_file) {
    error = "cannot open " + dir + "/regs.txt";
    return false;
  }
  std::string line;
  while (std::getline(reg_file, line)) {
    std::istringstream fields(line);
    std::string addr_text;
    std::string data_text;
    if (!(fields >> addr_text >> data_text) || addr_text[0] == '#') continue;
    regs.write(int(std::stoul(addr_text, nullptr, 16)), uint32_t(std::stoul(data_text, nullptr, 16)));
  }

  // adc pairs, one per chip
  std::ifstream adc_file(dir + "/adc.txt");
  if (!adc_file) {
    error = "cannot open " + dir + "/adc.txt";
    return false;
  }
  while (std::getline(adc_file, line)) {
    std::istringstream fields(line);
    AdcChip chip;
    int sat_flag = 0;
    if (!(fields >> chip.i0 >> chip.q0 >> chip.i1 >> chip.q1 >> sat_flag >> chip.gain)) continue;
    chip.sat = sat_flag != 0;
    adc.push_back(chip);
  }

  // polarity words
  std::ifstream sts_file(dir + "/sts.txt");
  if (sts_file) {
    while (std::getline(sts_file, line)) {
      std::istringstream fields(line);
      std::string data_text;
      int last = 0;
      if (!(fields >> data_text >> last) || data_text[0] == '#') continue;
      sts.push_back({uint32_t(std::stoul(data_text, nullptr, 16)), last != 0});
    }
  }

  // channel truth, kept for the driver only
  std::ifstream truth_file(dir + "/truth.txt");
  while (truth_file && std::getline(truth_file, line)) {
    std::istringstream fields(line);
    std::string key;
    std::string value;
    if (fields >> key >> value) truth[key] = value;
  }
  return true;
}

}  // namespace cuwb
