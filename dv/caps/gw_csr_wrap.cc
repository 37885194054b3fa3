#include <cstdint>
#include <cstdio>

#include "Vgw_csr.h"
#include "verilated.h"

namespace {

constexpr int kCommitWidth = 4;
constexpr int kCommitBits = 61;  // commit_t of the full build
constexpr int kThread = 2;
constexpr uint32_t kCommitted = 0x100 + 0x40 * kThread + 0x20;

Vgw_csr* top;
int errors;

void set_bit(int bit, bool value) {
  uint32_t& word = top->i_commit[bit / 32];
  uint32_t mask = 1u << (bit % 32);
  word = value ? (word | mask) : (word & ~mask);
}

void drive_commits(bool on) {
  for (int slot = 0; slot < kCommitWidth; slot++) {
    int msb = kCommitBits * slot + kCommitBits - 1;
    set_bit(msb, on);
    set_bit(msb - 1, (kThread >> 1) & 1);
    set_bit(msb - 2, kThread & 1);
  }
}

void tick() {
  top->i_clk = 1;
  top->eval();
  top->i_clk = 0;
  top->eval();
}

// setup and access phase, the value is sampled before the access edge
uint32_t read(uint32_t addr) {
  top->i_psel = 1;
  top->i_penable = 0;
  top->i_pwrite = 0;
  top->i_paddr = addr;
  top->eval();
  tick();
  top->i_penable = 1;
  top->eval();
  uint32_t data = top->o_prdata;
  if (!top->o_pready || top->o_pslverr) {
    std::printf("[csr wrap] read %03x: o_pready %d o_pslverr %d\n", addr, top->o_pready, top->o_pslverr);
    errors++;
  }
  tick();
  top->i_psel = 0;
  top->i_penable = 0;
  top->eval();
  return data;
}

void expect(uint32_t seen, uint32_t expected, const char* what) {
  std::printf("[csr wrap] %s: expected %08x seen %08x\n", what, expected, seen);
  if (seen != expected) errors++;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vgw_csr;
  top->i_clk = 0;
  top->i_rst_n = 0;
  top->eval();
  tick();
  tick();
  top->i_rst_n = 1;

  // 2^30 - 2 cycles leave 0xfffffff8, the read's setup edge adds 4 more
  drive_commits(true);
  for (uint64_t n = 0; n < (1ull << 30) - 2; n++) tick();
  expect(read(kCommitted), 0xfffffffcu, "COMMITTED just before the wrap");

  // the access edge above wrapped it to zero
  drive_commits(false);
  expect(read(kCommitted), 0, "COMMITTED after the wrap");
  drive_commits(true);
  tick();
  tick();
  drive_commits(false);
  expect(read(kCommitted), 8, "COMMITTED counts on after the wrap");

  std::printf("[csr wrap] %s, %d errors\n", errors ? "FAIL" : "PASS", errors);
  top->final();
  delete top;
  return errors ? 1 : 0;
}
