#include <cstdint>
#include <cstdio>

#include "gw_regs.h"

namespace {

int checks;
int errors;

void expect(const char* name, uint32_t header, uint32_t spec) {
  checks++;
  if (header != spec) {
    errors++;
    std::printf("[gw_regs.h] %s: header %#x, specification %#x\n", name, header, spec);
  }
}

}  // namespace

int main() {
  // configuration offsets
  expect("GW_CTRL", GW_CTRL, 0x000);
  expect("GW_LEVEL_LOW", GW_LEVEL_LOW, 0x004);
  expect("GW_LEVEL_HIGH", GW_LEVEL_HIGH, 0x008);
  expect("GW_LEVEL_STEP", GW_LEVEL_STEP, 0x00C);
  expect("GW_LEVEL_INIT", GW_LEVEL_INIT, 0x010);
  expect("GW_EPOCH", GW_EPOCH, 0x014);
  expect("GW_THRESHOLD", GW_THRESHOLD, 0x018);
  expect("GW_GRACE", GW_GRACE, 0x01C);
  expect("GW_MISS_LEVEL", GW_MISS_LEVEL, 0x020);
  expect("GW_MISS_HOLD", GW_MISS_HOLD, 0x024);
  expect("GW_MISS_DELAY", GW_MISS_DELAY, 0x028);
  expect("GW_STARVE_LIMIT", GW_STARVE_LIMIT, 0x02C);
  expect("GW_RATIO0", GW_RATIO0, 0x030);
  expect("GW_RATIO1", GW_RATIO1, 0x034);
  expect("GW_SETTLE", GW_SETTLE, 0x038);
  expect("GW_GUARD", GW_GUARD, 0x03C);
  expect("GW_TRIAL", GW_TRIAL, 0x050);
  expect("GW_ID", GW_ID, 0x0FC);

  // per-thread blocks
  for (uint32_t t = 0; t < 4; t++) {
    uint32_t base = 0x100 + 0x40 * t;
    expect("GW_FIXED_LEVEL(t)", GW_FIXED_LEVEL(t), 0x040 + 4 * t);
    expect("GW_THREAD_BASE(t)", GW_THREAD_BASE(t), base);
    expect("GW_LEVEL(t)", GW_LEVEL(t), base + 0x00);
    expect("GW_OCC_INT(t)", GW_OCC_INT(t), base + 0x04);
    expect("GW_OCC_FP(t)", GW_OCC_FP(t), base + 0x08);
    expect("GW_OCC_ROB(t)", GW_OCC_ROB(t), base + 0x0C);
    expect("GW_OCC_SCHED(t)", GW_OCC_SCHED(t), base + 0x10);
    expect("GW_OCC_LQ(t)", GW_OCC_LQ(t), base + 0x14);
    expect("GW_OCC_SQ(t)", GW_OCC_SQ(t), base + 0x18);
    expect("GW_OCC_CKPT(t)", GW_OCC_CKPT(t), base + 0x1C);
    expect("GW_COMMITTED(t)", GW_COMMITTED(t), base + 0x20);
    expect("GW_STALL_CAP(t)", GW_STALL_CAP(t), base + 0x24);
    expect("GW_STALL_POOL(t)", GW_STALL_POOL(t), base + 0x28);
    expect("GW_STALL_CKPT(t)", GW_STALL_CKPT(t), base + 0x2C);
    expect("GW_STALL_SLOT(t)", GW_STALL_SLOT(t), base + 0x30);
  }

  // fields
  expect("GW_CTRL_MODE_MASK", GW_CTRL_MODE_MASK, 0x3);
  expect("GW_CTRL_MODE_FIXED", GW_CTRL_MODE_FIXED, 0);
  expect("GW_CTRL_MODE_GLOBAL", GW_CTRL_MODE_GLOBAL, 1);
  expect("GW_CTRL_MODE_THREAD", GW_CTRL_MODE_THREAD, 2);
  expect("GW_CTRL_GATE_MISS_EN", GW_CTRL_GATE_MISS_EN, 1u << 4);
  expect("GW_CTRL_MISS_HOLD_EN", GW_CTRL_MISS_HOLD_EN, 1u << 5);
  expect("GW_RATIO0_INT_SHIFT", GW_RATIO0_INT_SHIFT, 0);
  expect("GW_RATIO0_FP_SHIFT", GW_RATIO0_FP_SHIFT, 8);
  expect("GW_RATIO0_ROB_SHIFT", GW_RATIO0_ROB_SHIFT, 16);
  expect("GW_RATIO0_SCHED_SHIFT", GW_RATIO0_SCHED_SHIFT, 24);
  expect("GW_RATIO1_LQ_SHIFT", GW_RATIO1_LQ_SHIFT, 0);
  expect("GW_RATIO1_SQ_SHIFT", GW_RATIO1_SQ_SHIFT, 8);
  expect("GW_RATIO1_CKPT_SHIFT", GW_RATIO1_CKPT_SHIFT, 16);
  expect("GW_RATIO_MASK", GW_RATIO_MASK, 0xFF);
  expect("GW_LEVEL_MASK", GW_LEVEL_MASK, 0x1FF);
  expect("GW_GUARD_SHIFT_SHIFT", GW_GUARD_SHIFT_SHIFT, 0);
  expect("GW_GUARD_SHIFT_MASK", GW_GUARD_SHIFT_MASK, 0x1F);
  expect("GW_GUARD_SLACK_SHIFT", GW_GUARD_SLACK_SHIFT, 16);
  expect("GW_GUARD_SLACK_MASK", GW_GUARD_SLACK_MASK, 0xFFFF);
  expect("GW_TRIAL_PAIRS_SHIFT", GW_TRIAL_PAIRS_SHIFT, 0);
  expect("GW_TRIAL_PAIRS_MASK", GW_TRIAL_PAIRS_MASK, 0xF);
  expect("GW_TRIAL_BAR_SHIFT_SHIFT", GW_TRIAL_BAR_SHIFT_SHIFT, 8);
  expect("GW_TRIAL_BAR_SHIFT_MASK", GW_TRIAL_BAR_SHIFT_MASK, 0x1F);
  expect("GW_ID_VALUE", GW_ID_VALUE, 0x47570100);

  // reset values
  expect("GW_CTRL_RESET", GW_CTRL_RESET, 0x32);
  expect("GW_LEVEL_LOW_RESET", GW_LEVEL_LOW_RESET, 8);
  expect("GW_LEVEL_HIGH_RESET", GW_LEVEL_HIGH_RESET, 128);
  expect("GW_LEVEL_STEP_RESET", GW_LEVEL_STEP_RESET, 8);
  expect("GW_LEVEL_INIT_RESET", GW_LEVEL_INIT_RESET, 40);
  expect("GW_EPOCH_RESET", GW_EPOCH_RESET, 4096);
  expect("GW_THRESHOLD_RESET", GW_THRESHOLD_RESET, 300);
  expect("GW_GRACE_RESET", GW_GRACE_RESET, 5);
  expect("GW_MISS_LEVEL_RESET", GW_MISS_LEVEL_RESET, 8);
  expect("GW_MISS_HOLD_RESET", GW_MISS_HOLD_RESET, 64);
  expect("GW_MISS_DELAY_RESET", GW_MISS_DELAY_RESET, 48);
  expect("GW_STARVE_LIMIT_RESET", GW_STARVE_LIMIT_RESET, 16);
  expect("GW_RATIO0_RESET", GW_RATIO0_RESET, 0x040C0408);
  expect("GW_RATIO1_RESET", GW_RATIO1_RESET, 0x00010304);
  expect("GW_SETTLE_RESET", GW_SETTLE_RESET, 1024);
  expect("GW_GUARD_RESET", GW_GUARD_RESET, 0x01800003);
  expect("GW_TRIAL_RESET", GW_TRIAL_RESET, 0x00000602);
  expect("GW_FIXED_LEVEL_RESET", GW_FIXED_LEVEL_RESET, 40);

  // the reset fields agree with the CTRL and RATIO field layout
  expect("CTRL reset mode", GW_CTRL_RESET & GW_CTRL_MODE_MASK, GW_CTRL_MODE_THREAD);
  expect("RATIO0 reset INT", (GW_RATIO0_RESET >> GW_RATIO0_INT_SHIFT) & GW_RATIO_MASK, 8);
  expect("RATIO0 reset FP", (GW_RATIO0_RESET >> GW_RATIO0_FP_SHIFT) & GW_RATIO_MASK, 4);
  expect("RATIO0 reset ROB", (GW_RATIO0_RESET >> GW_RATIO0_ROB_SHIFT) & GW_RATIO_MASK, 12);
  expect("RATIO0 reset SCHED", (GW_RATIO0_RESET >> GW_RATIO0_SCHED_SHIFT) & GW_RATIO_MASK, 4);
  expect("RATIO1 reset LQ", (GW_RATIO1_RESET >> GW_RATIO1_LQ_SHIFT) & GW_RATIO_MASK, 4);
  expect("RATIO1 reset SQ", (GW_RATIO1_RESET >> GW_RATIO1_SQ_SHIFT) & GW_RATIO_MASK, 3);
  expect("RATIO1 reset CKPT", (GW_RATIO1_RESET >> GW_RATIO1_CKPT_SHIFT) & GW_RATIO_MASK, 1);
  expect("GUARD reset SHIFT", (GW_GUARD_RESET >> GW_GUARD_SHIFT_SHIFT) & GW_GUARD_SHIFT_MASK, 3);
  expect("GUARD reset SLACK", (GW_GUARD_RESET >> GW_GUARD_SLACK_SHIFT) & GW_GUARD_SLACK_MASK, 384);
  expect("TRIAL reset PAIRS", (GW_TRIAL_RESET >> GW_TRIAL_PAIRS_SHIFT) & GW_TRIAL_PAIRS_MASK, 2);
  expect("TRIAL reset BAR_SHIFT", (GW_TRIAL_RESET >> GW_TRIAL_BAR_SHIFT_SHIFT) & GW_TRIAL_BAR_SHIFT_MASK, 6);

  std::printf("[gw_regs.h] %d checks, %d errors, %s\n", checks, errors, errors ? "FAIL" : "PASS");
  return errors ? 1 : 0;
}
