#pragma once

#include <map>
#include <string>
#include <vector>

#include "tb_env.h"

namespace gwtb {

// per-thread programs taken from commit logs, with the memory image of each ELF
class IssProgram : public ProgramSource {
 public:
  explicit IssProgram(const Config &cfg);
  bool fetch(int thread, int64_t index, ProgOp &op) override;
  void reset() override {}
  uint64_t initial_reg(int, bool, int) override { return 0; }
  uint8_t initial_mem(int thread, uint64_t addr) override;
  size_t length(int thread) const { return ops_[thread].size(); }

 private:
  void load(int thread, const std::string &log_path);
  void load_elf(int thread, const std::string &path);

  std::vector<ProgOp> ops_[NUM_THREADS];
  std::map<uint64_t, std::vector<uint8_t>> image_[NUM_THREADS];
};

bool memory_shape(uint32_t insn, unsigned &size, bool &sign_extend, bool &nan_box);

}  // namespace gwtb
