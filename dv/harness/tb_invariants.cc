#include "tb_invariants.h"

#include <algorithm>
#include <cstdio>
#include <type_traits>

#include "Vgw_tb_top.h"
#include "gw_regs.h"

namespace gwtb {

namespace {

constexpr int OCC_W = 9;
constexpr int LEVEL_W = 9;
constexpr int NUM_STALLS = 4;
constexpr uint64_t NEVER = ~uint64_t(0);
const char *res_label[7] = {"INT", "FP", "ROB", "SCHED", "LQ", "SQ", "CKPT"};
// structure sizes of the build: the in-flight registers beyond the architectural ones, and the queues
const int res_size[7] = {INT_PREGS - 1 - NUM_THREADS * (ARCH_REGS - 1), FP_PREGS - NUM_THREADS * ARCH_REGS,
                         ROB_ENTRIES, SCHED_ENTRIES, LQ_ENTRIES, SQ_ENTRIES, NUM_CHECKPOINTS};
enum { CAUSE_CAP, CAUSE_POOL, CAUSE_CKPT, CAUSE_SLOT };

template <class T>
uint64_t field(const T &value, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
    return (uint64_t(value) >> lsb) & mask;
  } else {
    return get_bits(value.data(), lsb, width);
  }
}

std::string text(uint64_t value) { return std::to_string(value); }

}  // namespace

Invariants::Invariants(Env &env) : env_(env) { reset(); }

void Invariants::reset() {
  for (auto &list : tracked_) list.clear();
  units_.clear();
  windows_.clear();
  std::fill(std::begin(unreleased_), std::end(unreleased_), 0);
  std::fill(std::begin(regs_), std::end(regs_), 0u);
  regs_[GW_CTRL / 4] = GW_CTRL_RESET;
  regs_[GW_MISS_LEVEL / 4] = GW_MISS_LEVEL_RESET;
  regs_[GW_MISS_HOLD / 4] = GW_MISS_HOLD_RESET;
  regs_[GW_MISS_DELAY / 4] = GW_MISS_DELAY_RESET;
  regs_[GW_RATIO0 / 4] = GW_RATIO0_RESET;
  regs_[GW_RATIO1 / 4] = GW_RATIO1_RESET;
  for (int k = 0; k < HISTORY; k++) {
    for (int t = 0; t < NUM_THREADS; t++) {
      park_in_[k][t] = false;
      flushed_[k][t] = mispredict_in_[k][t] = stalled_[k][t] = head_missed_[k][t] = false;
    }
  }
  for (int t = 0; t < NUM_THREADS; t++) {
    miss_run_[t] = 0;
    ckpt_alloc_[t] = ckpt_freed_[t] = ckpt_expect_[t] = 0;
    std::fill(std::begin(stall_count_[t]), std::end(stall_count_[t]), 0u);
  }
  occ_sampled_ = false;

  // the level and cap registers hold the reset configuration in reset
  cap_regs_ = CapRegs();
  climber_.reset(cap_regs_);
  force_regs_ = cap_regs_;
  for (int t = 0; t < NUM_THREADS; t++) {
    force_level_[t] = cap_regs_.init;
    held_[t] = false;
    last_hold_cond_[t] = NEVER;
    ckpt_busy_[t] = NEVER;
    flush_recent_[t] = NEVER;
    sched_alloc_prev_[t] = 0;
    std::fill(std::begin(commits_recent_[t]), std::end(commits_recent_[t]), 0);
  }
  isolation_.clear();
  since_reset_ = 0;
  gate_prev_ = parked_prev_ = 0;
}

void Invariants::fail(const std::string &message) {
  if (reported_ < 20) env_.fail("invariant: " + message);
  reported_++;
}

Invariants::Track *Invariants::find(int thread, int rob, int seq) {
  for (auto &track : tracked_[thread]) {
    if (track.rob == rob && track.seq == seq) return &track;
  }
  return nullptr;
}

uint32_t Invariants::reg(uint32_t addr) const { return regs_[(addr / 4) & 63]; }

Invariants::Counts Invariants::count(int thread) const {
  Counts counts;
  for (auto &track : tracked_[thread]) {
    counts.held[R_ROB]++;
    counts.held[R_INT] += track.int_dst;
    counts.held[R_FP] += track.fp_dst;
    counts.held[R_LQ] += track.is_load;
    counts.held[R_SQ] += track.is_store;
    counts.held[R_CKPT] += track.takes_ckpt && track.ckpt_free == NO_CYCLE;
    if (track.needs_sched) {
      counts.held[R_SCHED] += track.uop->first_issue == NO_CYCLE;
      uint64_t done = track.uop->complete_cycle;
      counts.sched_upper += done == NO_CYCLE || done + 2 >= now_;
    }
  }
  counts.held[R_SQ] += unreleased_[thread];
  return counts;
}

// caps of this cycle, registered from the model's level and the registers of the previous cycle
namespace {

uint32_t derive_cap(const CapRegs &regs, int level, int res) {
  uint32_t word = res < 4 ? regs.ratio0 : regs.ratio1;
  uint32_t ratio = (word >> (8 * (res < 4 ? res : res - 4))) & 0xFF;
  return std::min<uint32_t>(uint32_t(level) * ratio / 8, uint32_t(res_size[res]));
}

}  // namespace

uint32_t Invariants::own_cap(int thread, int res) const {
  return derive_cap(force_regs_, force_level_[thread], res);
}

uint32_t Invariants::miss_cap(int res) const { return derive_cap(force_regs_, force_regs_.miss_level, res); }

uint32_t Invariants::cap(int thread, int res) const {
  return held_[thread] ? miss_cap(res) : own_cap(thread, res);
}

// two or more threads had i_park low in the previous cycle, and not every other one of them is held
bool Invariants::capped(int thread) const {
  int unparked = 0;
  bool others_held = true;
  for (int u = 0; u < NUM_THREADS; u++) {
    if (env_.th_[u].park_prev) continue;
    unparked++;
    if (u != thread) others_held = others_held && held_[u];
  }
  if (unparked < 2) return false;
  return held_[thread] || !others_held;
}

// micro-ops in the rename queue: live, transferred and not yet renamed
int Invariants::queued(int thread) const {
  return int(env_.th_[thread].live.size()) - int(tracked_[thread].size());
}

void Invariants::begin_cycle() {
  now_ = env_.cycle_;
  const Vgw_tb_top &top = *env_.top_;
  for (int t = 0; t < NUM_THREADS; t++) {
    for (int r = 0; r < R_COUNT; r++) {
      occ_rtl_[t][r] = int(field(top.o_occ, (t * R_COUNT + r) * OCC_W, OCC_W));
    }
    Counts start = count(t);
    for (int r = 0; r < R_COUNT; r++) held_start_[t][r] = start.held[r];
  }
  occ_sampled_ = true;
  check_level();
  check_isolation();
  if (env_.cfg_.skipped_checks.find("ownership ") == std::string::npos) check_ownership();
  check_occupancy();
}

void Invariants::end_cycle() {
  now_ = env_.cycle_;
  for (int k = HISTORY - 1; k > 0; k--) {
    for (int t = 0; t < NUM_THREADS; t++) {
      park_in_[k][t] = park_in_[k - 1][t];
      flushed_[k][t] = flushed_[k - 1][t];
      mispredict_in_[k][t] = mispredict_in_[k - 1][t];
      stalled_[k][t] = stalled_[k - 1][t];
      head_missed_[k][t] = head_missed_[k - 1][t];
    }
  }
  const Vgw_tb_top &top = *env_.top_;
  for (int t = 0; t < NUM_THREADS; t++) {
    park_in_[0][t] = (top.i_park >> t) & 1;
    flushed_[0][t] = env_.flush_valid_[t];
    mispredict_in_[0][t] = false;
    stalled_[0][t] = ((top.o_stall >> (t * NUM_STALLS)) & 0xF) != 0;
  }

  read_r1();
  observe_units();
  sweep();
  uint32_t pulses = env_.top_->o_stall;
  for (int t = 0; t < NUM_THREADS; t++) {
    for (int k = 0; k < 4; k++) stall_count_[t][k] += (pulses >> (t * 4 + k)) & 1;
  }

  // stall and gate rules look back a few cycles, which a reset has cleared
  if (++since_reset_ > HISTORY) {
    check_stalls();
    check_fetch_gate();
  }
  measure_lost_slots();
  probe_rate();
  measure_full_groups();

  // the group of this cycle is allocated at its end
  for (int s = 0; s < RENAME_WIDTH; s++) {
    const R1Slot &slot = r1_[s];
    if (!slot.valid) continue;
    ThreadState &th = env_.th_[slot.thread];
    auto found = th.by_ftag.find(slot.ftag);
    if (found == th.by_ftag.end() || !found->second->alive()) {
      fail("R1 slot " + text(s) + " of t" + text(slot.thread) + " holds ftag " + text(slot.ftag) +
           ", which is no live micro-op");
      continue;
    }
    const UopPtr &uop = found->second;
    if (queued(slot.thread) <= 0 || th.live[tracked_[slot.thread].size()] != uop) {
      fail("R1 slot " + text(s) + " renames " + env_.describe(*uop) + " out of queue order");
      continue;
    }
    env_.observe_seq(*uop, slot.seq, "R1 slot");
    bool exc = uop->op.dec_exc;
    bool int_dst = !exc && has_dst(uop->op.dst) && !uop->op.dst.fp;
    bool fp_dst = !exc && has_dst(uop->op.dst) && uop->op.dst.fp;
    if (slot.int_dst != int_dst || slot.fp_dst != fp_dst || slot.is_load != (!exc && uop->op.cls == LOAD) ||
        slot.is_store != (!exc && uop->op.cls == STORE) || slot.takes_ckpt != (!exc && uop->op.ckpt) ||
        slot.needs_sched != !exc) {
      fail("R1 slot " + text(s) + " of " + env_.describe(*uop) + " allocates the wrong resources");
    }
    if (slot.rob % ROB_BANKS != slot.seq % ROB_BANKS || slot.rob / ROB_BANKS >= ROB_ROWS) {
      fail("R1 slot " + text(s) + " of " + env_.describe(*uop) + " takes rob " + text(slot.rob) + " for seq " +
           text(slot.seq));
    }
    if (int_dst || fp_dst) {
      bool free = (int_dst ? INT_PREGS : FP_PREGS) > slot.preg &&
                  (int_dst ? field(top.o_int_free, slot.preg, 1) : field(top.o_fp_free, slot.preg, 1)) != 0;
      if (!free || (int_dst && slot.preg == 0)) {
        fail("R1 slot " + text(s) + " hands " + (int_dst ? "integer" : "FP") + " register " + text(slot.preg) +
             ", which is not free, to " + env_.describe(*uop));
      }
    }
    for (int t = 0; t < NUM_THREADS; t++) {
      for (auto &other : tracked_[t]) {
        if (other.rob == slot.rob) {
          fail("R1 slot " + text(s) + " takes rob " + text(slot.rob) + ", held by " + env_.describe(*other.uop));
        }
      }
    }
    Track track;
    track.uop = uop;
    track.r1_cycle = now_;
    track.seq = slot.seq;
    track.rob = slot.rob;
    track.preg = slot.preg;
    track.ckpt = slot.ckpt;
    track.int_dst = int_dst;
    track.fp_dst = fp_dst;
    track.is_load = slot.is_load;
    track.is_store = slot.is_store;
    track.needs_sched = slot.needs_sched;
    track.takes_ckpt = slot.takes_ckpt;
    tracked_[slot.thread].push_back(track);
    ckpt_alloc_[slot.thread] += slot.takes_ckpt;
  }

  check_caps();
  note_isolation_events();
  advance_caps_model();
  snoop_apb();
  checked_cycles_++;
}

void Invariants::snoop_apb() {
  const Vgw_tb_top &top = *env_.top_;
  if (!(top.i_psel && top.i_penable)) return;
  uint32_t addr = top.i_paddr;
  if (top.i_pwrite) {
    if (addr < 0x100 && (addr & 3) == 0) {
      uint32_t &value = regs_[(addr / 4) & 63];
      for (int b = 0; b < 4; b++) {
        if ((top.i_pstrb >> b) & 1) value = (value & ~(0xFFu << (8 * b))) | (top.i_pwdata & (0xFFu << (8 * b)));
      }
      cap_regs_.write(addr, value);
    }
    // a write to a counter in a cycle in which it counts wins
    for (int t = 0; t < NUM_THREADS; t++) {
      for (int k = 0; k < NUM_STALLS; k++) {
        if (addr == GW_STALL_CAP(t) + 4u * k) stall_count_[t][k] = 0;
      }
    }
  }
}

void Invariants::read_r1() {
  used_ = 0;
  std::fill(std::begin(took_), std::end(took_), 0);
  int branches = 0;
  for (int s = 0; s < RENAME_WIDTH; s++) {
    r1_[s] = unpack_r1_slot(words(env_.top_->o_r1_slot), s);
    if (!r1_[s].valid) continue;
    used_++;
    took_[r1_[s].thread]++;
    branches += r1_[s].takes_ckpt;
  }
  if (used_) branch_groups_[branches]++;
}

// issues, shadow-slot masks, statuses and completions of this cycle, counted per rob entry and seq
void Invariants::observe_units() {
  const Vgw_tb_top &top = *env_.top_;

  for (int p = 0; p < NUM_PORTS; p++) {
    if (!env_.iss_valid_[p]) continue;
    const Issue &iss = env_.iss_[p];
    Track *track = find(iss.thread, iss.rob, iss.seq);
    if (!track) {
      fail("issue on P" + text(p) + " of t" + text(iss.thread) + " rob " + text(iss.rob) + " seq " + text(iss.seq) +
           ", which was never renamed or is no longer held");
      continue;
    }
    if (track->uop->kill_cycle != NO_CYCLE) continue;
    track->issues++;
    track->last_issue = now_;
    if (track->issues > 1) replays_++;
    Instance instance;
    instance.thread = iss.thread;
    instance.rob = iss.rob;
    instance.seq = iss.seq;
    instance.port = p;
    instance.cycle = now_;
    instance.poison = iss.poison;
    instance.load = iss.cls == LOAD;
    units_.push_back(instance);
  }

  uint16_t clear = env_.spec_clear_;
  uint16_t cancel = env_.spec_cancel_;
  for (auto &instance : units_) instance.poison &= uint16_t(~clear);
  auto drop = [&](const Instance &instance) {
    Track *track = find(instance.thread, instance.rob, instance.seq);
    if (track) track->dropped++;
  };
  units_.erase(std::remove_if(units_.begin(), units_.end(),
                              [&](const Instance &instance) {
                                if (!(instance.poison & cancel)) return false;
                                drop(instance);
                                return true;
                              }),
               units_.end());

  for (int l = 0; l < NUM_LOAD_PORTS; l++) {
    if (!((top.i_lsu_valid >> l) & 1)) continue;
    int status = int((top.i_lsu_status >> (2 * l)) & 3);
    for (size_t k = 0; k < units_.size(); k++) {
      Instance &instance = units_[k];
      if (!instance.load || instance.port != PORT_LOAD0 + l || instance.cycle + 3 != now_) continue;
      if (status == LSU_CONFLICT) {
        drop(instance);
        units_.erase(units_.begin() + long(k));
      } else if (status == LSU_MISS) {
        Track *track = find(instance.thread, instance.rob, instance.seq);
        if (track && !track->missed) {
          track->missed = true;
          track->miss_cycle = now_;
        }
      }
      break;
    }
  }

  auto complete = [&](int thread, int rob, int seq, int port, const char *where) {
    Track *track = find(thread, rob, seq);
    // reports for micro-ops killed in this cycle are dropped by the engine
    if (!track || track->uop->kill_cycle != NO_CYCLE) return;
    completions_++;
    track->completions++;
    if (track->completions > 1) {
      fail(env_.describe(*track->uop) + " (rob " + text(rob) + " seq " + text(seq) + ") completes a second time on " +
           where);
    }
    auto it = std::find_if(units_.begin(), units_.end(), [&](const Instance &instance) {
      return instance.thread == thread && instance.rob == rob && instance.seq == seq &&
             (port < 0 || instance.port == port);
    });
    if (it == units_.end()) {
      fail(env_.describe(*track->uop) + " completes on " + where + " without an issue that survived");
    } else {
      units_.erase(it);
    }
  };
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!((top.i_cmp_valid >> p) & 1)) continue;
    Unpacker u(words(top.i_cmp), p, COMPLETE_W);
    int thread = int(u.take(THREAD_W));
    int rob = int(u.take(ROB_W));
    int seq = int(u.take(SEQ_W));
    complete(thread, rob, seq, p, ("completion port " + text(p)).c_str());
  }
  for (int k = 0; k < NUM_LATE; k++) {
    if (!((top.i_late_valid >> k) & 1)) continue;
    Unpacker u(words(top.i_late), k, LATE_W);
    int thread = int(u.take(THREAD_W));
    int rob = int(u.take(ROB_W));
    int seq = int(u.take(SEQ_W));
    complete(thread, rob, seq, -1, ("late bus " + text(k)).c_str());
  }

  // correct resolutions free their checkpoints at the end of this cycle
  for (int b = 0; b < NUM_RESOLVE; b++) {
    if (!((top.i_resolve_valid >> b) & 1)) continue;
    Unpacker u(words(top.i_resolve), b, RESOLVE_W);
    int thread = int(u.take(THREAD_W));
    int rob = int(u.take(ROB_W));
    int seq = int(u.take(SEQ_W));
    u.take(CKPT_W);
    bool mispredict = u.take(1);
    if (mispredict) {
      mispredict_in_[0][thread] = true;
      if (env_.cfg_.measure_mispredict) windows_.push_back({thread, now_, false});
      continue;
    }
    Track *track = find(thread, rob, seq);
    if (track && track->takes_ckpt && track->ckpt_free == NO_CYCLE && track->uop->kill_cycle == NO_CYCLE) {
      track->ckpt_free = now_;
      ckpt_freed_[thread]++;
      note_ckpt_free(*track);
    }
  }

  if (top.i_st_release_valid) unreleased_[top.i_st_release_thread & 3] -= int(top.i_st_release_count);
}

// commits and kills of this cycle leave the tracked set
void Invariants::sweep() {
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = env_.th_[t];
    commits_recent_[t][now_ % 4] = 0;
    if (env_.flush_valid_[t] && env_.flush_[t].kind == FLUSH_MISPREDICT) {
      auto found = th.by_ftag.find(env_.flush_[t].ftag);
      if (found != th.by_ftag.end()) {
        for (auto &track : tracked_[t]) {
          if (track.uop == found->second && track.takes_ckpt && track.ckpt_free == NO_CYCLE) {
            track.ckpt_free = now_;
            ckpt_freed_[t]++;
          }
        }
      }
    }
    auto &list = tracked_[t];

    // the head is the oldest micro-op not on the commit port up to this cycle, killed in it or not.
    // a miss counts from the cycle after its status, and a fill ends it at the edge that ends the fill's cycle.
    bool missed = false;
    for (auto &track : list) {
      if (track.uop->commit_cycle != NO_CYCLE) continue;
      uint64_t done = track.uop->complete_cycle;
      missed = track.is_load && track.missed && track.miss_cycle < now_ && (done == NO_CYCLE || done >= now_);
      break;
    }
    head_missed_[0][t] = missed;
    miss_run_[t] = missed ? miss_run_[t] + 1 : 0;

    list.erase(std::remove_if(list.begin(), list.end(),
                              [&](Track &track) {
                                const Uop &uop = *track.uop;
                                if (uop.commit_cycle == NO_CYCLE && uop.kill_cycle == NO_CYCLE) return false;
                                if (track.takes_ckpt && track.ckpt_free == NO_CYCLE) ckpt_freed_[t]++;
                                if (uop.commit_cycle != NO_CYCLE) {
                                  unreleased_[t] += track.is_store;
                                  commits_recent_[t][now_ % 4] += track.last_issue + 8 >= now_;
                                  int surviving = track.issues - track.dropped;
                                  if (track.completions != 1 || surviving != 1) {
                                    fail("commit of " + env_.describe(uop) + " after " + text(track.issues) +
                                         " issues, " + text(track.dropped) + " dropped and " +
                                         text(track.completions) + " completions");
                                  }
                                }
                                return true;
                              }),
               list.end());
  }
  units_.erase(std::remove_if(units_.begin(), units_.end(),
                              [&](const Instance &instance) {
                                for (auto &track : tracked_[instance.thread]) {
                                  if (track.rob == instance.rob && track.seq == instance.seq) return false;
                                }
                                return true;
                              }),
               units_.end());
}

// every register is exactly one of free, committed-mapped or a live destination
void Invariants::check_ownership() {
  const Vgw_tb_top &top = *env_.top_;
  static std::vector<int> owners[2];
  owners[0].assign(INT_PREGS, 0);
  owners[1].assign(FP_PREGS, 0);
  for (int t = 0; t < NUM_THREADS; t++) {
    for (auto &track : tracked_[t]) {
      if (track.int_dst) owners[0][track.preg]++;
      if (track.fp_dst) owners[1][track.preg]++;
    }
  }
  for (int f = 0; f < 2; f++) {
    int size = f ? FP_PREGS : INT_PREGS;
    for (int p = 0; p < size; p++) {
      bool free = f ? field(top.o_fp_free, p, 1) : field(top.o_int_free, p, 1);
      bool mapped = f ? field(top.o_fp_mapped, p, 1) : field(top.o_int_mapped, p, 1);
      int states = int(free) + int(mapped) + owners[f][p];
      if (states != 1) {
        fail(std::string(f ? "FP" : "integer") + " register " + text(p) + " is free " + text(free) + ", mapped " +
             text(mapped) + " and the destination of " + text(owners[f][p]) + " live micro-ops");
      }
    }
  }
}

// the level register against the model, a cycle behind the level in force
void Invariants::check_level() {
  const Vgw_tb_top &top = *env_.top_;
  for (int t = 0; t < NUM_THREADS; t++) {
    uint32_t level = uint32_t(field(top.o_level, t * LEVEL_W, LEVEL_W));
    level_checks_++;
    if (level != uint32_t(force_level_[t])) {
      fail("the cap level of t" + text(t) + " is " + text(level) + ", the model has " + text(force_level_[t]) +
           " after " + text(epochs_) + " epoch ends (" + climber_.describe() + ")");
    }
  }
}

// epoch end, mode change and miss hold of this cycle, which the caps of the next cycle follow
void Invariants::advance_caps_model() {
  for (int t = 0; t < NUM_THREADS; t++) {
    force_level_[t] = climber_.level_in_force(t, cap_regs_);
    if (miss_run_[t] > cap_regs_.miss_delay) last_hold_cond_[t] = now_;
    uint64_t hold = uint64_t(std::max(cap_regs_.miss_hold, 1));
    held_[t] = cap_regs_.miss_hold_en && last_hold_cond_[t] != NEVER && now_ + 1 <= last_hold_cond_[t] + hold;
  }
  force_regs_ = cap_regs_;

  int commits[NUM_THREADS] = {};
  for (int c = 0; c < COMMIT_WIDTH; c++) commits[env_.cmt_[c].thread] += env_.cmt_valid_[c];
  bool parked[NUM_THREADS];
  for (int t = 0; t < NUM_THREADS; t++) parked[t] = env_.th_[t].park_prev;
  climber_.cycle(cap_regs_, commits, parked);
  epochs_ += climber_.ended;
}

// the occupancy registers against the reference, which sees allocation in R1
void Invariants::check_occupancy() {
  for (int t = 0; t < NUM_THREADS; t++) {
    Counts counts = count(t);
    for (int r : {R_INT, R_FP, R_ROB, R_LQ, R_SQ}) {
      if (occ_rtl_[t][r] != counts.held[r]) {
        fail("OCC_" + std::string(res_label[r]) + " of t" + text(t) + " is " + text(occ_rtl_[t][r]) +
             ", the reference holds " + text(counts.held[r]));
      }
    }
    // the checkpoint count may lag its frees and allocations by a cycle
    int ckpt = occ_rtl_[t][R_CKPT];
    int lower = counts.held[R_CKPT] - ckpt_alloc_[t];
    int upper = counts.held[R_CKPT] + ckpt_freed_[t];
    if (ckpt < lower || ckpt > upper) {
      fail("OCC_CKPT of t" + text(t) + " is " + text(ckpt) + ", the reference holds " + text(counts.held[R_CKPT]) +
           " after " + text(ckpt_alloc_[t]) + " taken and " + text(ckpt_freed_[t]) + " freed");
    }
    ckpt_alloc_[t] = ckpt_freed_[t] = 0;

    // an entry leaves the scheduler count after its issue, so every renamed one not yet issued is in it
    if (occ_rtl_[t][R_SCHED] < counts.held[R_SCHED]) {
      fail("OCC_SCHED of t" + text(t) + " is " + text(occ_rtl_[t][R_SCHED]) + ", below the " +
           text(counts.held[R_SCHED]) + " renamed entries not yet issued");
    }
  }
}

// every other thread is compared in the cycle after a flush, what the engine shows of it against the model
void Invariants::note_isolation_events() {
  bool recent[NUM_THREADS];
  for (int t = 0; t < NUM_THREADS; t++) {
    recent[t] = flush_recent_[t] != NEVER && flush_recent_[t] + 4 >= now_;
    if (ckpt_alloc_[t] || ckpt_freed_[t]) ckpt_busy_[t] = now_;
    if (env_.flush_valid_[t]) flush_recent_[t] = now_;
  }
  int sched_alloc[NUM_THREADS] = {};
  for (auto &slot : r1_) {
    if (slot.valid && slot.needs_sched) sched_alloc[slot.thread]++;
  }

  for (int t = 0; t < NUM_THREADS; t++) {
    if (!env_.flush_valid_[t]) continue;
    for (int u = 0; u < NUM_THREADS; u++) {
      if (u == t || env_.flush_valid_[u]) continue;
      Isolation record;
      record.flush_cycle = now_;
      record.flushed = t;
      record.thread = u;
      for (int r = 0; r < R_COUNT; r++) {
        record.occ_before[r] = occ_rtl_[u][r];
        record.held_before[r] = held_start_[u][r];
      }
      record.sched_alloc = sched_alloc[u] + sched_alloc_prev_[u];
      record.own_flush = recent[u];
      record.ckpt_quiet = ckpt_busy_[u] == NEVER || ckpt_busy_[u] + 2 < now_;
      isolation_.push_back(record);
    }
  }
  for (int t = 0; t < NUM_THREADS; t++) sched_alloc_prev_[t] = sched_alloc[t];
}

// checkpoints: unchanged when the thread took and freed none in the cycles the count may lag.
// scheduler: grows only by the thread's own groups and shrinks only by entries that can have been released.
void Invariants::check_isolation_counts(const Isolation &record, const Counts &counts, const std::string &event) {
  int u = record.thread;
  if (record.ckpt_quiet && (ckpt_busy_[u] == NEVER || ckpt_busy_[u] < record.flush_cycle)) {
    isolation_ckpt_exact_++;
    if (occ_rtl_[u][R_CKPT] != record.occ_before[R_CKPT] || occ_rtl_[u][R_CKPT] != counts.held[R_CKPT]) {
      fail("isolation: OCC_CKPT" + event + " is " + text(occ_rtl_[u][R_CKPT]) + ", was " +
           text(record.occ_before[R_CKPT]) + ", the model holds " + text(counts.held[R_CKPT]));
    }
  }

  int releasable = 0;
  for (auto &track : tracked_[u]) releasable += track.issues > 0 && track.last_issue + 8 >= record.flush_cycle;
  for (int k = 0; k < 4; k++) releasable += commits_recent_[u][k];
  int change = occ_rtl_[u][R_SCHED] - record.occ_before[R_SCHED];
  if (change > record.sched_alloc || change < -releasable) {
    fail("isolation: OCC_SCHED" + event + " changed from " + text(record.occ_before[R_SCHED]) + " to " +
         text(occ_rtl_[u][R_SCHED]) + ", with " + text(record.sched_alloc) + " entries taken and " +
         text(releasable) + " that can have been released");
  }
}

void Invariants::check_isolation() {
  const Vgw_tb_top &top = *env_.top_;
  for (auto &record : isolation_) {
    int u = record.thread;
    std::string event = " of t" + text(u) + " after the flush of t" + text(record.flushed) + " in cycle " +
                        text(record.flush_cycle);
    isolation_checks_++;

    // occupancies that the model counts exactly
    Counts counts = count(u);
    for (int r : {R_INT, R_FP, R_ROB, R_LQ, R_SQ}) {
      if (occ_rtl_[u][r] != counts.held[r]) {
        fail("isolation: OCC_" + std::string(res_label[r]) + event + " is " + text(occ_rtl_[u][r]) + ", was " +
             text(record.occ_before[r]) + ", the model holds " + text(counts.held[r]));
      }
    }

    // the scheduler and checkpoint counts of a thread may still be settling after its own flush
    if (!record.own_flush) check_isolation_counts(record, counts, event);

    // registers: live destinations neither free nor mapped, committed maps mapped
    // the gate build ties the mapped vectors to zero, so only the free vectors are read there
    bool maps_seen = env_.cfg_.skipped_checks.find("ownership ") == std::string::npos;
    const ThreadState &th = env_.th_[u];
    for (auto &track : tracked_[u]) {
      if (!track.int_dst && !track.fp_dst) continue;
      bool fp = track.fp_dst;
      bool free = fp ? field(top.o_fp_free, track.preg, 1) : field(top.o_int_free, track.preg, 1);
      bool mapped = maps_seen && (fp ? field(top.o_fp_mapped, track.preg, 1) : field(top.o_int_mapped, track.preg, 1));
      isolation_regs_++;
      if (free || mapped) {
        fail("isolation: " + std::string(fp ? "FP" : "integer") + " register " + text(track.preg) + ", destination of " +
             env_.describe(*track.uop) + event + ", is " + (free ? "free" : "mapped"));
      }
    }
    for (int f = 0; f < 2; f++) {
      for (int a = f ? 0 : 1; a < ARCH_REGS; a++) {
        const UopPtr &writer = th.cmap[f][a];
        Tag tag = writer ? writer->dst_tag : env_.initial_tag(u, f, a);
        bool free = f ? field(top.o_fp_free, tag.preg, 1) : field(top.o_int_free, tag.preg, 1);
        bool mapped = !maps_seen || (f ? field(top.o_fp_mapped, tag.preg, 1) : field(top.o_int_mapped, tag.preg, 1));
        isolation_regs_++;
        if (free || !mapped) {
          fail("isolation: " + std::string(f ? "f" : "x") + text(a) + event + " is committed to register " +
               text(tag.preg) + ", which is " + (free ? "free" : "not mapped"));
        }
      }
    }
  }
  isolation_.clear();
}

// every structure of a renaming thread against the caps in force, as gw_acct checks it: the occupancy at the
// start of the cycle plus the share's demand, checked with a zero demand too, and checkpoints only when requested
void Invariants::check_caps() {
  for (int t = 0; t < NUM_THREADS; t++) {
    if (!took_[t]) continue;
    if (!capped(t)) {
      cap_skips_++;
      uncapped_groups_++;
      continue;
    }
    cap_checks_++;
    held_groups_ += held_[t];
    int demand[R_COUNT] = {};
    for (auto &slot : r1_) {
      if (!slot.valid || slot.thread != t) continue;
      demand[R_ROB]++;
      demand[R_INT] += slot.int_dst;
      demand[R_FP] += slot.fp_dst;
      demand[R_LQ] += slot.is_load;
      demand[R_SQ] += slot.is_store;
      demand[R_CKPT] += slot.takes_ckpt;
      demand[R_SCHED] += slot.needs_sched;
    }

    // the scheduler count is the engine's own, held to the model's lower bound by check_occupancy
    int start[R_COUNT];
    for (int r = 0; r < R_COUNT; r++) start[r] = held_start_[t][r];
    start[R_SCHED] = occ_rtl_[t][R_SCHED];
    for (int r = 0; r < R_COUNT; r++) {
      if (r == R_CKPT && !demand[r]) continue;
      uint32_t limit = cap(t, r);
      if (uint32_t(start[r] + demand[r]) > limit) {
        fail("t" + text(t) + " renamed " + text(took_[t]) + " holding " + text(start[r]) + " " + res_label[r] +
             " with a demand of " + text(demand[r]) + ", above its cap of " + text(limit) + " at " +
             (held_[t] ? "MISS_LEVEL " + text(force_regs_.miss_level) : "level " + text(force_level_[t])));
      }
    }
  }
}

// stall causes of the R1 cycle against the queue, recovery and park state of the reference
void Invariants::check_stalls() {
  uint32_t pulses = env_.top_->o_stall;
  for (int t = 0; t < NUM_THREADS; t++) {
    uint32_t bits = (pulses >> (t * NUM_STALLS)) & 0xF;
    if (bits & (bits - 1)) fail("t" + text(t) + " reports more than one stall cause in a cycle");

    int queue = queued(t);
    int head = std::min(queue, RENAME_WIDTH);
    if (head == RENAME_WIDTH) {
      const ThreadState &th = env_.th_[t];
      int requests = 0;
      for (int k = 0; k < RENAME_WIDTH; k++) {
        const Uop &uop = *th.live[tracked_[t].size() + size_t(k)];
        requests += uop.op.ckpt && !uop.op.dec_exc;
      }
      head_branches_[requests]++;
    }
    bool blocked = env_.flush_valid_[t] || mispredict_in_[1][t];
    bool unsure = false;
    for (int k = 1; k < 4; k++) unsure = unsure || park_in_[k][t];
    unsure = unsure || ((env_.parked_ >> t) & 1);
    if (unsure || blocked) {
      stall_skips_++;
      if (blocked && bits) fail("t" + text(t) + " reports a stall in a cycle with a recovery event registered");
      continue;
    }
    stall_compares_++;
    bool expect = queue > 0 && took_[t] < head;
    if (expect != (bits != 0)) {
      fail("t" + text(t) + " stall report " + text(bits) + " with " + text(queue) + " queued and " + text(took_[t]) +
           " renamed, the reference expects " + (expect ? "a stall" : "none"));
      continue;
    }
    if (!bits) continue;
    if (((bits >> CAUSE_SLOT) & 1) && took_[t] > 0 && used_ < RENAME_WIDTH) {
      fail("t" + text(t) + " reports STALL_SLOT after taking " + text(took_[t]) + " of a group of " + text(used_));
    }
    int split = split_expect(t);
    if (split > 0 && !((bits >> CAUSE_CAP) & 1) && !((bits >> CAUSE_CKPT) & 1)) {
      fail("t" + text(t) + " stall report " + text(bits) + " where its next micro-op exceeds a cap for sure");
    }
    if (split < 0 && ((bits >> CAUSE_CAP) & 1)) {
      fail("t" + text(t) + " reports STALL_CAP where its next micro-op fits every cap for sure");
    }
    if ((bits >> CAUSE_CKPT) & 1) {
      const ThreadState &th = env_.th_[t];
      size_t next = tracked_[t].size() + size_t(took_[t]);
      // the renamed slots of this cycle are not yet tracked
      bool request = next < th.live.size() && th.live[next]->op.ckpt && !th.live[next]->op.dec_exc;
      if (!request) fail("t" + text(t) + " reports STALL_CKPT where its share ended at no checkpoint request");
    }
  }
}

// cap or pool: 1 when the share surely stopped at a cap, -1 when the next micro-op surely fits every cap,
// 0 when the reference cannot tell. Both readings of the holdings are tried, those at the start of the
// cycle and those after its commits, and the caps settle for eight cycles after a level change or a write.
int Invariants::split_expect(int thread) {
  const ThreadState &th = env_.th_[thread];
  size_t next_index = tracked_[thread].size() + size_t(took_[thread]);
  if (next_index >= th.live.size()) return 0;

  // prefix demand: this cycle's share plus the micro-op where it ended
  const Uop &next = *th.live[next_index];
  bool exc = next.op.dec_exc;
  int demand[R_COUNT] = {};
  for (auto &slot : r1_) {
    if (!slot.valid || slot.thread != thread) continue;
    demand[R_ROB]++;
    demand[R_INT] += slot.int_dst;
    demand[R_FP] += slot.fp_dst;
    demand[R_LQ] += slot.is_load;
    demand[R_SQ] += slot.is_store;
    demand[R_SCHED] += slot.needs_sched;
    demand[R_CKPT] += slot.takes_ckpt;
  }
  demand[R_ROB]++;
  demand[R_INT] += !exc && has_dst(next.op.dst) && !next.op.dst.fp;
  demand[R_FP] += !exc && has_dst(next.op.dst) && next.op.dst.fp;
  demand[R_LQ] += !exc && next.op.cls == LOAD;
  demand[R_SQ] += !exc && next.op.cls == STORE;
  demand[R_SCHED] += !exc;
  bool request = !exc && next.op.ckpt;
  demand[R_CKPT] += request;

  if (!capped(thread)) {
    split_fit_++;
    return -1;
  }
  for (int r : {R_INT, R_FP, R_ROB, R_LQ, R_SQ, R_SCHED}) {
    int start = r == R_SCHED ? occ_rtl_[thread][r] : held_start_[thread][r];
    if (uint32_t(start + demand[r]) > cap(thread, r)) {
      split_cap_++;
      return 1;
    }
  }

  // a request past the checkpoint cap may be reported as either cause
  if (request && uint32_t(held_start_[thread][R_CKPT] + demand[R_CKPT]) > cap(thread, R_CKPT)) return 0;
  split_fit_++;
  return -1;
}

// the fetch gate outside park: recovery pending, a failed cap check, a missed load at the head.
// the gate is judged a cycle late, because the engine's head can be a cycle ahead of the commit port.
void Invariants::check_fetch_gate() {
  uint32_t gate = gate_prev_;
  gate_prev_ = env_.top_->o_fetch_gate;
  uint32_t parked = parked_prev_;
  parked_prev_ = env_.parked_;
  if (since_reset_ <= HISTORY + 1) return;
  bool gate_miss = reg(GW_CTRL) & GW_CTRL_GATE_MISS_EN;
  for (int t = 0; t < NUM_THREADS; t++) {
    bool high = (gate >> t) & 1;
    bool must = false;
    bool may = ((parked >> t) & 1) != 0;
    for (int k = 0; k < 5; k++) {
      may = may || park_in_[k][t] || flushed_[k][t] || mispredict_in_[k][t] || (gate_miss && head_missed_[k][t]);
      if (k >= 2 && k <= 3) may = may || stalled_[k][t];
    }
    if (park_in_[2][t] && park_in_[3][t]) must = true;
    if (gate_miss && head_missed_[1][t] && head_missed_[2][t] && head_missed_[3][t] && head_missed_[4][t]) must = true;
    if (must) {
      gate_must_++;
      if (!high) fail("o_fetch_gate of t" + text(t) + " was low while the thread was parking or waited on a missed load");
    } else if (!may) {
      gate_must_not_++;
      if (high) {
        std::string message = "o_fetch_gate of t" + text(t) + " was high in cycle " + text(env_.since_reset_ - 1) +
                              " after reset with no park, recovery, cap failure or missed load";
        if (env_.cfg_.known_checks.find("fetch-gate-low") == std::string::npos) {
          fail(message);
        } else if (known_gate_++ == 0) {
          std::printf("KNOWN invariant: %s\n", message.c_str());
        }
      }
    }
  }
}

// another thread with micro-ops and free resources is not given a slot during a mispredict
void Invariants::measure_lost_slots() {
  if (!env_.cfg_.measure_mispredict) return;
  windows_.erase(std::remove_if(windows_.begin(), windows_.end(),
                                [&](Window &window) {
                                  if (now_ == window.start + 1) window.flushed = env_.flush_valid_[window.thread];
                                  if (now_ > window.start && !window.flushed) return true;
                                  if (now_ > window.start + 12) return true;
                                  // the window closes at the first new-path micro-op in R1
                                  for (auto &slot : r1_) {
                                    if (!slot.valid || slot.thread != window.thread || now_ <= window.start + 1) continue;
                                    auto found = env_.th_[slot.thread].by_ftag.find(slot.ftag);
                                    if (found != env_.th_[slot.thread].by_ftag.end() &&
                                        found->second->transfer_cycle > window.start) {
                                      return true;
                                    }
                                  }
                                  return false;
                                }),
                 windows_.end());
  if (windows_.empty()) return;
  window_cycles_++;
  open_cycles_ += used_ < RENAME_WIDTH;

  const Vgw_tb_top &top = *env_.top_;
  int threads_in_group = 0;
  for (int t = 0; t < NUM_THREADS; t++) threads_in_group += took_[t] > 0;

  // free pools seen in this cycle, with the group's own demand
  int group_int = 0, group_fp = 0, group_ckpt = 0, group_bank[ROB_BANKS] = {};
  for (auto &slot : r1_) {
    if (!slot.valid) continue;
    group_int += slot.int_dst;
    group_fp += slot.fp_dst;
    group_ckpt += slot.takes_ckpt;
    group_bank[slot.rob % ROB_BANKS]++;
  }
  auto banks_free = [&](bool fp) {
    int size = fp ? FP_PREGS : INT_PREGS;
    int per_bank[4] = {};
    for (int p = 1; p < size; p++) per_bank[p % 4] += fp ? field(top.o_fp_free, p, 1) : field(top.o_int_free, p, 1);
    return *std::min_element(per_bank, per_bank + 4) >= 2;
  };
  bool int_pool = banks_free(false);
  bool fp_pool = banks_free(true);
  int total_rob = 0, total_sched = 0, total_lq = 0, total_sq = 0, total_ckpt = 0;
  Counts counts[NUM_THREADS];
  for (int t = 0; t < NUM_THREADS; t++) {
    counts[t] = count(t);
    total_rob += counts[t].held[R_ROB];
    total_sched += counts[t].sched_upper;
    total_lq += counts[t].held[R_LQ];
    total_sq += counts[t].held[R_SQ];
    // a checkpoint freed in this cycle can be taken only in the next
    counts[t].held[R_CKPT] = std::max(counts[t].held[R_CKPT], held_start_[t][R_CKPT]);
    total_ckpt += counts[t].held[R_CKPT];
  }

  for (int u = 0; u < NUM_THREADS; u++) {
    bool recovering = false;
    for (auto &window : windows_) recovering = recovering || window.thread == u;
    if (recovering || env_.flush_valid_[u] || mispredict_in_[1][u] || park_in_[1][u] || park_in_[2][u]) continue;
    int queue = queued(u);
    int head = std::min(queue, RENAME_WIDTH);
    if (took_[u] >= head || used_ >= RENAME_WIDTH) continue;
    if (took_[u] == 0 && threads_in_group >= 2) continue;

    // the next micro-op of the thread must fit every cap and pool with room to spare
    const ThreadState &th = env_.th_[u];
    const Uop &next = *th.live[tracked_[u].size() + size_t(took_[u])];
    bool exc = next.op.dec_exc;
    bool int_dst = !exc && has_dst(next.op.dst) && !next.op.dst.fp;
    bool fp_dst = !exc && has_dst(next.op.dst) && next.op.dst.fp;
    bool ckpt = !exc && next.op.ckpt;
    int share[R_COUNT] = {};
    for (int s = 0; s < RENAME_WIDTH; s++) {
      const R1Slot &slot = r1_[s];
      if (!slot.valid || slot.thread != u) continue;
      share[R_INT] += slot.int_dst;
      share[R_FP] += slot.fp_dst;
      share[R_LQ] += slot.is_load;
      share[R_SQ] += slot.is_store;
      share[R_CKPT] += slot.takes_ckpt;
    }
    share[R_ROB] = took_[u] + 1;
    share[R_SCHED] = took_[u] + 1;
    share[R_INT] += int_dst;
    share[R_FP] += fp_dst;
    share[R_LQ] += !exc && next.op.cls == LOAD;
    share[R_SQ] += !exc && next.op.cls == STORE;
    share[R_CKPT] += ckpt;
    bool fits = true;
    if (held_[u]) fits = false;
    for (int r = 0; r < R_COUNT && fits; r++) {
      int held = r == R_SCHED ? counts[u].sched_upper : counts[u].held[r];
      if (uint32_t(held + share[r]) > own_cap(u, r)) fits = false;
    }
    if (int_dst && (!int_pool || group_int + 1 > RENAME_WIDTH)) fits = false;
    if (fp_dst && (!fp_pool || group_fp + 1 > RENAME_WIDTH)) fits = false;
    if (ckpt && (total_ckpt + group_ckpt + 2 > 16 || group_ckpt + 1 > 2)) fits = false;
    int bank = env_.th_[u].seq_known ? env_.expected_seq(next) % ROB_BANKS : -1;
    if (bank < 0 || group_bank[bank] + 1 > 2 || total_rob + used_ + 8 > ROB_ENTRIES) fits = false;
    if (total_sched + used_ + 2 > 64 || total_lq + used_ + 1 > 64 || total_sq + used_ + 1 > 48) fits = false;
    if (!fits) continue;

    lost_slots_++;
    if (first_lost_.empty()) {
      first_lost_ = "cycle " + text(now_) + " t" + text(u) + " took " + text(took_[u]) + " of " + text(head) +
                    " in a group of " + text(used_);
    }
  }
}

bool Invariants::in_rate_window() const {
  const Config &cfg = env_.cfg_;
  return cfg.measure_rename && now_ >= cfg.measure_from && (cfg.measure_to == 0 || now_ < cfg.measure_to);
}

// first cycle in which every source of the micro-op can be selected, from its producers' issues
uint64_t Invariants::operands_ready(const Uop &uop) const {
  uint64_t ready = 0;
  for (auto &producer : uop.producer) {
    if (!producer) continue;
    if (producer->first_issue == NO_CYCLE) return NEVER;
    uint64_t at = NEVER;
    switch (producer->op.cls) {
      case ALU:
      case BRANCH:
        at = producer->first_issue + 1;
        break;
      case MUL:
        at = producer->first_issue + 3;
        break;
      case LOAD:
      case FPU:
        at = producer->first_issue + 4;
        break;
      default:
        if (producer->complete_cycle != NO_CYCLE) at = producer->complete_cycle + 1;
        break;
    }
    if (at == NEVER) return NEVER;
    ready = std::max(ready, at);
  }
  return ready;
}

// A checkpoint taken in R1 of cycle c and freed at the end of cycle f is out of the pool for f - c cycles.
// A branch renamed in c is on its issue port in c + 4 at the earliest, later if it waits on operands or its port.
void Invariants::note_ckpt_free(const Track &track) {
  const Config &cfg = env_.cfg_;
  if (!cfg.measure_rename || track.r1_cycle < cfg.measure_from || track.r1_cycle >= cfg.measure_to) return;
  uint64_t life = now_ - track.r1_cycle;
  life_hist_[std::min<uint64_t>(life, LIFE_BINS - 1)]++;
  life_count_++;
  life_sum_ += life;
  uint64_t earliest = track.r1_cycle + 4;
  uint64_t ready = operands_ready(*track.uop);
  if (ready != NEVER && ready > earliest) {
    life_operand_sum_ += ready - earliest;
    earliest = ready;
  }
  uint64_t issue = track.uop->first_issue;
  if (issue != NO_CYCLE && issue > earliest) life_port_sum_ += issue - earliest;
}

void Invariants::probe_rate() {
  if (!in_rate_window()) return;
  rate_cycles_++;
  group_sizes_[used_]++;
  int held = 0;
  for (int t = 0; t < NUM_THREADS; t++) held += occ_rtl_[t][R_CKPT];
  held_hist_[std::min(held, NUM_CHECKPOINTS)]++;

  // group contents, port use and pool occupancy
  int requests = 0;
  for (auto &slot : r1_) {
    if (!slot.valid) continue;
    requests += slot.takes_ckpt;
    renamed_class_[slot.cls & 7]++;
  }
  if (used_) ckpt_groups_[requests]++;
  for (int p = 0; p < NUM_PORTS; p++) port_issues_[p] += env_.iss_valid_[p];
  for (int r = 0; r < R_COUNT; r++) {
    int total = 0;
    for (int t = 0; t < NUM_THREADS; t++) total += occ_rtl_[t][r];
    occ_sum_[r] += uint64_t(total);
    occ_peak_[r] = std::max(occ_peak_[r], total);
  }

  // micro-ops that could be on a port, against an idle port of their class
  uint8_t idle = 0;
  for (int p = 0; p < NUM_PORTS; p++) idle |= uint8_t(!env_.iss_valid_[p]) << p;
  for (int t = 0; t < NUM_THREADS; t++) {
    for (auto &track : tracked_[t]) {
      if (!track.needs_sched || track.uop->first_issue != NO_CYCLE || now_ < track.r1_cycle + 4) continue;
      uint64_t ready = operands_ready(*track.uop);
      if (ready == NEVER || ready > now_) continue;
      bool port_idle = (class_ports(track.uop->op.cls) & idle) != 0;
      ready_waits_++;
      ready_waits_port_idle_ += port_idle;
      if (track.takes_ckpt) {
        branch_waits_++;
        branch_waits_port_idle_ += port_idle;
      }
    }
  }

  const Vgw_tb_top &top = *env_.top_;
  uint32_t pulses = top.o_stall;
  for (int t = 0; t < NUM_THREADS; t++) {
    uint32_t bits = (pulses >> (t * NUM_STALLS)) & 0xF;
    const ThreadState &th = env_.th_[t];
    size_t next = tracked_[t].size() + size_t(took_[t]);
    if ((bits >> CAUSE_CKPT) & 1) {
      ckpt_stalls_++;
      int state[4] = {};
      for (auto &track : tracked_[t]) {
        if (!track.takes_ckpt || (track.ckpt_free != NO_CYCLE && track.ckpt_free != now_)) continue;
        uint64_t ready = operands_ready(*track.uop);
        int k = track.ckpt_free == now_ ? 3 : now_ < track.r1_cycle + 4 ? 0 : (ready == NEVER || ready > now_) ? 1 : 2;
        state[k]++;
      }
      for (int k = 0; k < 4; k++) ckpt_stall_held_[k] += state[k];

      // the share would have fitted had this cycle's resolutions been free already
      int queued_now = queued(t) - took_[t];
      int requests = 0;
      for (size_t k = next; k < th.live.size() && int(k - next) < std::min(queued_now, RENAME_WIDTH - took_[t]); k++) {
        requests += th.live[k]->op.ckpt && !th.live[k]->op.dec_exc;
      }
      int taken_now = 0;
      for (int s = 0; s < RENAME_WIDTH; s++) taken_now += r1_[s].valid && r1_[s].takes_ckpt;
      if (requests + taken_now <= NUM_CHECKPOINTS - held + state[3]) ckpt_stalls_reuse_++;
      if (env_.cfg_.verbose) {
        std::printf("rate ckpt stall cycle %llu t%d took %d held %d: renaming %d, waiting on operands %d, ready %d, "
                    "resolving %d\n",
                    static_cast<unsigned long long>(now_), t, took_[t], held, state[0], state[1], state[2], state[3]);
      }
    }
    if ((bits >> CAUSE_POOL) & 1) {
      pool_stalls_++;
      int int_free = 0;
      int fp_free = 0;
      for (int p = 0; p < INT_PREGS; p++) int_free += int(field(top.o_int_free, p, 1));
      for (int p = 0; p < FP_PREGS; p++) fp_free += int(field(top.o_fp_free, p, 1));
      int occ[R_COUNT] = {};
      for (int u = 0; u < NUM_THREADS; u++) {
        for (int r = 0; r < R_COUNT; r++) occ[r] += occ_rtl_[u][r];
      }
      int bank_held[ROB_BANKS] = {};
      for (int u = 0; u < NUM_THREADS; u++) {
        for (auto &track : tracked_[u]) bank_held[track.rob % ROB_BANKS]++;
      }
      std::string ahead;
      for (size_t k = next; k < th.live.size() && k < next + RENAME_WIDTH - size_t(took_[t]); k++) {
        const Uop &uop = *th.live[k];
        ahead += std::string(" ") + class_name(uop.op.cls) +
                 (has_dst(uop.op.dst) && !uop.op.dec_exc ? (uop.op.dst.fp ? "/fp" : "/int") : "");
      }

      // scheduler holders: renamed and not yet written, waiting (ready or not), issued loads before their status
      int renaming = 0;
      int waiting = 0;
      int ready_now = 0;
      int loads = 0;
      int behind_store = 0;
      int stores_on_operands = 0;
      for (int u = 0; u < NUM_THREADS; u++) {
        bool older_store = false;
        for (auto &track : tracked_[u]) {
          if (!track.needs_sched) continue;
          uint64_t issue = track.uop->first_issue;
          uint64_t ready = operands_ready(*track.uop);
          bool operands = ready != NEVER && ready <= now_;
          if (now_ < track.r1_cycle + 3) {
            renaming++;
          } else if (issue == NO_CYCLE) {
            waiting++;
            ready_now += operands;
            behind_store += track.is_load && operands && older_store;
            stores_on_operands += track.is_store && !operands;
          } else if (track.is_load && now_ <= issue + 3) {
            loads++;
          }
          if (track.is_store && issue == NO_CYCLE) older_store = true;
        }
      }
      std::printf("rate pool stall cycle %llu t%d took %d: int free %d, fp free %d, rob %d (banks %d %d %d %d), "
                  "sched %d (renaming %d, waiting %d of which ready %d, loads before status %d, ready loads behind "
                  "a store %d, stores waiting on operands %d), lq %d, sq %d; next%s\n",
                  static_cast<unsigned long long>(now_), t, took_[t], int_free, fp_free, occ[R_ROB], bank_held[0],
                  bank_held[1], bank_held[2], bank_held[3], occ[R_SCHED], renaming, waiting, ready_now, loads,
                  behind_store, stores_on_operands, occ[R_LQ], occ[R_SQ], ahead.c_str());
    }
  }
}

void Invariants::print_rate() const {
  double cycles = double(std::max<uint64_t>(rate_cycles_, 1));
  double life = life_count_ ? double(life_sum_) / double(life_count_) : 0.0;
  double held = 0;
  for (int k = 0; k <= NUM_CHECKPOINTS; k++) held += double(k) * double(held_hist_[k]);
  std::printf("rate window cycles=%llu groups by size:", static_cast<unsigned long long>(rate_cycles_));
  for (int k = 0; k <= RENAME_WIDTH; k++) std::printf(" %d:%llu", k, static_cast<unsigned long long>(group_sizes_[k]));
  std::printf("\n");
  std::printf("rate checkpoints taken=%llu per_cycle=%.3f mean_life=%.2f rate_times_life=%.2f mean_held=%.2f "
              "life_parts rename_to_port=4 operands=%.2f port=%.2f\n",
              static_cast<unsigned long long>(life_count_), double(life_count_) / cycles, life,
              double(life_count_) / cycles * life, held / cycles,
              life_count_ ? double(life_operand_sum_) / double(life_count_) : 0.0,
              life_count_ ? double(life_port_sum_) / double(life_count_) : 0.0);
  std::printf("rate checkpoint life histogram:");
  for (int k = 0; k < LIFE_BINS; k++) {
    if (life_hist_[k]) std::printf(" %d%s:%llu", k, k == LIFE_BINS - 1 ? "+" : "", static_cast<unsigned long long>(life_hist_[k]));
  }
  std::printf("\nrate checkpoints held per cycle:");
  for (int k = 0; k <= NUM_CHECKPOINTS; k++) std::printf(" %d:%llu", k, static_cast<unsigned long long>(held_hist_[k]));
  std::printf("\nrate ckpt stalls=%llu, branches holding them: renaming %llu, waiting on operands %llu, ready %llu, "
              "resolving %llu; fitting with this cycle's resolutions %llu; pool stalls=%llu\n",
              static_cast<unsigned long long>(ckpt_stalls_), static_cast<unsigned long long>(ckpt_stall_held_[0]),
              static_cast<unsigned long long>(ckpt_stall_held_[1]), static_cast<unsigned long long>(ckpt_stall_held_[2]),
              static_cast<unsigned long long>(ckpt_stall_held_[3]), static_cast<unsigned long long>(ckpt_stalls_reuse_),
              static_cast<unsigned long long>(pool_stalls_));
  std::printf("rate groups by checkpoints taken:");
  for (int k = 0; k <= RENAME_WIDTH; k++) std::printf(" %d:%llu", k, static_cast<unsigned long long>(ckpt_groups_[k]));
  uint64_t renamed = 0;
  for (auto count : renamed_class_) renamed += count;
  std::printf("\nrate classes renamed:");
  for (int c = 0; c < 8; c++) {
    std::printf(" %s %.1f%%", class_name(c), renamed ? 100.0 * double(renamed_class_[c]) / double(renamed) : 0.0);
  }
  std::printf("\nrate issues per port and cycle:");
  for (int p = 0; p < NUM_PORTS; p++) std::printf(" P%d %.3f", p, double(port_issues_[p]) / cycles);
  std::printf("\nrate occupancy mean/peak:");
  for (int r = 0; r < R_COUNT; r++) std::printf(" %s %.1f/%d", res_label[r], double(occ_sum_[r]) / cycles, occ_peak_[r]);
  std::printf("\n");
  std::printf("rate cycles ready and not on a port: branches %llu (with a branch port idle %llu), all %llu (with a "
              "legal port idle %llu)\n",
              static_cast<unsigned long long>(branch_waits_), static_cast<unsigned long long>(branch_waits_port_idle_),
              static_cast<unsigned long long>(ready_waits_), static_cast<unsigned long long>(ready_waits_port_idle_));
}

void Invariants::print() {
  std::printf(
      "invariants cycles=%llu cap_checks=%llu uncapped_groups=%llu held_groups=%llu epochs=%llu completions=%llu "
      "replays=%llu isolation_checks=%llu isolation_ckpt=%llu isolation_regs=%llu "
      "stall_compares=%llu stall_skips=%llu split_cap=%llu split_fit=%llu gate_high=%llu gate_low=%llu "
      "known_gate_low=%llu level_checks=%llu\n",
      static_cast<unsigned long long>(checked_cycles_), static_cast<unsigned long long>(cap_checks_),
      static_cast<unsigned long long>(uncapped_groups_), static_cast<unsigned long long>(held_groups_),
      static_cast<unsigned long long>(epochs_), static_cast<unsigned long long>(completions_),
      static_cast<unsigned long long>(replays_), static_cast<unsigned long long>(isolation_checks_),
      static_cast<unsigned long long>(isolation_ckpt_exact_), static_cast<unsigned long long>(isolation_regs_),
      static_cast<unsigned long long>(stall_compares_), static_cast<unsigned long long>(stall_skips_),
      static_cast<unsigned long long>(split_cap_), static_cast<unsigned long long>(split_fit_),
      static_cast<unsigned long long>(gate_must_), static_cast<unsigned long long>(gate_must_not_),
      static_cast<unsigned long long>(known_gate_), static_cast<unsigned long long>(level_checks_));
  std::printf("groups by checkpoints taken: 0:%llu 1:%llu 2:%llu 3:%llu 4:%llu\n",
              static_cast<unsigned long long>(branch_groups_[0]), static_cast<unsigned long long>(branch_groups_[1]),
              static_cast<unsigned long long>(branch_groups_[2]), static_cast<unsigned long long>(branch_groups_[3]),
              static_cast<unsigned long long>(branch_groups_[4]));
  for (int t = 0; t < NUM_THREADS; t++) {
    std::printf("t%d stall pulses CAP %u POOL %u CKPT %u SLOT %u\n", t, stall_count_[t][CAUSE_CAP],
                stall_count_[t][CAUSE_POOL], stall_count_[t][CAUSE_CKPT], stall_count_[t][CAUSE_SLOT]);
  }
  std::printf("queue heads by checkpoint requests: 0:%llu 1:%llu 2:%llu 3:%llu 4:%llu\n",
              static_cast<unsigned long long>(head_branches_[0]), static_cast<unsigned long long>(head_branches_[1]),
              static_cast<unsigned long long>(head_branches_[2]), static_cast<unsigned long long>(head_branches_[3]),
              static_cast<unsigned long long>(head_branches_[4]));
  if (env_.cfg_.measure_rename) {
    print_rate();
    print_full_groups();
    // a mix with branch quads must have renamed both kinds of group in the window
    if (env_.cfg_.p_branch_group > 0 && (ckpt_groups_[3] == 0 || ckpt_groups_[4] == 0)) {
      fail("the window renamed " + text(ckpt_groups_[3]) + " groups of three and " + text(ckpt_groups_[4]) +
           " of four checkpoint-taking branches, although the mix has branch quads");
    }
  }
  if (env_.cfg_.measure_mispredict) {
    bool met = window_cycles_ > 0 && lost_slots_ == 0;
    if (!met) env_.target_missed_ = true;
    std::printf(
        "MEASURE name=mispredict_lost_slots value=%llu target=0 unit=slots window_cycles=%llu open_cycles=%llu "
        "result=%s\n",
        static_cast<unsigned long long>(lost_slots_), static_cast<unsigned long long>(window_cycles_),
        static_cast<unsigned long long>(open_cycles_),
                window_cycles_ == 0 ? "incomplete" : met ? "met" : "missed");
    if (!first_lost_.empty()) std::printf("first lost slot: %s\n", first_lost_.c_str());
    // an incomplete result is not a missed target, which test-top-measure-known would let pass
    if (window_cycles_ == 0) env_.fail("no mispredict window was measured, so no lost slot could be seen");
  }
}

}  // namespace gwtb
