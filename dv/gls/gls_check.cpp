#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "cuwb_model.h"

namespace {

// unknown or high-impedance digits do not parse as hex
bool parse_hex(const char* text, unsigned& value) {
  char* end = nullptr;
  value = unsigned(std::strtoul(text, &end, 16));
  return *text != '\0' && *end == '\0';
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: gls_check STIM_DIR DUMP\n");
    return 2;
  }
  FILE* dump = std::fopen(argv[2], "r");
  if (!dump) {
    std::printf("RESULT FAIL cannot open %s\n", argv[2]);
    return 1;
  }

  // the START time comes first, because the model needs it before any compare
  char line[256];
  long long t0 = -1;
  int tb_errors = -1;
  int beats_sent = -1, beats_taken = -1;
  while (std::fgets(line, sizeof line, dump)) {
    std::sscanf(line, "t0 %lld", &t0);
    std::sscanf(line, "errors %d", &tb_errors);
    std::sscanf(line, "beats %d %d", &beats_sent, &beats_taken);
  }
  if (t0 < 0 || tb_errors < 0) {
    std::printf("RESULT FAIL %s is incomplete\n", argv[2]);
    return 1;
  }
  if (cuwb_model_run(argv[1], t0) != 0) {
    std::printf("RESULT FAIL model: %s\n", cuwb_model_error());
    return 1;
  }

  int checks = 0, errors = tb_errors;
  auto compare = [&](const char* what, unsigned expected, const char* got_text, unsigned mask) {
    unsigned got = 0;
    ++checks;
    bool known = parse_hex(got_text, got);
    if (known && (got & mask) == (expected & mask)) return;
    ++errors;
    std::printf("MISMATCH %s: expected 0x%08x, got %s\n", what, expected & mask, got_text);
  };

  ++checks;
  if (beats_taken != beats_sent) {
    ++errors;
    std::printf("MISMATCH polarity beats taken: expected %d, got %d\n", beats_sent, beats_taken);
  }

  std::rewind(dump);
  while (std::fgets(line, sizeof line, dump)) {
    unsigned addr = 0, mask = 0;
    int field = 0, tap = 0;
    char got[64];
    char what[64];
    if (std::sscanf(line, "reg %x %x %63s", &addr, &mask, got) == 3) {
      unsigned expected = addr == 0x010 ? unsigned(cuwb_model_events()) : cuwb_model_reg(int(addr));
      std::snprintf(what, sizeof what, "register 0x%03x", addr);
      compare(what, expected, got, mask);
    } else if (std::sscanf(line, "cir 1 %d %d %63s", &field, &tap, got) == 3) {
      std::snprintf(what, sizeof what, "STS CIR field %d tap %d", field, tap);
      compare(what, cuwb_model_cir(1, field, tap), got, 0xFFFFFFFFu);
    }
  }
  std::fclose(dump);

  if (errors == 0 && checks > 1)
    std::printf("RESULT PASS gls-top checks %d\n", checks);
  else
    std::printf("RESULT FAIL gls-top checks %d errors %d\n", checks, errors);
  return errors == 0 && checks > 1 ? 0 : 1;
}
