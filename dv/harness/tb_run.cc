#include <algorithm>
#include <cstdio>
#include <cstring>
#include <type_traits>

#include "Vgw_tb_top.h"
#include "gw_regs.h"
#include "tb_caps.h"
#include "tb_directed.h"
#include "tb_env.h"
#include "tb_invariants.h"
#include "verilated.h"

namespace gwtb {

namespace {

enum ApbKind { APB_WRITE, APB_EXPECT, APB_ERROR, APB_OCC, APB_LEVEL, APB_COMMITTED, APB_PRINT };
const char *stall_name[4] = {"STALL_CAP", "STALL_POOL", "STALL_CKPT", "STALL_SLOT"};
enum Res { RES_INT, RES_FP, RES_ROB, RES_SCHED, RES_LQ, RES_SQ, RES_CKPT, NUM_RES };
const char *res_name[NUM_RES] = {"INT", "FP", "ROB", "SCHED", "LQ", "SQ", "CKPT"};
const uint32_t res_offset[NUM_RES] = {0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C};
const int res_size[NUM_RES] = {INT_POOL, FP_POOL, ROB_ENTRIES, SCHED_ENTRIES, LQ_ENTRIES, SQ_ENTRIES, NUM_CHECKPOINTS};
constexpr int WINDOW = 8;
constexpr int LAG = 4;

// reference occupancy of each thread, lower and upper bounds, for the last cycles
struct Occupancy {
  int lower[WINDOW][NUM_RES];
  int upper[WINDOW][NUM_RES];
  uint64_t commits[WINDOW];
};
Occupancy occupancy[NUM_THREADS];

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint32_t ratio_cap(uint32_t level, int res) {
  uint32_t ratio0 = GW_RATIO0_RESET;
  uint32_t ratio1 = GW_RATIO1_RESET;
  uint32_t ratio[NUM_RES] = {ratio0 & 0xFF, (ratio0 >> 8) & 0xFF, (ratio0 >> 16) & 0xFF, (ratio0 >> 24) & 0xFF,
                             ratio1 & 0xFF, (ratio1 >> 8) & 0xFF, (ratio1 >> 16) & 0xFF};
  return std::max<uint32_t>(1, std::min<uint32_t>(level * ratio[res] / 8, res_size[res]));
}

}  // namespace

void Env::apb_read(uint32_t addr, int kind, uint32_t expect, int thread, int res) {
  ApbOp op;
  op.addr = addr;
  op.kind = kind;
  op.data = expect;
  op.thread = thread;
  op.res = res;
  apb_queue_.push_back(op);
}

void Env::apb_write(uint32_t addr, uint32_t data) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.kind = APB_WRITE;
  apb_queue_.push_back(op);
}

void Env::apb_sample() {
  if (apb_phase_ != 2) return;
  apb_phase_ = 0;
  stat_apb_++;
  uint32_t data = top_->o_prdata;
  bool error = top_->o_pslverr;
  char addr[16];
  std::snprintf(addr, sizeof addr, "0x%03x", apb_op_.addr);
  if (!top_->o_pready) fail(std::string("PREADY low in the access phase to ") + addr);
  if (caps_ && apb_op_.kind >= APB_CAPS_WRITE) {
    if (error) fail(std::string("PSLVERR on an access to ") + addr);
    caps_->on_apb(apb_op_.addr, apb_op_.write, apb_op_.write ? apb_op_.data : data, apb_op_.thread);
    return;
  }
  switch (apb_op_.kind) {
    case APB_WRITE:
      if (error) fail(std::string("PSLVERR on a write to ") + addr);
      break;
    case APB_EXPECT:
      if (error || data != apb_op_.data) {
        fail(std::string("register ") + addr + " reads " + std::to_string(data) + (error ? " with PSLVERR" : "") +
             ", expected " + std::to_string(apb_op_.data));
      }
      break;
    case APB_ERROR:
      if (!error || data != 0) {
        fail(std::string("unmapped address ") + addr + " gave PSLVERR " + std::to_string(error) + " data " +
             std::to_string(data));
      }
      break;
    case APB_LEVEL:
      level_[apb_op_.thread] = data;
      level_known_[apb_op_.thread] = true;
      if (data != GW_LEVEL_INIT_RESET) {
        fail("LEVEL of t" + std::to_string(apb_op_.thread) + " reads " + std::to_string(data) + " before any epoch");
      }
      break;
    case APB_OCC: {
      Occupancy &occ = occupancy[apb_op_.thread];
      int lower = 1 << 30;
      int upper = 0;
      for (int k = 0; k <= LAG && k <= int(since_reset_); k++) {
        int slot = int((since_reset_ - k) % WINDOW);
        lower = std::min(lower, occ.lower[slot][apb_op_.res]);
        upper = std::max(upper, occ.upper[slot][apb_op_.res]);
      }
      if (int(data) < lower || int(data) > upper) {
        fail(std::string("OCC_") + res_name[apb_op_.res] + " of t" + std::to_string(apb_op_.thread) + " reads " +
             std::to_string(data) + ", reference between " + std::to_string(lower) + " and " + std::to_string(upper));
      }
      break;
    }
    case APB_PRINT:
      if (error) fail(std::string("PSLVERR on a read of ") + addr);
      std::printf("t%d %s %u\n", apb_op_.thread, stall_name[apb_op_.res], data);
      break;
    case APB_COMMITTED: {
      Occupancy &occ = occupancy[apb_op_.thread];
      uint64_t lower = ~uint64_t(0);
      uint64_t upper = 0;
      for (int k = 0; k <= LAG && k <= int(since_reset_); k++) {
        int slot = int((since_reset_ - k) % WINDOW);
        lower = std::min(lower, occ.commits[slot]);
        upper = std::max(upper, occ.commits[slot]);
      }
      if (data < uint32_t(lower) || data > uint32_t(upper)) {
        fail("COMMITTED of t" + std::to_string(apb_op_.thread) + " reads " + std::to_string(data) +
             ", commit port count between " + std::to_string(lower) + " and " + std::to_string(upper));
      }
      break;
    }
  }
}

void Env::snapshot_occupancy() {
  int slot = int(since_reset_ % WINDOW);
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    Occupancy &occ = occupancy[t];
    int *lower = occ.lower[slot];
    int *upper = occ.upper[slot];
    lower[RES_INT] = th.held_int;
    lower[RES_FP] = th.held_fp;
    lower[RES_ROB] = th.held_rob;
    lower[RES_SCHED] = 0;
    lower[RES_LQ] = th.held_lq;
    lower[RES_CKPT] = th.held_ckpt;
    int issued_stores = 0;
    for (auto &store : th.sq) issued_stores += store->first_issue != NO_CYCLE;
    lower[RES_SQ] = issued_stores;
    std::fill(upper, upper + NUM_RES, 0);
    for (auto &uop : th.live) {
      upper[RES_ROB]++;
      if (uop->op.dec_exc) continue;
      if (has_dst(uop->op.dst)) upper[uop->op.dst.fp ? RES_FP : RES_INT]++;
      if (uop->complete_cycle == NO_CYCLE) upper[RES_SCHED]++;
      if (uop->op.cls == LOAD) upper[RES_LQ]++;
      if (uop->op.ckpt && !uop->resolved) upper[RES_CKPT]++;
    }
    upper[RES_SQ] = int(th.sq.size());
    occ.commits[slot] = commits_total_[t];

    if (cfg_.check_caps && level_known_[t] && since_reset_ < GW_EPOCH_RESET) {
      for (int r = 0; r < NUM_RES; r++) {
        if (r == RES_SCHED) continue;
        uint32_t cap = ratio_cap(level_[t], r);
        cap_peak_[r] = std::max(cap_peak_[r], lower[r]);
        if (uint32_t(lower[r]) > cap) {
          fail("t" + std::to_string(t) + " holds at least " + std::to_string(lower[r]) + " " + res_name[r] +
               " entries, above its cap of " + std::to_string(cap));
          cfg_.check_caps = false;
        }
      }
    }
  }
}

void Env::check_reset_outputs(bool after_edge) {
  const std::pair<const char *, uint32_t> gated[] = {
      {"o_dec_ready", top_->o_dec_ready},     {"o_iss_valid", top_->o_iss_valid},
      {"o_cmt_valid", top_->o_cmt_valid},     {"o_flush_valid", top_->o_flush_valid},
      {"o_trap_valid", top_->o_trap_valid},   {"o_pready", top_->o_pready}};
  for (auto &output : gated) {
    if (output.second) fail(std::string(output.first) + " is " + hex(output.second) + " while i_rst_n is low");
  }

  // status outputs come from flops, so they are zero only after the first reset edge
  const std::pair<const char *, uint32_t> status[] = {{"o_parked", top_->o_parked},
                                                      {"o_fetch_gate", top_->o_fetch_gate},
                                                      {"o_spec_cancel", top_->o_spec_cancel},
                                                      {"o_spec_clear", top_->o_spec_clear}};
  for (auto &output : status) {
    if (after_edge && output.second) {
      fail(std::string(output.first) + " is " + hex(output.second) + " after a reset edge");
    }
  }
}

void Env::tick() {
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  top_->i_clk = 0;
  top_->eval();
  context_->timeInc(1);
}

void Env::do_reset(int cycles) {
  stat_resets_++;
  in_reset_ = true;
  top_->i_rst_n = 0;
  for (int k = 0; k < cycles; k++) {
    // inputs are ignored in reset, so present traffic to show that nothing is accepted
    top_->i_dec_valid = ALL_LANES;
    top_->i_psel = 1;
    top_->i_penable = k & 1;
    top_->i_paddr = GW_ID;
    top_->i_park = 0;
    top_->i_cmp_valid = 0;
    top_->i_resolve_valid = 0;
    top_->i_late_valid = 0;
    top_->i_lsu_valid = 0;
    top_->i_st_release_valid = 0;
    top_->eval();
    check_reset_outputs(k >= 1);
    tick();
    cycle_++;
  }
  // the valid and ready outputs are gated by i_rst_n, so settle them before the first cycle reads them
  top_->i_rst_n = 1;
  top_->i_dec_valid = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->eval();
  in_reset_ = false;
  since_reset_ = 0;
  reset_models();
  invariants_->reset();
  for (auto &occ : occupancy) std::memset(&occ, 0, sizeof occ);
  force_present_ = true;
  first_after_reset_ = true;
  std::fill(std::begin(level_known_), std::end(level_known_), false);

  // register block checks right after reset
  apb_read(GW_ID, APB_EXPECT, GW_ID_VALUE);
  apb_read(GW_CTRL, APB_EXPECT, GW_CTRL_RESET);
  if (cfg_.check_caps) apb_write(GW_CTRL, GW_CTRL_RESET & ~GW_CTRL_MISS_HOLD_EN);
  for (int t = 0; t < NUM_THREADS; t++) apb_read(GW_LEVEL(t), APB_LEVEL, 0, t);
  apb_read(0x0F0, APB_ERROR);
  apb_read(GW_RATIO0, APB_EXPECT, GW_RATIO0_RESET);
  if (cfg_.fixed_level) {
    apb_write(GW_EPOCH, 0);
    for (int t = 0; t < NUM_THREADS; t++) apb_write(GW_FIXED_LEVEL(t), uint32_t(cfg_.fixed_level));
    apb_write(GW_CTRL, (GW_CTRL_RESET & ~GW_CTRL_MISS_HOLD_EN & ~GW_CTRL_MODE_MASK) | GW_CTRL_MODE_FIXED);
  }
  if (caps_) caps_->on_reset();
}

void Env::cycle_outputs() {
  invariants_->begin_cycle();
  uint32_t ready = top_->o_dec_ready;
  uint32_t flush_valid = top_->o_flush_valid;
  uint32_t trap_valid = top_->o_trap_valid;
  uint32_t iss_valid = top_->o_iss_valid;
  uint32_t cmt_valid = top_->o_cmt_valid;
  for (int t = 0; t < NUM_THREADS; t++) {
    dec_ready_[t] = (ready >> (t * RENAME_WIDTH)) & 0xF;
    flush_valid_[t] = (flush_valid >> t) & 1;
    trap_valid_[t] = (trap_valid >> t) & 1;
    FlushPort flush = unpack_flush(words(top_->o_flush), t);
    TrapPort trap = unpack_trap(words(top_->o_trap), t);
    if (flush_valid_[t]) {
      flush_[t] = flush;
    } else if (flush.kind || flush.seq || flush.ftag || flush.redirect || flush.target) {
      fail("flush port of t" + std::to_string(t) + " has non-zero fields while its valid is low");
    }
    if (trap_valid_[t]) {
      trap_[t] = trap;
    } else if (trap.ftag || trap.cause) {
      fail("trap port of t" + std::to_string(t) + " has non-zero fields while its valid is low");
    }
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    iss_valid_[p] = (iss_valid >> p) & 1;
    if (iss_valid_[p]) iss_[p] = unpack_issue(words(top_->o_iss), p);
  }
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    cmt_valid_[c] = (cmt_valid >> c) & 1;
    if (cmt_valid_[c]) cmt_[c] = unpack_commit(words(top_->o_cmt), c);
  }
  spec_cancel_ = top_->o_spec_cancel;
  spec_clear_ = top_->o_spec_clear;
  parked_ = top_->o_parked;
  fetch_gate_ = top_->o_fetch_gate;

  for (int t = 0; t < NUM_THREADS; t++) {
    uint32_t r = dec_ready_[t];
    if (r & (r + 1)) fail("o_dec_ready of t" + std::to_string(t) + " is not a prefix");
    if (r && th_[t].park_prev) fail("o_dec_ready of t" + std::to_string(t) + " high after i_park was high");
    if (first_after_reset_ && r != 0xF) {
      fail("o_dec_ready of t" + std::to_string(t) + " is not high in the first cycle after reset");
    }
  }
  if (spec_cancel_ & spec_clear_) fail("a shadow slot is both cancelled and cleared");
  if (cfg_.verbose) trace_outputs();

  observe_commits();
  observe_flushes();
  observe_issues();
  apply_spec_masks();
  check_issue_values();
  slot_announce_check();
  observe_parked();
  measure_r1();
  snapshot_occupancy();
  if (directed_) directed_->observe();
  if (caps_) caps_->on_cycle();
}

void Env::trace_outputs() {
  std::printf("cycle %llu ready %04x\n", static_cast<unsigned long long>(since_reset_), top_->o_dec_ready);
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    if (cmt_valid_[c]) {
      std::printf("  commit%d t%d seq %d rob %d ftag %x preg %d\n", c, cmt_[c].thread, cmt_[c].seq, cmt_[c].rob,
                  cmt_[c].ftag, cmt_[c].dst_preg);
    }
  }
  for (int t = 0; t < NUM_THREADS; t++) {
    if (flush_valid_[t]) {
      std::printf("  flush t%d kind %d seq %d ftag %x redirect %d\n", t, flush_[t].kind, flush_[t].seq, flush_[t].ftag,
                  flush_[t].redirect);
    }
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    if (iss_valid_[p]) {
      std::printf("  issue P%d t%d seq %d rob %d %s payload %u poison %03x\n", p, iss_[p].thread, iss_[p].seq,
                  iss_[p].rob, class_name(iss_[p].cls), iss_[p].payload, iss_[p].poison);
    }
  }
  if (spec_cancel_ || spec_clear_) std::printf("  cancel %03x clear %03x\n", spec_cancel_, spec_clear_);
}

void Env::cycle_inputs() {
  drive_results();
  drive_release();
  drive_park();
  drive_decode();
  drive_apb();
}

void Env::after_edge() {
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    int ready = __builtin_popcount(dec_ready_[t]);
    int count = std::min(presented_[t], ready);
    for (int i = 0; i < count; i++) {
      UopPtr uop = th.pending.front();
      th.pending.pop_front();
      record_transfer(t, uop);
      if (cfg_.verbose) std::printf("  transfer %s payload %u\n", describe(*uop).c_str(), uop->payload);
    }
    if (restart_[t]) {
      restart_[t] = false;
      th.pending.clear();
      th.cursor = restart_cursor_[t];
      th.junk = restart_junk_[t];
    }
    th.park_prev = th.park;
  }
  force_present_ = false;
  first_after_reset_ = false;
  if (cfg_.measure_rename && cycle_ >= cfg_.measure_from && (cfg_.measure_to == 0 || cycle_ < cfg_.measure_to)) {
    meas_cycles_++;
  }
}

void Env::purge_dead() {
  while (!dead_payloads_.empty() && dead_payloads_.front().first + 4000 < cycle_) {
    auto found = by_payload_.find(dead_payloads_.front().second);
    if (found != by_payload_.end() && !found->second->alive()) by_payload_.erase(found);
    dead_payloads_.pop_front();
  }
}

void Env::check_watchdog() {
  bool busy = false;
  for (auto &th : th_) busy = busy || !th.live.empty() || !th.sq.empty();
  if (!busy) {
    last_progress_ = cycle_;
    return;
  }
  if (cycle_ - last_progress_ <= cfg_.watchdog) return;
  fail("no commit for " + std::to_string(cfg_.watchdog) + " cycles");
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    if (th.live.empty()) continue;
    const Uop &head = *th.live.front();
    std::printf("  t%d head %s issues %d in_unit %d completed %d, %zu live, %zu stores held\n", t,
                describe(head).c_str(), head.issues, head.in_unit, head.complete_cycle != NO_CYCLE, th.live.size(),
                th.sq.size());
  }
  stop_ = true;
}

bool Env::finished() {
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    if (!th.live.empty() || !th.sq.empty()) return false;
    if (!((cfg_.active_mask >> t) & 1)) continue;
    ProgOp probe;
    if (source_->fetch(t, th.next_commit, probe)) return false;
  }
  return true;
}

void Env::measure_r1() {
  if (!cfg_.measure_mispredict || probes_.empty()) return;
  R1Slot slots[RENAME_WIDTH];
  for (int s = 0; s < RENAME_WIDTH; s++) slots[s] = unpack_r1_slot(words(top_->o_r1_slot), s);
  if (cfg_.verbose) {
    std::printf("  r1");
    for (auto &slot : slots) slot.valid ? std::printf(" t%d", slot.thread) : std::printf(" -");
    std::printf("\n");
  }
  for (auto &probe : probes_) {
    if (probe.flush_cycle == NO_CYCLE) continue;
    for (auto &slot : slots) {
      if (!slot.valid || slot.thread != probe.thread) continue;
      auto found = th_[probe.thread].by_ftag.find(slot.ftag);
      if (found == th_[probe.thread].by_ftag.end()) continue;
      if (found->second->transfer_cycle <= probe.flush_cycle) continue;
      latencies_.push_back(cycle_ - probe.resolve_cycle);
      if (cfg_.verbose) {
        std::printf("  mispredict latency t%d %llu\n", probe.thread,
                    static_cast<unsigned long long>(cycle_ - probe.resolve_cycle));
      }
      probe.flush_cycle = NO_CYCLE;
      break;
    }
    if (probe.flush_cycle != NO_CYCLE && cycle_ - probe.resolve_cycle > 1000) probe.flush_cycle = NO_CYCLE;
  }
  probes_.erase(std::remove_if(probes_.begin(), probes_.end(),
                               [](const MispredictProbe &p) { return p.flush_cycle == NO_CYCLE; }),
                probes_.end());
}

void Env::print_measurements() {
  if (cfg_.measure_rename) {
    double rate = meas_cycles_ ? double(meas_transfers_) / double(meas_cycles_) : 0.0;
    bool complete = meas_cycles_ >= cfg_.measure_to - cfg_.measure_from;
    bool met = complete && rate >= cfg_.rename_target;
    target_missed_ = target_missed_ || !met;
    std::printf("MEASURE name=%s value=%.3f target=%.2f unit=uops_per_cycle cycles=%llu result=%s\n",
                cfg_.measure_name.c_str(), rate, cfg_.rename_target, static_cast<unsigned long long>(meas_cycles_),
                !complete ? "incomplete" : met ? "met" : "missed");
  }
  if (cfg_.measure_isolation) {
    double worst = 1e9;
    for (int t = 0; t < NUM_THREADS; t++) {
      if ((cfg_.chain_mask >> t) & 1) continue;
      double alone = double(window_commits_[0][t]);
      double ratio = alone > 0 ? double(window_commits_[1][t]) / alone : 0.0;
      std::printf("isolation t%d alone %llu with miss chain %llu\n", t,
                  static_cast<unsigned long long>(window_commits_[0][t]),
                  static_cast<unsigned long long>(window_commits_[1][t]));
      worst = std::min(worst, ratio);
    }
    bool complete = since_reset_ >= cfg_.stop_at;
    bool met = complete && worst >= 0.85;
    target_missed_ = target_missed_ || !met;
    std::printf("MEASURE name=isolation value=%.3f target=0.85 unit=ratio result=%s\n", worst,
                !complete ? "incomplete" : met ? "met" : "missed");
  }
  if (cfg_.measure_mispredict) {
    uint64_t worst = 0;
    double total = 0;
    size_t within = 0;
    for (auto latency : latencies_) {
      worst = std::max(worst, latency);
      total += double(latency);
      within += latency <= 4;
    }
    bool met = !latencies_.empty() && worst <= 4;
    target_missed_ = target_missed_ || !met;
    std::printf(
        "MEASURE name=mispredict_to_r1 value=%llu mean=%.2f count=%zu within_target=%zu target=4 unit=cycles "
        "result=%s\n",
        static_cast<unsigned long long>(worst), latencies_.empty() ? 0.0 : total / double(latencies_.size()),
        latencies_.size(), within, latencies_.empty() ? "incomplete" : met ? "met" : "missed");
    if (latencies_.empty()) fail("no mispredict was followed to its first new-path micro-op in R1");
  }
}

int Env::run() {
  invariants_ = std::make_shared<Invariants>(*this);
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->eval();
  do_reset(cfg_.reset_cycles);

  while (!stop_ && !done_) {
    if (cfg_.max_cycles && cycle_ >= cfg_.max_cycles) {
      fail("cycle limit of " + std::to_string(cfg_.max_cycles) + " reached");
      break;
    }
    if (cfg_.reset_at && cycle_ == cfg_.reset_at) {
      note("reset asserted in mid-traffic");
      do_reset(cfg_.reset_cycles);
      continue;
    }

    cycle_outputs();
    if (context_->gotError()) fail("an RTL assertion failed");
    if (context_->gotError() || stop_) break;
    cycle_inputs();
    top_->eval();
    apb_sample();
    invariants_->end_cycle();
    tick();
    after_edge();
    cycle_++;
    since_reset_++;

    if ((cycle_ & 1023) == 0) purge_dead();
    if (cfg_.run_cycles && cycle_ == cfg_.run_cycles) end_programs();

    // stall counters over the rate window, cleared at its start
    if (cfg_.measure_rename && (cycle_ == cfg_.measure_from || cycle_ == cfg_.measure_to)) {
      for (int t = 0; t < NUM_THREADS; t++) {
        if (!((cfg_.active_mask >> t) & 1)) continue;
        for (int k = 0; k < 4; k++) {
          uint32_t addr = GW_STALL_CAP(t) + 4 * k;
          if (cycle_ == cfg_.measure_from) {
            apb_write(addr, 0);
          } else {
            apb_read(addr, APB_PRINT, 0, t, k);
          }
        }
      }
    }
    check_watchdog();
    if (cfg_.apb_interval > 0 && since_reset_ % uint64_t(cfg_.apb_interval) == 0 && apb_queue_.size() < 16) {
      int t = rng_test_.range(0, NUM_THREADS - 1);
      for (int r = 0; r < NUM_RES; r++) apb_read(GW_THREAD_BASE(t) + res_offset[r], APB_OCC, 0, t, r);
      apb_read(GW_COMMITTED(t), APB_COMMITTED, 0, t);
    }
    if (!final_checks_queued_ && finished()) {
      if (drained_at_ == NO_CYCLE) drained_at_ = cycle_;
      if (cycle_ - drained_at_ >= 8) {
        final_checks_queued_ = true;
        apb_queue_.clear();
        for (int t = 0; t < NUM_THREADS; t++) {
          apb_read(GW_COMMITTED(t), APB_EXPECT, uint32_t(commits_total_[t]), t);
          for (int r = 0; r < NUM_RES; r++) apb_read(GW_THREAD_BASE(t) + res_offset[r], APB_EXPECT, 0, t, r);
          for (int k = 0; k < 4; k++) apb_read(GW_STALL_CAP(t) + 4 * k, APB_EXPECT, invariants_->stall_count(t, k), t);
        }
      }
    } else if (!finished()) {
      drained_at_ = NO_CYCLE;
    }
    if (final_checks_queued_ && apb_queue_.empty() && apb_phase_ == 0) done_ = true;
    if (cfg_.stop_at && since_reset_ >= cfg_.stop_at) done_ = true;
  }

  if (directed_) directed_->finish();
  print_measurements();
  invariants_->print();
  if (caps_) caps_->report();
  if (cfg_.check_caps) {
    std::printf("caps highest lower bound against the cap:");
    for (int r = 0; r < NUM_RES; r++) {
      if (r != RES_SCHED) std::printf(" %s %d/%u", res_name[r], cap_peak_[r], ratio_cap(GW_LEVEL_INIT_RESET, r));
    }
    std::printf("\n");
  }
  uint64_t commits = 0;
  for (auto &th : th_) commits += th.commits;
  std::printf(
      "summary test=%s seed=%llu cycles=%llu commits=%llu transfers=%llu issues=%llu replays=%llu cancels=%llu "
      "mispredicts=%llu traps=%llu parks=%llu misses=%llu conflicts=%llu stale_reports=%llu resets=%llu apb=%llu "
      "errors=%llu\n",
      cfg_.test.c_str(), static_cast<unsigned long long>(cfg_.seed), static_cast<unsigned long long>(cycle_),
      static_cast<unsigned long long>(commits), static_cast<unsigned long long>(stat_transfers_),
      static_cast<unsigned long long>(stat_issues_), static_cast<unsigned long long>(stat_replays_),
      static_cast<unsigned long long>(stat_cancels_), static_cast<unsigned long long>(stat_mispredicts_),
      static_cast<unsigned long long>(stat_traps_), static_cast<unsigned long long>(stat_parks_),
      static_cast<unsigned long long>(stat_misses_), static_cast<unsigned long long>(stat_conflicts_),
      static_cast<unsigned long long>(stat_stale_), static_cast<unsigned long long>(stat_resets_),
      static_cast<unsigned long long>(stat_apb_), static_cast<unsigned long long>(errors_));
  return errors_ ? 1 : 0;
}

// An issued entry is released in the cycle in which it can no longer be cancelled: when the last
// poison bit of its issue bundle is cleared, and for a load not before its outcome is announced in I+4.
// It leaves the scheduler count in the cycle after its release.
void Invariants::track_sched_release() {
  sched_holds_.erase(std::remove_if(sched_holds_.begin(), sched_holds_.end(),
                                    [&](const SchedHold &hold) {
                                      return hold.poison == 0 && (!hold.load || now_ > hold.issue + 4);
                                    }),
                     sched_holds_.end());
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!env_.iss_valid_[p]) continue;
    const Issue &iss = env_.iss_[p];
    SchedHold hold;
    hold.thread = iss.thread;
    hold.issue = now_;
    hold.poison = iss.poison;
    hold.load = iss.cls == LOAD;
    sched_holds_.push_back(hold);
  }
  for (auto &hold : sched_holds_) hold.poison &= uint16_t(~env_.spec_clear_);
}

// Occupancy that a group of this cycle is checked against, from the reference counts at the start of
// the cycle, and for the scheduler the entries not issued and those issued and not yet released.
void Invariants::room_occupancy(int own[NUM_THREADS][R_COUNT], int bank_held[ROB_BANKS]) const {
  for (int u = 0; u < NUM_THREADS; u++) {
    for (int r = 0; r < R_COUNT; r++) own[u][r] = held_start_[u][r];
    int sched = 0;
    for (auto &track : tracked_[u]) sched += track.needs_sched && track.uop->first_issue == NO_CYCLE;
    for (auto &hold : sched_holds_) sched += hold.thread == u;
    own[u][R_SCHED] = sched;
  }

  // reorder buffer rows per bank, with the entries that leave at this cycle's commits
  std::fill(bank_held, bank_held + ROB_BANKS, 0);
  for (int u = 0; u < NUM_THREADS; u++) {
    for (auto &track : tracked_[u]) bank_held[track.rob % ROB_BANKS]++;
  }
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    if (env_.cmt_valid_[c]) bank_held[env_.cmt_[c].rob % ROB_BANKS]++;
  }
}

// The structure that stops the thread's next group of slots, with the slots that fit before it,
// or -1 when every structure has room for the whole group.
int Invariants::group_blocker(int thread, int slots, int *fitting) {
  int own[NUM_THREADS][R_COUNT];
  int bank_held[ROB_BANKS];
  room_occupancy(own, bank_held);
  int total[R_COUNT] = {};
  for (int u = 0; u < NUM_THREADS; u++) {
    for (int r = 0; r < R_COUNT; r++) total[r] += own[u][r];
  }
  room_checks_++;
  for (int r = 0; r < R_COUNT; r++) room_peak_[r] = std::max(room_peak_[r], total[r]);

  // the reference scheduler count against OCC_SCHED, reported only
  int rtl_sched = 0;
  for (int u = 0; u < NUM_THREADS; u++) rtl_sched += occ_rtl_[u][R_SCHED];
  sched_below_rtl_ += total[R_SCHED] < rtl_sched;
  sched_above_rtl_ += total[R_SCHED] > rtl_sched;
  sched_gap_peak_ = std::max(sched_gap_peak_, rtl_sched - total[R_SCHED]);
  sched_gap_sum_ += uint64_t(std::max(0, rtl_sched - total[R_SCHED]));

  const ThreadState &th = env_.th_[thread];
  size_t first = tracked_[thread].size();
  bool caps_apply = capped(thread);
  int share[R_COUNT] = {};
  int bank_share[ROB_BANKS] = {};
  for (int k = 0; k < slots && first + size_t(k) < th.live.size(); k++) {
    const Uop &uop = *th.live[first + size_t(k)];
    bool exc = uop.op.dec_exc;
    share[R_ROB]++;
    if (!exc) {
      share[R_SCHED]++;
      if (has_dst(uop.op.dst)) share[uop.op.dst.fp ? R_FP : R_INT]++;
      share[R_LQ] += uop.op.cls == LOAD;
      share[R_SQ] += uop.op.cls == STORE;
      share[R_CKPT] += uop.op.ckpt;
    }
    int bank = th.seq_known ? env_.expected_seq(uop) % ROB_BANKS : k % ROB_BANKS;
    bank_share[bank]++;

    int blocker = -1;
    for (int r = 0; r < R_COUNT && blocker < 0; r++) {
      if (total[r] + share[r] > res_size[r]) blocker = r;
      if (caps_apply && uint32_t(own[thread][r] + share[r]) > cap(thread, r)) blocker = r;
    }
    if (blocker < 0 && bank_held[bank] + bank_share[bank] > ROB_ROWS) blocker = R_ROB;
    if (blocker >= 0) {
      *fitting = k;
      return blocker;
    }
  }
  *fitting = slots;
  return -1;
}

// Every cycle of a lone-thread window in which a full group waits in the rename queue: its lost slots
// are charged to the structure without room for the group, or counted as lost with room everywhere.
void Invariants::measure_full_groups() {
  const Config &cfg = env_.cfg_;
  if (!cfg.measure_rename || __builtin_popcount(cfg.active_mask) != 1) return;
  int thread = __builtin_ctz(cfg.active_mask);
  int queue = queued(thread);
  track_sched_release();
  int fitting = 0;
  int blocker = queue > 0 ? group_blocker(thread, std::min(queue, RENAME_WIDTH), &fitting) : -1;
  if (cfg.check_room && blocker >= 0 && room_failures_++ == 0) {
    fail("t" + std::to_string(thread) + " has no room for slot " + std::to_string(fitting) +
         " of its next group in " + res_name[blocker] + " in cycle " + std::to_string(now_) +
         ", in a run whose structures must never fill");
  }

  if (!in_rate_window()) return;
  if (queue < RENAME_WIDTH) {
    short_cycles_++;
    short_lost_ += uint64_t(RENAME_WIDTH - std::min(took_[thread], RENAME_WIDTH));
    return;
  }
  full_cycles_++;
  int lost = RENAME_WIDTH - took_[thread];
  if (lost <= 0) return;
  if (blocker >= 0) {
    room_lost_[blocker] += uint64_t(lost);
    room_cycles_[blocker]++;
    return;
  }
  free_lost_ += uint64_t(lost);
  if (first_free_lost_.empty()) {
    first_free_lost_ = "cycle " + std::to_string(now_) + " t" + std::to_string(thread) + " took " +
                       std::to_string(took_[thread]) + " of " + std::to_string(queue) + " queued";
  }
}

void Invariants::print_full_groups() const {
  const Config &cfg = env_.cfg_;
  if (!cfg.measure_rename || __builtin_popcount(cfg.active_mask) != 1) return;
  std::printf("rate full groups cycles=%llu lost slots by full structure:",
              static_cast<unsigned long long>(full_cycles_));
  for (int r = 0; r < R_COUNT; r++) {
    std::printf(" %s %llu (%llu cycles)", res_name[r], static_cast<unsigned long long>(room_lost_[r]),
                static_cast<unsigned long long>(room_cycles_[r]));
  }
  std::printf(", with room everywhere %llu\n", static_cast<unsigned long long>(free_lost_));
  std::printf("rate short queue cycles=%llu lost slots=%llu\n", static_cast<unsigned long long>(short_cycles_),
              static_cast<unsigned long long>(short_lost_));
  std::printf("rate reference peak occupancy over %llu cycles:", static_cast<unsigned long long>(room_checks_));
  for (int r = 0; r < R_COUNT; r++) std::printf(" %s %d/%d", res_name[r], room_peak_[r], res_size[r]);
  std::printf("; reference scheduler count below OCC_SCHED in %llu of them (by %.2f on average, at most %d), "
              "above in %llu\n",
              static_cast<unsigned long long>(sched_below_rtl_),
              room_checks_ ? double(sched_gap_sum_) / double(room_checks_) : 0.0, sched_gap_peak_,
              static_cast<unsigned long long>(sched_above_rtl_));

  bool complete = full_cycles_ > 0;
  std::printf("MEASURE name=%s_lost_with_room value=%llu target=0 unit=slots full_group_cycles=%llu result=%s\n",
              cfg.measure_name.c_str(), static_cast<unsigned long long>(free_lost_),
              static_cast<unsigned long long>(full_cycles_),
              !complete ? "incomplete" : free_lost_ == 0 ? "met" : "missed");
  if (!first_free_lost_.empty()) std::printf("first slot lost with room: %s\n", first_free_lost_.c_str());
  if (!complete) env_.fail("no cycle of the rate window had a full group waiting");
  if (free_lost_) {
    env_.fail(std::to_string(free_lost_) +
              " slots were lost in cycles in which a full group waited and every structure had room for it");
  }
  if (cfg.check_room && room_failures_) {
    env_.fail("a structure had no room for the next group in " + std::to_string(room_failures_) + " cycles");
  }
}

}  // namespace gwtb
