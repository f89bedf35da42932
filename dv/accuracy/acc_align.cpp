#include <cstdint>
#include <cstdio>
#include <vector>

#include "model_top.h"

using namespace cuwb;

namespace {

// offset of a chip that the aligner skipped
const int32_t ABSENT = INT32_MIN;

bool write_all(const char* path, const void* data, size_t size, size_t count) {
  std::FILE* file = std::fopen(path, "wb");
  if (!file) return false;
  bool written = std::fwrite(data, size, count, file) == count;
  return std::fclose(file) == 0 && written;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: acc_align STIM_DIR CHIP_FILE TABLE_FILE\n");
    return 2;
  }
  Model m;
  if (!m.run(argv[1], 0)) {
    std::printf("model error: %s\n", m.error.c_str());
    return 1;
  }

  // The aligned sample 2c + s of chip c is front-end sample 2c + s + offset.
  std::vector<int32_t> offset;
  for (int64_t t = 0; t < int64_t(m.stream.size()); ++t) {
    const Smp& smp = m.stream[t];
    if (!smp.valid) continue;
    if (offset.size() <= smp.chip) offset.resize(smp.chip + 1, ABSENT);
    if (offset[smp.chip] != ABSENT) {
      std::printf("model error: chip %u presented twice\n", smp.chip);
      return 1;
    }
    offset[smp.chip] = m.fe.slip(t);
  }

  if (!write_all(argv[2], offset.data(), sizeof(int32_t), offset.size()) ||
      !write_all(argv[3], m.fe.table_index.data(), sizeof(uint16_t), m.fe.table_index.size())) {
    std::printf("model error: cannot write the alignment\n");
    return 1;
  }
  std::printf("chips %zu samples %zu discarded %lld late %lld\n", offset.size(), m.fe.table_index.size(),
              (long long)m.corr.discarded, (long long)m.feed.late);
  return 0;
}
