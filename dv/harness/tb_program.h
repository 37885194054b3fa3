#pragma once

#include <vector>

#include "tb_env.h"

namespace gwtb {

uint64_t op_result(int thread, uint64_t key, int cls, const AReg src_reg[3], const uint64_t src[3]);
uint64_t op_offset(uint64_t base, uint64_t imm, unsigned size);
uint64_t initial_reg_value(int thread, bool fp, int areg);
uint8_t initial_mem_byte(int thread, uint64_t offset);
void random_op(Rng &rng, const Config &cfg, ProgOp &op, bool junk, int cls = -1);

// registers and memory of one thread as its program is written, in program order
struct ProgramState {
  void reset(int thread);
  // sets the expected source values and result of op, then applies it
  void evaluate(int thread, ProgOp &op);

  uint64_t reg[2][ARCH_REGS];
  std::vector<uint8_t> mem;
};

// random programs whose semantics the reference model can evaluate
class RandomProgram : public ProgramSource {
 public:
  explicit RandomProgram(const Config &cfg);
  bool fetch(int thread, int64_t index, ProgOp &op) override;
  void reset() override;
  uint64_t initial_reg(int thread, bool fp, int areg) override { return initial_reg_value(thread, fp, areg); }
  uint8_t initial_mem(int thread, uint64_t offset) override { return initial_mem_byte(thread, offset); }

 private:
  void generate(int thread);

  Config cfg_;
  Config tcfg_[NUM_THREADS];
  uint64_t generation_ = 0;
  Rng rng_[NUM_THREADS];
  uint8_t branch_quad_[NUM_THREADS] = {};
  std::vector<ProgOp> ops_[NUM_THREADS];
  ProgramState state_[NUM_THREADS];
};

}  // namespace gwtb
