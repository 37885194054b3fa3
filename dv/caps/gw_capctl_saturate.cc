#include <cstdint>
#include <cstdio>

#include "Vgw_capctl_saturate.h"
#include "verilated.h"

namespace {

constexpr uint32_t kFirstEpoch = 1000;
constexpr uint32_t kLongEpoch = (1u << 30) + 16;  // 4 * kLongEpoch is 2^32 + 64
constexpr uint32_t kInitLevel = 40;
constexpr uint32_t kStep = 8;

Vgw_capctl_saturate* top;
int errors;

void tick() {
  top->i_clk = 1;
  top->eval();
  top->i_clk = 0;
  top->eval();
}

void expect(uint32_t seen, uint32_t expected, const char* what) {
  std::printf("[capctl saturate] %s: expected %u seen %u\n", what, expected, seen);
  if (seen != expected) errors++;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vgw_capctl_saturate;
  top->i_clk = 0;
  top->i_rst_n = 0;
  top->i_epoch = 0;
  top->i_commit_all = 0;
  top->eval();
  tick();
  tick();
  top->i_rst_n = 1;

  // with EPOCH 0 the mode write applies at once, and global mode starts with a first epoch
  tick();
  tick();
  tick();
  expect(top->o_level, kInitLevel, "global mode at LEVEL_INIT");

  // a first epoch of 4 commits a cycle stores 4000 and steps up
  top->i_commit_all = 1;
  top->i_epoch = kFirstEpoch;
  uint32_t waited = 0;
  while (top->o_level == kInitLevel && waited < kFirstEpoch + 8) {
    tick();
    waited++;
  }
  expect(top->o_level, kInitLevel + kStep, "first epoch steps");

  // A saturated total of 2^32 - 1 is an improvement on 4000 and steps again. A total that
  // wrapped would be 64, below the stored total, and would hold the level for a grace period.
  top->i_epoch = kLongEpoch;
  for (uint64_t n = 0; n < kLongEpoch + 8; n++) tick();
  expect(top->o_level, kInitLevel + 2 * kStep, "saturated total steps");

  std::printf("[capctl saturate] %s, %d errors\n", errors ? "FAIL" : "PASS", errors);
  top->final();
  delete top;
  return errors ? 1 : 0;
}
