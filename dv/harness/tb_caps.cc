#include "tb_caps.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "Vgw_tb_top.h"
#include "gw_regs.h"

namespace gwtb {

namespace {

enum Res { RES_INT, RES_FP, RES_ROB, RES_SCHED, RES_LQ, RES_SQ, RES_CKPT, NUM_RES };
const char *res_name[NUM_RES] = {"INT", "FP", "ROB", "SCHED", "LQ", "SQ", "CKPT"};
const int res_size[NUM_RES] = {131, 64, 192, 64, 64, 48, 16};
static_assert(NUM_RES == NUM_CAP_RES, "cap structures");

// structures whose occupancy the harness counts itself
const Res counted_res[] = {RES_INT, RES_FP, RES_ROB, RES_LQ, RES_SQ};

// cycles after an epoch end or a register write before gw_acct uses the new caps (three
// for a per-thread result, one more for the caps register)
constexpr uint64_t CAP_DELAY = 4;
// a margin for the head, miss and hold flags, which are registered on their way to gw_acct
constexpr uint64_t HOLD_MARGIN = 4;

bool parse_int(const std::string &text, long &value) {
  char *end = nullptr;
  value = std::strtol(text.c_str(), &end, 0);
  return !text.empty() && *end == '\0';
}

bool parse_real(const std::string &text, double &value) {
  char *end = nullptr;
  value = std::strtod(text.c_str(), &end);
  return !text.empty() && *end == '\0' && value >= 0.0;
}

}  // namespace

// register map

int CapRegs::cap(int level, int res) const {
  uint32_t word = res < RES_LQ ? ratio0 : ratio1;
  int shift = 8 * (res < RES_LQ ? res : res - RES_LQ);
  int ratio = int((word >> shift) & 0xFF);
  return std::max(1, std::min(level * ratio / 8, res_size[res]));
}

bool CapRegs::write(uint32_t addr, uint32_t data) {
  switch (addr) {
    case GW_CTRL:
      mode = (data & GW_CTRL_MODE_MASK) >= 2 ? CAP_THREAD : int(data & GW_CTRL_MODE_MASK);
      miss_hold_en = (data & GW_CTRL_MISS_HOLD_EN) != 0;
      return true;
    case GW_LEVEL_LOW: low = int(data & GW_LEVEL_MASK); return true;
    case GW_LEVEL_HIGH: high = int(data & GW_LEVEL_MASK); return true;
    case GW_LEVEL_STEP: step = int(data & GW_LEVEL_MASK); return true;
    case GW_LEVEL_INIT: init = int(data & GW_LEVEL_MASK); return true;
    case GW_EPOCH: epoch = data; return true;
    case GW_THRESHOLD: threshold = data; return true;
    case GW_SETTLE: settle = data; return true;
    case GW_GUARD:
      guard_shift = int(data & 0x1F);
      guard_slack = data >> 16;
      return true;
    case GW_TRIAL:
      pairs = int(data & GW_TRIAL_PAIRS_MASK);
      bar_shift = int((data >> GW_TRIAL_BAR_SHIFT_SHIFT) & GW_TRIAL_BAR_SHIFT_MASK);
      return true;
    case GW_GRACE: grace = int(data & 0xFF); return true;
    case GW_MISS_LEVEL: miss_level = int(data & GW_LEVEL_MASK); return true;
    case GW_MISS_HOLD: miss_hold = int(data & 0xFFFF); return true;
    case GW_MISS_DELAY: miss_delay = int(data & 0xFFFF); return true;
    case GW_RATIO0: ratio0 = data; return true;
    case GW_RATIO1: ratio1 = data & 0xFFFFFF; return true;
    default: break;
  }
  for (int t = 0; t < NUM_THREADS; t++) {
    if (addr == GW_FIXED_LEVEL(t)) {
      fixed[t] = int(data & GW_LEVEL_MASK);
      return true;
    }
  }
  return false;
}

// reference climber

namespace {

uint32_t saturate(uint64_t value) { return uint32_t(std::min<uint64_t>(value, UINT32_MAX)); }

}  // namespace

void Climber::restart(int mode, const CapRegs &regs) {
  mode_ = mode;
  first_ = true;
  stored_ = 0;
  global_level_ = regs.init;
  global_up_ = true;
  global_grace_ = 0;
  search_ = SearchState();
  for (ThreadClimb &climb : search_.climb) climb.accepted = regs.init;
  for (int t = 0; t < NUM_THREADS; t++) in_force_[t] = mode == CAP_FIXED ? regs.fixed[t] : regs.init;
  pending_cycles_ = 0;
}

void Climber::reset(const CapRegs &regs) {
  restart(regs.mode, regs);
  offset = 0;
  ended = false;
  counts = EpochCounts();
  last_counts = EpochCounts();
  park_record = false;
  settings_record = false;
  last_epoch_ = regs.epoch;
  last_settle_ = regs.settle;
  last_low_ = regs.low;
  last_high_ = regs.high;
  for (bool &parked : parked_last_) parked = false;
}

int Climber::bound_low(const CapRegs &regs) const { return std::min(regs.low, regs.high); }

int Climber::bound_high(const CapRegs &regs) const { return std::max(regs.low, regs.high); }

// the reference climber's step, which lands on a bound and turns there
void Climber::global_epoch(uint32_t total, const CapRegs &regs) {
  if (global_grace_ > 0) {
    global_grace_--;
    first_ = global_grace_ == 0;
    return;
  }
  if (!first_ && uint64_t(total) <= stored_ + regs.threshold) {
    drops++;
    below_threshold += uint64_t(total) > stored_;
    global_grace_ = regs.grace;
    first_ = global_grace_ == 0;
    return;
  }
  stored_ = total;
  first_ = false;
  steps++;
  if (regs.step == 0) return;
  int target = std::max(global_level_ + (global_up_ ? regs.step : -regs.step), 0);
  bool was_up = global_up_;
  if (target >= bound_high(regs)) {
    global_level_ = bound_high(regs);
    global_up_ = false;
  } else if (target <= bound_low(regs)) {
    global_level_ = bound_low(regs);
    global_up_ = true;
  } else {
    global_level_ = target;
  }
  turns += was_up != global_up_;
}

bool Climber::blocked(int level, bool up, const CapRegs &regs) const {
  return up ? level >= bound_high(regs) : level <= bound_low(regs);
}

// per-thread steps stop at a bound and never turn by themselves, and STEP 0 moves nothing
int Climber::moved_level(int level, bool up, const CapRegs &regs) const {
  if (regs.step == 0 || blocked(level, up, regs)) return level;
  int target = up ? level + regs.step : std::max(level - regs.step, 0);
  return std::clamp(target, bound_low(regs), bound_high(regs));
}

// directions from the joint direction, flags and runs cleared, grace counts kept
void Climber::thread_phase_start() {
  search_.joint_phase = false;
  for (ThreadClimb &climb : search_.climb) {
    climb.up = search_.joint_up;
    climb.reversed = false;
  }
  search_.joint_reversed = false;
  search_.refusals = 0;
  search_.run = 0;
  phase_changes++;
}

void Climber::next_far_stage() {
  search_.far = search_.far == FAR_DOWN ? FAR_UP : FAR_NONE;
  search_.far_retry = false;
  for (bool &held : search_.far_held) held = false;
}

void Climber::end_trial() {
  search_.trial = Trial();
  search_.trial_epoch = false;
  search_.void_park = false;
  search_.void_settings = false;
}

// the trial levels of the chosen trial were set by the caller
void Climber::begin_trial(TrialKind kind, const CapRegs &regs, const bool parked[NUM_THREADS]) {
  Trial &trial = search_.trial;
  trial.kind = kind;
  trial.pairs = std::max(regs.pairs, 1);
  trial.begun = 1;
  for (int u = 0; u < NUM_THREADS; u++) trial.guarded[u] = !parked[u];
  search_.trial_epoch = true;
  search_.void_park = park_record;
  search_.void_settings = settings_record;
  last_outcome = CHOSEN;
  last_kind = kind;
  trials++;
  far_trials += kind == TRIAL_FAR;
  joint_trials += kind == TRIAL_JOINT;
}

void Climber::reference_end(const CapRegs &regs, const bool parked[NUM_THREADS]) {
  bool running = search_.trial.kind != TRIAL_NONE;
  for (int u = 0; u < NUM_THREADS; u++) {
    search_.reference[u] = running ? saturate(uint64_t(search_.reference[u]) + counts.thread[u]) : counts.thread[u];
  }
  search_.reference_total =
      running ? saturate(uint64_t(search_.reference_total) + counts.total) : counts.total;

  uint64_t total = search_.reference_total;
  search_.bar = total + (regs.bar_shift == 0 ? 0 : total >> regs.bar_shift);
  for (int u = 0; u < NUM_THREADS; u++) {
    int64_t sum = search_.reference[u];
    int64_t floor = sum - (sum >> regs.guard_shift) - int64_t(regs.guard_slack);
    search_.floor[u] = uint32_t(std::max<int64_t>(floor, 0));
  }

  if (running) {
    search_.void_park = search_.void_park || park_record;
    search_.void_settings = search_.void_settings || settings_record;
    search_.trial_epoch = true;
    return;
  }
  choose(regs, parked);
}

void Climber::choose(const CapRegs &regs, const bool parked[NUM_THREADS]) {
  std::vector<int> unparked;
  for (int t = 0; t < NUM_THREADS; t++) {
    if (!parked[t]) unparked.push_back(t);
  }
  int active = int(unparked.size());
  if (active < 2) {
    idle_references++;
    return;
  }
  Trial &trial = search_.trial;

  // far trials to LOW, then to HIGH
  if (search_.far != FAR_NONE && regs.step == 0) search_.far = FAR_NONE;
  while (search_.far != FAR_NONE) {
    bool up = search_.far == FAR_UP;
    int target = up ? bound_high(regs) : bound_low(regs);
    bool there = true;
    for (int t : unparked) there = there && (search_.far_held[t] || search_.climb[t].accepted == target);
    if (there) {
      next_far_stage();
      continue;
    }
    trial.up = up;
    for (int t : unparked) {
      if (search_.far_held[t]) continue;
      trial.moved[t] = true;
      trial.level[t] = target;
    }
    retry_trials += search_.far_retry;
    begin_trial(TRIAL_FAR, regs, parked);
    return;
  }

  // back to joint steps
  if (!search_.joint_phase && (search_.refusals >= 2 * active || search_.run >= active)) {
    if (search_.refusals < 2 * active) {
      search_.joint_up = search_.run_up;
      run_entries++;
    }
    search_.joint_phase = true;
    search_.joint_reversed = false;
    search_.refusals = 0;
    search_.run = 0;
    phase_changes++;
  }

  if (search_.joint_phase) {
    bool stuck = std::all_of(unparked.begin(), unparked.end(),
                             [&](int t) { return blocked(search_.climb[t].accepted, search_.joint_up, regs); });
    if (stuck && search_.joint_reversed) {
      skipped++;
      thread_phase_start();
    } else {
      if (stuck) {
        search_.joint_up = !search_.joint_up;
        search_.joint_reversed = true;
        forced++;
      }
      trial.up = search_.joint_up;
      for (int t : unparked) {
        trial.moved[t] = true;
        trial.level[t] = moved_level(search_.climb[t].accepted, search_.joint_up, regs);
      }
      begin_trial(TRIAL_JOINT, regs, parked);
      return;
    }
  }

  // one lap of thread candidates, stopping at the chosen one
  for (int k = 0; k < NUM_THREADS; k++) {
    int t = (search_.turn + k) % NUM_THREADS;
    ThreadClimb &climb = search_.climb[t];
    if (parked[t]) continue;
    if (climb.grace > 0) {
      climb.grace--;
      continue;
    }
    bool stuck = blocked(climb.accepted, climb.up, regs);
    if (stuck && climb.reversed) {
      climb.reversed = false;
      climb.grace = regs.grace;
      search_.refusals = std::min(search_.refusals + 1, 2 * NUM_THREADS);
      search_.run = 0;
      skipped++;
      skipped_repeats++;
      last_skipped = t;
      continue;
    }
    search_.turn = (t + 1) % NUM_THREADS;
    if (stuck) {
      climb.up = !climb.up;
      climb.reversed = true;
      forced++;
    }
    trial.thread = t;
    trial.up = climb.up;
    trial.moved[t] = true;
    trial.level[t] = moved_level(climb.accepted, climb.up, regs);
    begin_trial(TRIAL_THREAD, regs, parked);
    return;
  }
  idle_references++;
}

void Climber::trial_end(const CapRegs &regs) {
  bool first = search_.trial.begun == 1;
  for (int u = 0; u < NUM_THREADS; u++) {
    search_.tried[u] = first ? counts.thread[u] : saturate(uint64_t(search_.tried[u]) + counts.thread[u]);
  }
  search_.tried_total = first ? counts.total : saturate(uint64_t(search_.tried_total) + counts.total);
  search_.void_park = search_.void_park || park_record;
  search_.void_settings = search_.void_settings || settings_record;
  last_kind = search_.trial.kind;

  if (search_.void_park || search_.void_settings) {
    last_outcome = VOID;
    void_trials++;
    park_voids += search_.void_park;
    settings_voids += search_.void_settings;
    end_trial();
    return;
  }
  if (search_.trial.begun < search_.trial.pairs) {
    last_outcome = NEXT_PAIR;
    search_.trial.begun++;
    search_.trial_epoch = false;
    return;
  }
  judge(regs);
  end_trial();
}

void Climber::judge(const CapRegs &regs) {
  Trial &trial = search_.trial;
  bool above = uint64_t(search_.tried_total) > search_.bar;
  bool short_of[NUM_THREADS] = {};
  bool guard_held = true;
  for (int u = 0; u < NUM_THREADS; u++) {
    short_of[u] = trial.guarded[u] && search_.tried[u] < search_.floor[u];
    guard_held = guard_held && !short_of[u];
  }
  bool keep = above && guard_held;
  last_outcome = keep ? KEPT : above ? GUARD_REFUSED : REFUSED;
  guard_refusals += last_outcome == GUARD_REFUSED;
  paired_judgements += trial.pairs >= 2;

  if (trial.kind == TRIAL_FAR) {
    (keep ? far_kept : far_refused)++;
    if (keep) {
      for (int t = 0; t < NUM_THREADS; t++) {
        if (trial.moved[t]) search_.climb[t].accepted = trial.level[t];
      }
      next_far_stage();
    } else if (above && !search_.far_retry) {
      far_retries++;
      search_.far_retry = true;
      for (int t = 0; t < NUM_THREADS; t++) search_.far_held[t] = short_of[t];
    } else {
      next_far_stage();
    }
    return;
  }

  (keep ? kept : refused)[trial.up ? 1 : 0]++;
  if (trial.kind == TRIAL_JOINT) {
    if (keep) {
      for (int t = 0; t < NUM_THREADS; t++) {
        if (trial.moved[t]) search_.climb[t].accepted = trial.level[t];
      }
      search_.joint_reversed = false;
    } else {
      search_.joint_up = !search_.joint_up;
      if (search_.joint_reversed) {
        thread_phase_start();
      } else {
        search_.joint_reversed = true;
      }
    }
    return;
  }

  ThreadClimb &climb = search_.climb[trial.thread];
  if (keep) {
    climb.accepted = trial.level[trial.thread];
    climb.reversed = false;
    search_.refusals = 0;
    if (search_.run > 0 && search_.run_up == trial.up) {
      search_.run = std::min(search_.run + 1, NUM_THREADS);
    } else {
      search_.run = 1;
      search_.run_up = trial.up;
    }
  } else {
    climb.up = !climb.up;
    if (climb.reversed) climb.grace = regs.grace;
    climb.reversed = !climb.reversed;
    search_.refusals = std::min(search_.refusals + 1, 2 * NUM_THREADS);
    search_.run = 0;
  }
}

void Climber::epoch_end(const CapRegs &regs, const bool parked[NUM_THREADS]) {
  last_outcome = NO_TRIAL;
  last_kind = TRIAL_NONE;
  if (regs.mode != mode_) {
    restart(regs.mode, regs);
    return;
  }
  if (mode_ == CAP_GLOBAL) {
    global_epoch(counts.total, regs);
  } else if (mode_ == CAP_THREAD && search_.trial_epoch) {
    trial_end(regs);
  } else if (mode_ == CAP_THREAD) {
    reference_end(regs, parked);
  }
}

// EPOCH 0 in E+1 or E+2 drops the evaluation, and a running trial ends with it
void Climber::drop_evaluation() {
  search_ = before_evaluation_;
  end_trial();
  pending_cycles_ = 0;
  dropped++;
}

// A per-thread result is registered over two cycles, so it is in force from the third cycle
// after the epoch end. A global step and a mode change are in force in the next cycle.
void Climber::cycle(const CapRegs &regs, const int commits[NUM_THREADS], const bool parked[NUM_THREADS]) {
  ended = false;
  bool park_change = false;
  for (int t = 0; t < NUM_THREADS; t++) {
    park_change = park_change || parked[t] != parked_last_[t];
    parked_last_[t] = parked[t];
  }
  // the epoch that starts when EPOCH leaves 0 runs wholly at the new values, so its first cycle sets no record
  bool settings_change = last_epoch_ != 0 && (regs.epoch != last_epoch_ || regs.settle != last_settle_ ||
                                              regs.low != last_low_ || regs.high != last_high_);
  last_epoch_ = regs.epoch;
  last_settle_ = regs.settle;
  last_low_ = regs.low;
  last_high_ = regs.high;

  if (regs.epoch == 0) {
    if (pending_cycles_ > 0 && mode_ == CAP_THREAD) drop_evaluation();
    offset = 0;
    counts = EpochCounts();
    park_record = false;
    settings_record = false;
    if (regs.mode != mode_) {
      restart(regs.mode, regs);
      return;
    }
    if (mode_ == CAP_THREAD) {
      end_trial();
      for (int t = 0; t < NUM_THREADS; t++) in_force_[t] = search_.climb[t].accepted;
    }
    return;
  }
  if (pending_cycles_ > 0 && --pending_cycles_ == 0) {
    for (int t = 0; t < NUM_THREADS; t++) in_force_[t] = pending_[t];
  }
  park_record = park_record || park_change;
  settings_record = settings_record || settings_change;

  bool per_thread = mode_ == CAP_THREAD;
  uint64_t settle = per_thread ? std::max<uint64_t>(regs.settle, 3) : regs.settle;
  if (offset >= settle) {
    for (int t = 0; t < NUM_THREADS; t++) {
      counts.thread[t] = saturate(uint64_t(counts.thread[t]) + uint64_t(commits[t]));
      counts.total = saturate(uint64_t(counts.total) + uint64_t(commits[t]));
    }
  }
  uint64_t length = per_thread ? std::max<uint64_t>(regs.epoch, 3) : regs.epoch;
  if (offset + 1 < length) {
    offset++;
    return;
  }

  ended = true;
  last_counts = counts;
  int mode = mode_;
  if (mode == CAP_THREAD) before_evaluation_ = search_;
  epoch_end(regs, parked);
  if (mode == CAP_THREAD && mode_ == CAP_THREAD) {
    for (int t = 0; t < NUM_THREADS; t++) pending_[t] = level(t, regs);
    pending_cycles_ = 2;
  } else {
    for (int t = 0; t < NUM_THREADS; t++) in_force_[t] = level(t, regs);
    pending_cycles_ = 0;
  }
  offset = 0;
  counts = EpochCounts();
  park_record = false;
  settings_record = false;
}

int Climber::level_in_force(int thread, const CapRegs &regs) const {
  return mode_ == CAP_FIXED ? regs.fixed[thread] : in_force_[thread];
}

int Climber::level(int thread, const CapRegs &regs) const {
  if (mode_ == CAP_FIXED) return regs.fixed[thread];
  if (mode_ == CAP_GLOBAL) return global_level_;
  const Trial &trial = search_.trial;
  return search_.trial_epoch && trial.moved[thread] ? trial.level[thread] : search_.climb[thread].accepted;
}

std::string Climber::describe() const {
  std::ostringstream out;
  if (mode_ == CAP_GLOBAL) {
    out << "global " << global_level_ << (global_up_ ? " up" : " down") << " grace " << global_grace_ << " stored "
        << stored_;
    return out.str();
  }
  if (mode_ != CAP_THREAD) return "fixed";

  static const char *stage[] = {"far down", "far up", ""};
  out << "per-thread ";
  if (search_.far != FAR_NONE) {
    out << stage[search_.far] << (search_.far_retry ? " retry" : "") << ", ";
  }
  out << (search_.joint_phase ? "joint" : "thread") << " phase, joint " << (search_.joint_up ? "+" : "-")
      << (search_.joint_reversed ? "r" : "") << ", refusals " << search_.refusals << ", run " << search_.run
      << (search_.run_up ? "+" : "-") << ", turn " << search_.turn << ", levels";
  for (int t = 0; t < NUM_THREADS; t++) {
    const ThreadClimb &climb = search_.climb[t];
    out << " " << climb.accepted << (climb.up ? "+" : "-") << (climb.reversed ? "r" : "") << climb.grace
        << (search_.far_held[t] ? "h" : "");
  }
  const Trial &trial = search_.trial;
  static const char *kind[] = {"", "far", "joint", "thread"};
  if (trial.kind != TRIAL_NONE) {
    out << ", " << kind[trial.kind] << " trial";
    if (trial.kind == TRIAL_THREAD) out << " of t" << trial.thread;
    for (int t = 0; t < NUM_THREADS; t++) out << " " << (trial.moved[t] ? trial.level[t] : search_.climb[t].accepted);
    out << ", pair " << trial.begun << " of " << trial.pairs << (search_.trial_epoch ? " trial" : " reference")
        << (search_.void_park || search_.void_settings ? ", void" : "");
  }
  out << ", bar " << search_.bar << " floors";
  for (uint32_t floor : search_.floor) out << " " << floor;
  return out.str();
}

// mixes

bool apply_knob(Config &cfg, const std::string &key, const std::string &value) {
  long number = 0;
  double real = 0.0;
  if (key == "weights") {
    std::istringstream in(value);
    std::string item;
    int k = 0;
    while (std::getline(in, item, ',')) {
      if (k == 8 || !parse_int(item, number) || number < 0) return false;
      cfg.weight[k++] = int(number);
    }
    return k == 8;
  }
  if (key == "latency") {
    size_t dash = value.find('-');
    long low = 0;
    long high = 0;
    if (dash == std::string::npos) {
      if (!parse_int(value, low)) return false;
      high = low;
    } else if (!parse_int(value.substr(0, dash), low) || !parse_int(value.substr(dash + 1), high)) {
      return false;
    }
    if (low < 1 || high < low) return false;
    cfg.miss_min = int(low);
    cfg.miss_max = int(high);
    return true;
  }
  if (key == "chain" || key == "regs" || key == "group") {
    if (!parse_int(value, number) || number < 1) return false;
    if (key == "chain") cfg.chain_every = int(number);
    if (key == "regs") cfg.reg_window = int(std::min<long>(number, 31));
    if (key == "group") cfg.max_group = int(std::min<long>(number, RENAME_WIDTH));
    return true;
  }
  if (!parse_real(value, real) || real > 1.0) return false;
  if (key == "miss") {
    cfg.p_miss = real;
  } else if (key == "conflict") {
    cfg.p_conflict = real;
  } else if (key == "withhold") {
    cfg.p_withhold = real;
  } else if (key == "short") {
    cfg.p_short_group = real;
  } else if (key == "mispredict") {
    cfg.p_mispredict = real;
  } else if (key == "fpint") {
    cfg.p_fp_dst_int = real;
  } else {
    return false;
  }
  return true;
}

Config thread_config(const Config &cfg, int thread) {
  Config local = cfg;
  if (cfg.caps) {
    for (auto &knob : cfg.caps->knobs[thread]) apply_knob(local, knob.first, knob.second);
  }
  return local;
}

// a mix is a "mix NAME" line followed by one line per thread: "tN key=value ..."
bool load_mix(const std::string &file, const std::string &name, CapsPlan &plan, Config &cfg, std::string &error) {
  std::ifstream in(file);
  if (!in) {
    error = "cannot read " + file;
    return false;
  }
  std::string line;
  std::string current;
  bool found = false;
  int number = 0;
  while (std::getline(in, line)) {
    number++;
    std::string where = file + ":" + std::to_string(number);
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream words_in(line);
    std::string head;
    if (!(words_in >> head)) continue;
    if (head == "mix") {
      if (!(words_in >> current)) {
        error = where + ": mix without a name";
        return false;
      }
      found = found || current == name;
      continue;
    }
    if (head.size() != 2 || head[0] != 't' || head[1] < '0' || head[1] >= '0' + NUM_THREADS || current.empty()) {
      error = where + ": expected \"mix NAME\" or \"tN key=value ...\"";
      return false;
    }
    int thread = head[1] - '0';
    std::string item;
    while (words_in >> item) {
      size_t equal = item.find('=');
      Config probe = cfg;
      if (equal == std::string::npos || !apply_knob(probe, item.substr(0, equal), item.substr(equal + 1))) {
        error = where + ": bad setting " + item;
        return false;
      }
      if (current != name) continue;
      std::string key = item.substr(0, equal);
      if (key == "chain") cfg.chain_mask |= uint8_t(1u << thread);
      plan.knobs[thread].emplace_back(key, item.substr(equal + 1));
    }
  }
  if (!found) error = "no mix " + name + " in " + file;
  plan.mix = name;
  return found;
}

// monitor

CapsMonitor::CapsMonitor(Env &env) : env_(env), plan_(*env.cfg_.caps) {}

void CapsMonitor::on_reset() {
  regs_ = CapRegs();
  pending_ = CapRegs();
  climber_.reset(regs_);
  next_write_ = 0;
  epoch_index_ = 0;
  drains_past_settle_ = 0;
  seen_levels_.clear();
  blocks_.clear();
  start_low_ = std::min(regs_.low, regs_.high);
  start_high_ = std::max(regs_.low, regs_.high);
  start_init_ = regs_.init;
  longest_low_run_ = 0;
  longest_low_thread_ = -1;
  longest_low_end_ = 0;
  low_settle_ends_ = 0;
  step_zero_outside_ends_ = 0;
  outcomes_.clear();
  epoch_start_ = 0;
  commits_ = 0;
  last_write_ = 0;
  for (int t = 0; t < NUM_THREADS; t++) {
    window_[t] = 0;
    head_[t] = nullptr;
    head_since_[t] = 0;
    last_maybe_[t] = NO_CYCLE;
    last_sure_[t] = NO_CYCLE;
    parked_prev_[t] = false;
    lowered_to_[t] = -1;
    low_run_[t] = 0;
    stall_cap_[t] = -1;
    hold_sure_[t] = 0;
    hold_unsure_[t] = 0;
  }
  queue_writes();
}

void CapsMonitor::queue_writes() {
  while (next_write_ < plan_.writes.size() && plan_.writes[next_write_].cycle <= env_.since_reset_) {
    const TimedWrite &write = plan_.writes[next_write_++];
    env_.apb_write(write.addr, write.data);
    Env::ApbOp &op = env_.apb_queue_.back();
    op.kind = APB_CAPS_WRITE;
  }
}

void CapsMonitor::on_apb(uint32_t addr, bool write, uint32_t data, int thread) {
  if (write) {
    if (!regs_.write(addr, data)) env_.fail("caps: write to an address the monitor does not model");
    last_write_ = env_.since_reset_;
    return;
  }
  if (addr == GW_STALL_CAP(thread)) {
    stall_cap_[thread] = int64_t(data);
    return;
  }
  levels_checked_++;
  if (seen_levels_.size() <= epoch_index_) seen_levels_.resize(epoch_index_ + 1, filled(-1));
  seen_levels_[epoch_index_][thread] = int(data);
  if (data == expected_level_[thread]) return;
  level_errors_++;
  std::string message = "LEVEL of t" + std::to_string(thread) + " reads " + std::to_string(data) + " in epoch " +
                        std::to_string(epoch_index_) + ", reference " + std::to_string(expected_level_[thread]) +
                        " (" + climber_.describe() + ")";
  if (plan_.trace || plan_.strict_levels) {
    env_.fail(message);
  } else if (level_errors_ <= 4) {
    env_.note(message);
  }
}

void CapsMonitor::sample_levels() {
  for (int t = 0; t < NUM_THREADS; t++) {
    expected_level_[t] = uint64_t(climber_.level(t, regs_));
    env_.apb_read(GW_LEVEL(t), APB_CAPS_READ, 0, t);
  }
}

int CapsMonitor::held_state(int thread) const {
  if (!regs_.miss_hold_en) return 0;
  uint64_t now = env_.since_reset_;
  uint64_t hold = uint64_t(std::max(regs_.miss_hold, 1));
  if (last_sure_[thread] != NO_CYCLE && now + HOLD_MARGIN <= last_sure_[thread] + hold) return 1;
  if (last_maybe_[thread] == NO_CYCLE || now > last_maybe_[thread] + hold + HOLD_MARGIN) return 0;
  return -1;
}

// how long the head has been a missed load, from the load's status or from the cycle it became the head
void CapsMonitor::track_hold(int thread) {
  ThreadState &th = env_.th_[thread];
  uint64_t now = env_.since_reset_;
  Uop *head = th.live.empty() ? nullptr : th.live.front().get();
  if (head != head_[thread]) {
    head_[thread] = head;
    head_since_[thread] = now;
  }
  missed_run_[thread] = NO_CYCLE;
  if (!head || head->op.cls != LOAD || head->miss_cycle == NO_CYCLE || head->complete_cycle != NO_CYCLE) return;
  uint64_t since = std::max(head->miss_cycle, head_since_[thread]);
  uint64_t run = now - since;
  missed_run_[thread] = run;
  if (run + HOLD_MARGIN >= uint64_t(regs_.miss_delay)) last_maybe_[thread] = now;
  if (run >= uint64_t(regs_.miss_delay) + HOLD_MARGIN) last_sure_[thread] = now;
}

// occupancy after this cycle's commits, kills and releases, which is no more than the engine's
void CapsMonitor::holdings(int thread, int held[NUM_CAP_RES]) const {
  uint64_t now = env_.since_reset_;
  const ThreadState &th = env_.th_[thread];
  for (int r = 0; r < NUM_RES; r++) held[r] = 0;
  for (auto &uop : th.live) {
    if (uop->r1_cycle >= now) continue;
    held[RES_ROB]++;
    if (uop->op.dec_exc) continue;
    if (has_dst(uop->op.dst)) held[uop->op.dst.fp ? RES_FP : RES_INT]++;
    if (uop->op.cls == LOAD) held[RES_LQ]++;
  }
  for (auto &store : th.sq) held[RES_SQ] += store->r1_cycle < now;
}

// caps apply only while two threads or more are unparked
bool CapsMonitor::caps_apply() const {
  int unparked = 0;
  for (int t = 0; t < NUM_THREADS; t++) unparked += !env_.th_[t].park_prev;
  return unparked >= 2;
}

// a thread whose level fell at the last epoch end and still holds more than its new caps when
// counting starts
void CapsMonitor::check_drains() {
  if (!caps_apply()) return;
  for (int t = 0; t < NUM_THREADS; t++) {
    if (lowered_to_[t] < 0 || env_.th_[t].park_prev) continue;
    int held[NUM_RES];
    holdings(t, held);
    for (int r : counted_res) {
      if (held[r] <= regs_.cap(lowered_to_[t], r)) continue;
      drains_past_settle_++;
      if (plan_.trace) {
        trace_.push_back("epoch " + std::to_string(epoch_index_) + " t" + std::to_string(t) + " holds " +
                         std::to_string(held[r]) + " " + res_name[r] + " at cycle SETTLE, cap " +
                         std::to_string(regs_.cap(lowered_to_[t], r)) + " at level " + std::to_string(lowered_to_[t]));
      }
      break;
    }
    lowered_to_[t] = -1;
  }
}

void CapsMonitor::check_bounds() {
  uint64_t now = env_.since_reset_;
  int renamed[NUM_THREADS] = {};
  int demand[NUM_THREADS][NUM_RES] = {};
  for (int s = 0; s < RENAME_WIDTH; s++) {
    R1Slot slot = unpack_r1_slot(words(env_.top_->o_r1_slot), s);
    if (!slot.valid) continue;
    ThreadState &th = env_.th_[slot.thread];
    auto found = th.by_ftag.find(slot.ftag);
    if (found == th.by_ftag.end()) continue;
    Uop &uop = *found->second;
    if (uop.r1_cycle != NO_CYCLE) {
      env_.fail("caps: " + env_.describe(uop) + " in R1 a second time");
      continue;
    }
    uop.r1_cycle = now;
    int *need = demand[slot.thread];
    renamed[slot.thread]++;
    need[RES_ROB]++;
    if (uop.op.dec_exc) continue;
    if (has_dst(uop.op.dst)) need[uop.op.dst.fp ? RES_FP : RES_INT]++;
    if (uop.op.cls == LOAD) need[RES_LQ]++;
    if (uop.op.cls == STORE) need[RES_SQ]++;
  }

  if (!caps_apply() || now < last_write_ + CAP_DELAY || now < epoch_start_ + CAP_DELAY) return;

  int state[NUM_THREADS];
  for (int t = 0; t < NUM_THREADS; t++) state[t] = env_.th_[t].park_prev ? 2 : held_state(t);
  for (int t = 0; t < NUM_THREADS; t++) {
    if (state[t] == 1 && renamed[t]) held_cycles_++;
    if (!renamed[t] || state[t] < 0 || state[t] == 2) continue;

    int held[NUM_RES];
    holdings(t, held);

    bool others_held = true;
    bool others_known = true;
    for (int u = 0; u < NUM_THREADS; u++) {
      if (u == t || state[u] == 2) continue;
      others_held = others_held && state[u] == 1;
      others_known = others_known && state[u] >= 0;
    }
    int level = state[t] == 1 ? regs_.miss_level : climber_.level(t, regs_);
    bool over = false;
    std::string detail;
    for (int r : counted_res) {
      int cap = regs_.cap(level, r);
      if (held[r] + demand[t][r] <= cap) continue;
      over = true;
      detail += std::string(" ") + res_name[r] + " " + std::to_string(held[r]) + "+" +
                std::to_string(demand[t][r]) + ">" + std::to_string(cap);
    }

    if (state[t] == 0 && others_held) {
      uncapped_cycles_ += over;
      continue;
    }
    if (state[t] == 0 && !others_known) continue;
    bound_checks_++;
    if (over) {
      env_.fail("caps: t" + std::to_string(t) + (state[t] == 1 ? " under miss hold" : "") + " renamed " +
                std::to_string(renamed[t]) + " past its caps at level " + std::to_string(level) + ":" + detail);
    }
    if (t == plan_.watch_thread && state[t] == 0 && missed_run_[t] != NO_CYCLE &&
        missed_run_[t] + HOLD_MARGIN <= uint64_t(regs_.miss_delay)) {
      for (int r : counted_res) {
        if (held[r] + demand[t][r] > regs_.cap(regs_.miss_level, r)) {
          early_renames_++;
          break;
        }
      }
    }
  }
}

// These follow the cover points of the bounds cases. Per-thread epochs count only from four
// cycles, because only then does the last cycle show the levels of the epoch on o_level too.
void CapsMonitor::follow_trace(int mode_before, const int in_force[NUM_THREADS]) {
  int low = std::min(regs_.low, regs_.high);
  int high = std::max(regs_.low, regs_.high);
  bool thread_end = climber_.ended && mode_before == CAP_THREAD && regs_.epoch >= 4;
  bool counted = thread_end && low == start_low_ && high == start_high_ && start_init_ != start_low_;

  bool outside = false;
  for (int t = 0; t < NUM_THREADS; t++) outside = outside || in_force[t] < low || in_force[t] > high;
  low_settle_ends_ += thread_end && regs_.settle < 3;
  step_zero_outside_ends_ += climber_.ended && mode_before != CAP_FIXED && regs_.step == 0 && outside;

  for (int t = 0; t < NUM_THREADS && climber_.ended; t++) {
    low_run_[t] = counted && in_force[t] == low ? low_run_[t] + 1 : 0;
    if (low_run_[t] <= longest_low_run_) continue;
    longest_low_run_ = low_run_[t];
    longest_low_thread_ = t;
    longest_low_end_ = epoch_index_;
  }

  if (climber_.mode() == mode_before) return;
  start_low_ = low;
  start_high_ = high;
  start_init_ = regs_.init;
  for (int &run : low_run_) run = 0;
}

// An outcome is taken at the end of a reference epoch, so the epoch after it reads the levels of the
// trial it chose and the epoch before it the accepted levels.
void CapsMonitor::note_outcomes(int retries, int runs, int skips) {
  OutcomeSeen seen{};
  seen.epoch = epoch_index_ + 1;
  seen.thread = climber_.last_skipped;
  for (int t = 0; t < NUM_THREADS; t++) {
    seen.levels[t] = climber_.level(t, regs_);
    seen.moved[t] = climber_.moves(t);
    seen.parked[t] = env_.th_[t].park_prev;
  }
  if (climber_.retry_trials > retries) {
    seen.kind = OUTCOME_RETRY;
    outcomes_.push_back(seen);
  }
  if (climber_.run_entries > runs) {
    seen.kind = OUTCOME_RUN_JOINT;
    outcomes_.push_back(seen);
  }
  if (climber_.skipped_repeats > skips) {
    seen.kind = OUTCOME_SKIP;
    outcomes_.push_back(seen);
  }
}

// Each outcome must show in the LEVEL reads. A far retry leaves a held thread at its accepted level
// beside threads at the far target, a joint trial after a run moves two threads or more the same way,
// and a skipped thread keeps its accepted level in the next epoch.
void CapsMonitor::check_outcomes() {
  static const char *name[] = {"far retry", "joint phase after a run of accepted thread trials",
                               "skipped repeat trial"};
  int shown[3] = {};
  for (const OutcomeSeen &seen : outcomes_) {
    bool read = seen.epoch < seen_levels_.size();
    for (int t = 0; t < NUM_THREADS && read; t++) {
      read = seen_levels_[seen.epoch][t] >= 0 && seen_levels_[seen.epoch - 1][t] >= 0;
    }
    std::string where = std::string(name[seen.kind]) + " chosen at the end of epoch " + std::to_string(seen.epoch - 1);
    if (!read) {
      env_.note(where + " has no LEVEL reads of epochs " + std::to_string(seen.epoch - 1) + " and " +
                std::to_string(seen.epoch));
      continue;
    }
    const auto &before = seen_levels_[seen.epoch - 1];
    const auto &after = seen_levels_[seen.epoch];

    bool agrees = true;
    int target = -1;
    int at_target = 0;
    int held_apart = 0;
    int up = 0;
    int down = 0;
    for (int t = 0; t < NUM_THREADS; t++) {
      agrees = agrees && after[t] == seen.levels[t];
      if (seen.parked[t]) continue;
      up += after[t] > before[t];
      down += after[t] < before[t];
      if (seen.moved[t]) target = after[t];
    }
    for (int t = 0; t < NUM_THREADS; t++) {
      if (seen.parked[t]) continue;
      at_target += seen.moved[t] && after[t] == target && before[t] != target;
      held_apart += !seen.moved[t] && after[t] == before[t] && after[t] != target;
    }
    bool pattern = false;
    if (seen.kind == OUTCOME_RETRY) pattern = at_target > 0 && held_apart > 0;
    if (seen.kind == OUTCOME_RUN_JOINT) pattern = (up >= 2 && down == 0) || (down >= 2 && up == 0);
    if (seen.kind == OUTCOME_SKIP) pattern = seen.thread >= 0 && after[seen.thread] == before[seen.thread];

    std::string reads;
    for (int t = 0; t < NUM_THREADS; t++) reads += " " + std::to_string(before[t]);
    reads += ", then";
    for (int t = 0; t < NUM_THREADS; t++) reads += " " + std::to_string(after[t]);
    std::printf("%s: LEVEL reads%s%s\n", where.c_str(), reads.c_str(), pattern ? "" : ", not shown");
    if (!agrees) env_.fail("caps: the LEVEL reads of epoch " + std::to_string(seen.epoch) + " differ from the model");
    shown[seen.kind] += agrees && pattern;
  }

  std::printf("per-thread outcomes: %d far retries (%d of them run), %d joint phases after a run of accepted thread "
              "trials, %d skipped repeat trials, %d, %d and %d shown by the LEVEL reads\n",
              climber_.far_retries, climber_.retry_trials, climber_.run_entries, climber_.skipped_repeats, shown[0],
              shown[1], shown[2]);
  const bool expected[3] = {plan_.expect_far_retry, plan_.expect_run_joint, plan_.expect_skipped_repeat};
  for (int k = 0; k < 3; k++) {
    if (expected[k] && shown[k] == 0) env_.fail(std::string("caps: no ") + name[k] + " was reached and shown");
  }
}

void CapsMonitor::on_cycle() {
  uint64_t now = env_.since_reset_;
  int commits = 0;
  bool counted = now >= plan_.count_from && (plan_.count_to == 0 || now < plan_.count_to);
  size_t block = plan_.block_cycles && counted ? size_t((now - plan_.count_from) / plan_.block_cycles) : 0;
  if (plan_.block_cycles && counted && blocks_.size() <= block) blocks_.resize(block + 1, filled(0u));
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    if (!env_.cmt_valid_[c]) continue;
    commits++;
    if (counted) window_[env_.cmt_[c].thread]++;
    if (plan_.block_cycles && counted) blocks_[block][env_.cmt_[c].thread]++;
  }
  if (counted) commits_ += uint64_t(commits);

  for (int t = 0; t < NUM_THREADS; t++) track_hold(t);
  if (plan_.check_bounds) check_bounds();

  // miss hold as estimated from the ports, and STALL_CAP cleared and read around the window
  if (plan_.count_stalls) {
    for (int t = 0; t < NUM_THREADS; t++) {
      if (!counted || env_.th_[t].park_prev) continue;
      int state = held_state(t);
      hold_sure_[t] += state == 1;
      hold_unsure_[t] += state < 0;
    }
    for (int t = 0; t < NUM_THREADS; t++) {
      if (now == plan_.count_from) env_.apb_write(GW_STALL_CAP(t), 0);
      if (now == plan_.count_to) env_.apb_read(GW_STALL_CAP(t), APB_CAPS_READ, 0, t);
    }
  }

  // the counts take the commits of the cycles from SETTLE on, the last one included, and the
  // registers before any write in that cycle
  int per_thread[NUM_THREADS] = {};
  bool parked[NUM_THREADS];
  int before[NUM_THREADS];
  int in_force[NUM_THREADS];
  for (int c = 0; c < COMMIT_WIDTH; c++) per_thread[env_.cmt_[c].thread] += env_.cmt_valid_[c];
  for (int t = 0; t < NUM_THREADS; t++) {
    parked[t] = env_.th_[t].park_prev;
    before[t] = climber_.level(t, regs_);
    in_force[t] = climber_.level_in_force(t, regs_);
  }
  if (regs_.epoch > 0 && climber_.offset == regs_.settle) check_drains();
  int mode = climber_.mode();
  int retries = climber_.retry_trials;
  int runs = climber_.run_entries;
  int skips = climber_.skipped_repeats;
  climber_.cycle(regs_, per_thread, parked);
  follow_trace(mode, in_force);
  if (climber_.ended && mode == CAP_THREAD && climber_.mode() == CAP_THREAD) note_outcomes(retries, runs, skips);
  if (regs_.epoch == 0) epoch_start_ = now + 1;
  if (climber_.ended) {
    const EpochCounts &counts = climber_.last_counts;
    for (int t = 0; t < NUM_THREADS; t++) {
      int after = climber_.level(t, regs_);
      lowered_to_[t] = mode == climber_.mode() && after < before[t] ? after : -1;
    }
    if (plan_.trace || plan_.print_levels) {
      static const char *outcome[] = {"", " chosen", " next pair", " kept", " refused", " refused by the guard",
                                      " void"};
      static const char *kind[] = {"", " far", " joint", " thread"};
      std::ostringstream line;
      line << "epoch " << epoch_index_ << " count " << counts.total << " (";
      for (int t = 0; t < NUM_THREADS; t++) line << (t ? " " : "") << counts.thread[t];
      line << ")" << kind[climber_.last_kind] << outcome[climber_.last_outcome]
           << (mode != climber_.mode() ? " mode change" : "") << " levels";
      for (int t = 0; t < NUM_THREADS; t++) line << " " << climber_.level(t, regs_);
      line << " (" << climber_.describe() << ")";
      trace_.push_back(line.str());
    }
    epoch_index_++;
    epoch_start_ = now + 1;
  }
  if (regs_.epoch > 2 * CAP_DELAY && now == epoch_start_ + regs_.epoch / 2) sample_levels();
  queue_writes();
}

void CapsMonitor::report() {
  if (plan_.trace || plan_.print_levels) {
    for (auto &line : trace_) std::printf("%s\n", line.c_str());
  }
  if (plan_.print_levels) {
    for (size_t e = 0; e < seen_levels_.size(); e++) {
      const auto &seen = seen_levels_[e];
      if (seen[0] >= 0) std::printf("LEVELS epoch %zu: %d %d %d %d\n", e, seen[0], seen[1], seen[2], seen[3]);
    }
  }
  std::printf("CAPS mix=%s commits=%llu", plan_.mix.c_str(), static_cast<unsigned long long>(commits_));
  for (int t = 0; t < NUM_THREADS; t++) std::printf(" t%d=%llu", t, static_cast<unsigned long long>(window_[t]));
  std::printf(" from=%llu to=%llu epochs=%llu levels_checked=%llu level_errors=%llu",
              static_cast<unsigned long long>(plan_.count_from),
              static_cast<unsigned long long>(plan_.count_to ? plan_.count_to : env_.since_reset_),
              static_cast<unsigned long long>(epoch_index_), static_cast<unsigned long long>(levels_checked_),
              static_cast<unsigned long long>(level_errors_));
  if (plan_.check_bounds) {
    std::printf(" bound_checks=%llu held_rename_cycles=%llu uncapped_cycles=%llu early_renames=%llu",
                static_cast<unsigned long long>(bound_checks_), static_cast<unsigned long long>(held_cycles_),
                static_cast<unsigned long long>(uncapped_cycles_), static_cast<unsigned long long>(early_renames_));
  }
  if (plan_.count_stalls) {
    const char *sep = " stall_cap=";
    for (int t = 0; t < NUM_THREADS; t++, sep = ",") std::printf("%s%lld", sep, static_cast<long long>(stall_cap_[t]));
    sep = " miss_hold=";
    for (int t = 0; t < NUM_THREADS; t++, sep = ",") {
      std::printf("%s%llu", sep, static_cast<unsigned long long>(hold_sure_[t]));
    }
    sep = " hold_unsure=";
    for (int t = 0; t < NUM_THREADS; t++, sep = ",") {
      std::printf("%s%llu", sep, static_cast<unsigned long long>(hold_unsure_[t]));
    }
  }
  std::printf("\n");

  // commits per thread in each whole block of the window
  if (plan_.block_cycles) {
    uint64_t end = plan_.count_to ? plan_.count_to : env_.since_reset_;
    size_t whole = end > plan_.count_from ? size_t((end - plan_.count_from) / plan_.block_cycles) : 0;
    whole = std::min(whole, blocks_.size());
    for (int t = 0; t < NUM_THREADS; t++) {
      std::printf("BLOCKS t%d cycles=%llu from=%llu blocks=%zu:", t, static_cast<unsigned long long>(plan_.block_cycles),
                  static_cast<unsigned long long>(plan_.count_from), whole);
      for (size_t b = 0; b < whole; b++) std::printf(" %u", blocks_[b][t]);
      std::printf("\n");
    }
  }
  if (plan_.trace) {
    std::printf("global climber: %d steps, %d turns at a bound, %d drops into grace, %d of them below THRESHOLD\n",
                climber_.steps, climber_.turns, climber_.drops, climber_.below_threshold);
    std::printf("per-thread climber: %d trials, %d far and %d joint, %d forced, kept %d up and %d down, refused %d up "
                "and %d down, far kept %d and refused %d with %d retries, %d refused by the guard, %d judged over two "
                "pairs or more, %d void (%d on a park change, %d on a settings change), %d dropped, %d not run at a "
                "bound, %d references without a trial, %d phase changes, %d of them after a run of accepted thread "
                "trials\n",
                climber_.trials, climber_.far_trials, climber_.joint_trials, climber_.forced, climber_.kept[1],
                climber_.kept[0], climber_.refused[1], climber_.refused[0], climber_.far_kept, climber_.far_refused,
                climber_.far_retries, climber_.guard_refusals, climber_.paired_judgements, climber_.void_trials,
                climber_.park_voids, climber_.settings_voids, climber_.dropped, climber_.skipped,
                climber_.idle_references, climber_.phase_changes, climber_.run_entries);
    std::printf("drains past SETTLE: %llu\n", static_cast<unsigned long long>(drains_past_settle_));
    if (levels_checked_ == 0) env_.fail("caps: no level was read");
    if (climber_.joint_trials == 0) env_.fail("caps: the per-thread trace ran no joint trial");
    if (climber_.kept[0] == 0 || climber_.kept[1] == 0) env_.fail("caps: no trial was kept in one direction");
    if (climber_.refused[0] == 0 || climber_.refused[1] == 0) env_.fail("caps: no trial was refused in one direction");
    if (climber_.far_kept == 0) env_.fail("caps: no far trial was kept");
    if (climber_.far_refused == 0) env_.fail("caps: no far trial was refused");
    if (climber_.paired_judgements == 0) env_.fail("caps: no trial of two pairs or more was judged");
    if (climber_.guard_refusals == 0) env_.fail("caps: no trial was refused by the guard");
    if (drains_past_settle_ == 0) env_.fail("caps: no lowered thread was still draining at SETTLE");
    if (climber_.turns < 2 || climber_.drops < 1) {
      env_.fail("caps: the global trace did not turn at both bounds and drop into grace");
    }
  }
  if (plan_.expect_far_retry || plan_.expect_run_joint || plan_.expect_skipped_repeat) check_outcomes();
  if (plan_.strict_levels) {
    if (levels_checked_ == 0) env_.fail("caps: no level was read");
    for (uint64_t e = 0; e < epoch_index_; e++) {
      bool read = e < seen_levels_.size() && *std::min_element(seen_levels_[e].begin(), seen_levels_[e].end()) >= 0;
      if (!read) env_.fail("caps: LEVEL was not read for every thread in epoch " + std::to_string(e));
    }
  }
  if (plan_.min_low_run > 0) {
    std::printf("per-thread climber: %d trials, far kept %d and refused %d, kept %d up and %d down, refused %d up "
                "and %d down, %d forced, longest run at LOW %d epoch ends",
                climber_.trials, climber_.far_kept, climber_.far_refused, climber_.kept[1], climber_.kept[0],
                climber_.refused[1], climber_.refused[0], climber_.forced, longest_low_run_);
    if (longest_low_thread_ >= 0) {
      std::printf(" (t%d, ending with epoch %llu)", longest_low_thread_,
                  static_cast<unsigned long long>(longest_low_end_));
    }
    std::printf("\n");
    if (longest_low_run_ < plan_.min_low_run) {
      env_.fail("caps: the model held no thread at LOW for " + std::to_string(plan_.min_low_run) +
                " successive per-thread epoch ends");
    }
  }
  if (plan_.expect_low_settle || plan_.expect_step_zero_outside) {
    std::printf("per-thread epoch ends with SETTLE below 3: %llu, adaptive epoch ends with STEP 0 and a level "
                "outside the bounds: %llu\n",
                static_cast<unsigned long long>(low_settle_ends_),
                static_cast<unsigned long long>(step_zero_outside_ends_));
  }
  if (plan_.expect_low_settle && low_settle_ends_ == 0) {
    env_.fail("caps: no per-thread epoch ended with SETTLE below 3");
  }
  if (plan_.expect_step_zero_outside && step_zero_outside_ends_ == 0) {
    env_.fail("caps: no adaptive epoch ended with STEP 0 and a level outside the bounds");
  }
  if (plan_.expect_uncapped && uncapped_cycles_ == 0) {
    env_.fail("caps: the one thread not under miss hold never renamed past its own caps");
  }
  if (plan_.expect_late_hold && early_renames_ == 0) {
    env_.fail("caps: no rename past the miss caps was seen before MISS_DELAY");
  }
  if (plan_.check_bounds && bound_checks_ == 0) env_.fail("caps: no rename was checked against a cap");
  if (plan_.expect_void) {
    std::printf("per-thread climber: %d trials, %d void (%d on a park change), %d kept, %d refused\n",
                climber_.trials, climber_.void_trials, climber_.park_voids,
                climber_.kept[0] + climber_.kept[1] + climber_.far_kept,
                climber_.refused[0] + climber_.refused[1] + climber_.far_refused);
    if (climber_.park_voids == 0) env_.fail("caps: no trial was void on a park change");
  }
  for (int t = 0; t < NUM_THREADS && plan_.min_commits; t++) {
    if (window_[t] < plan_.min_commits) {
      env_.fail("caps: t" + std::to_string(t) + " committed " + std::to_string(window_[t]) + " in the window, below " +
                std::to_string(plan_.min_commits));
    }
  }
  if (plan_.count_stalls) {
    for (int t = 0; t < NUM_THREADS; t++) {
      if (stall_cap_[t] < 0) env_.fail("caps: STALL_CAP of t" + std::to_string(t) + " was not read after the window");
    }
  }
}

// tests

namespace {

std::string option(int argc, char **argv, const std::string &name, const std::string &fallback) {
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.compare(0, name.size() + 3, "--" + name + "=") == 0) return arg.substr(name.size() + 3);
  }
  return fallback;
}

// no exceptions, mispredicts, misses or backpressure unless a mix asks for them
void quiet_base(Config &cfg) {
  rate_mix(cfg);
  cfg.program_length = 100000000;
  cfg.watchdog = 4000;
}

void knob(CapsPlan &plan, Config &cfg, int thread, const std::string &key, const std::string &value) {
  plan.knobs[thread].emplace_back(key, value);
  if (key == "chain") cfg.chain_mask |= uint8_t(1u << thread);
}

void write_all_fixed(CapsPlan &plan, uint64_t cycle, int level) {
  for (int t = 0; t < NUM_THREADS; t++) plan.writes.push_back({cycle, GW_FIXED_LEVEL(t), uint32_t(level)});
}

constexpr uint32_t CTRL_HOLD = GW_CTRL_GATE_MISS_EN | GW_CTRL_MISS_HOLD_EN;

uint32_t trial_setting(uint32_t pairs, uint32_t bar_shift) {
  return pairs << GW_TRIAL_PAIRS_SHIFT | bar_shift << GW_TRIAL_BAR_SHIFT_SHIFT;
}

// the threshold keeps the reset value's rate of 0.01 per cycle
uint32_t scaled_threshold(uint64_t epoch) { return uint32_t((655 * epoch + 32768) / 65536); }

}  // namespace

bool configure_caps(Config &cfg, int argc, char **argv, std::string &error) {
  const std::string &test = cfg.test;
  auto plan = std::make_shared<CapsPlan>();
  std::string file = option(argc, argv, "mix-file", "dv/tests/cases/caps_mixes.txt");
  quiet_base(cfg);

  if (test == "caps-mix") {
    std::string mode = option(argc, argv, "cap-mode", "thread");
    uint64_t epoch = std::strtoull(option(argc, argv, "epoch", "2048").c_str(), nullptr, 0);
    uint64_t epochs = std::strtoull(option(argc, argv, "epochs", "64").c_str(), nullptr, 0);
    int level = std::atoi(option(argc, argv, "level", "40").c_str());
    if (!load_mix(file, option(argc, argv, "mix", ""), *plan, cfg, error)) return false;
    if (epoch < 64 || epochs < 2) {
      error = "caps-mix needs --epoch of 64 or more and two epochs or more";
      return false;
    }
    uint32_t ctrl = CTRL_HOLD;
    if (mode == "fixed") {
      ctrl |= GW_CTRL_MODE_FIXED;
      write_all_fixed(*plan, 0, level);
    } else if (mode == "global") {
      ctrl |= GW_CTRL_MODE_GLOBAL;
    } else if (mode == "thread") {
      ctrl |= GW_CTRL_MODE_THREAD;
    } else {
      error = "unknown --cap-mode " + mode;
      return false;
    }
    for (const char *name : {"low", "high", "step", "init"}) {
      std::string value = option(argc, argv, name, "");
      uint32_t addr = std::string(name) == "low"    ? GW_LEVEL_LOW
                      : std::string(name) == "high" ? GW_LEVEL_HIGH
                      : std::string(name) == "step" ? GW_LEVEL_STEP
                                                    : GW_LEVEL_INIT;
      if (!value.empty()) plan->writes.push_back({0, addr, uint32_t(std::strtoul(value.c_str(), nullptr, 0))});
    }

    plan->writes.push_back({0, GW_EPOCH, uint32_t(epoch)});
    plan->writes.push_back({0, GW_THRESHOLD, scaled_threshold(epoch)});
    plan->writes.push_back({0, GW_CTRL, ctrl});
    plan->count_from = epoch;
    plan->print_levels = option(argc, argv, "print-levels", "0") == "1";
    cfg.stop_at = epoch * epochs;
    cfg.max_cycles = cfg.stop_at + 1000;
    cfg.max_errors = 20;
  } else if (test == "caps-trace") {
    // Thread 0 fills its window behind 300-cycle misses, so a lowered level drains past SETTLE. In
    // fixed mode the mix commits about 1,710 micro-ops per counted window at level 16, 2,230 at 28
    // and 2,490 at 40, so the far trial down is refused and the far trial up is kept.
    const uint64_t epoch = 1000;
    const uint32_t ctrl = GW_CTRL_GATE_MISS_EN;
    plan->mix = "trace";
    knob(*plan, cfg, 0, "chain", "8");
    knob(*plan, cfg, 0, "latency", "300");
    for (int t = 1; t < 3; t++) {
      knob(*plan, cfg, t, "weights", "20,5,0,0,15,5,50,5");
      knob(*plan, cfg, t, "fpint", "0");
    }
    knob(*plan, cfg, 3, "regs", "8");

    // Thread 0 commits 16 to 90 micro-ops per window, so a guard without slack often refuses on its
    // noise. SLACK stays at 64 until the far trials are over.
    plan->writes = {{0, GW_LEVEL_LOW, 16},
                    {0, GW_LEVEL_HIGH, 40},
                    {0, GW_LEVEL_STEP, 12},
                    {0, GW_LEVEL_INIT, 28},
                    {0, GW_EPOCH, epoch},
                    {0, GW_SETTLE, 250},
                    {0, GW_THRESHOLD, 0},
                    {0, GW_GUARD, 64u << GW_GUARD_SLACK_SHIFT | 3},
                    {0, GW_TRIAL, trial_setting(2, 0)},
                    {0, GW_GRACE, 2},
                    {700, GW_CTRL, ctrl | GW_CTRL_MODE_GLOBAL},
                    {20 * epoch + 700, GW_CTRL, ctrl | GW_CTRL_MODE_THREAD},
                    {33 * epoch + 500, GW_GUARD, 3},
                    {33 * epoch + 500, GW_TRIAL, trial_setting(1, 0)},
                    {80 * epoch + 700, GW_CTRL, ctrl | GW_CTRL_MODE_GLOBAL}};
    plan->trace = true;
    plan->strict_levels = true;
    plan->check_bounds = true;
    cfg.stop_at = 92 * epoch;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-floor") {
    // levels whose checkpoint cap, or every cap, would be 0 without the floor of 1
    const int levels[4] = {0, 3, 7, 40};
    plan->mix = "floor";
    plan->writes.push_back({0, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_FIXED});
    for (int t = 0; t < NUM_THREADS; t++) {
      int level = levels[t % 4];
      if (level < 8) knob(*plan, cfg, t, "group", "1");
      plan->writes.push_back({0, GW_FIXED_LEVEL(t), uint32_t(level)});
    }
    plan->check_bounds = true;
    plan->count_from = 2000;
    plan->min_commits = 100;
    cfg.stop_at = 20000;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-thread-low") {
    // l2_chains runs best near level 32 in fixed mode, so the far trial down from 40 to LOW should be kept
    const uint64_t epoch = 2048;
    const uint64_t tail = 16 * epoch;
    if (!load_mix(file, "l2_chains", *plan, cfg, error)) return false;

    // The reset mode is already per-thread, so one fixed epoch follows, and the bounds written here
    // are those in force when per-thread mode starts again.
    plan->writes = {{0, GW_LEVEL_LOW, 32},
                    {0, GW_LEVEL_HIGH, 64},
                    {0, GW_LEVEL_STEP, 8},
                    {0, GW_LEVEL_INIT, 40},
                    {0, GW_EPOCH, epoch},
                    {0, GW_SETTLE, 1024},
                    {0, GW_TRIAL, trial_setting(2, 4)},
                    {0, GW_GRACE, 1},
                    {0, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_FIXED},
                    {epoch + 700, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_THREAD}};

    // STEP 0 is written an epoch before LOW is raised over the levels, so that no trial level
    // differs from its accepted level when the bounds move. SETTLE is written after cycle 1024 of
    // its epoch, so the running count does not depend on the cycle it takes effect.
    plan->writes.push_back({tail + 1100, GW_LEVEL_STEP, 0});
    plan->writes.push_back({tail + 1100, GW_SETTLE, 2});
    plan->writes.push_back({tail + epoch + 700, GW_LEVEL_LOW, 48});
    plan->strict_levels = true;
    plan->print_levels = true;
    plan->check_bounds = true;
    plan->min_low_run = 2;
    plan->expect_low_settle = true;
    plan->expect_step_zero_outside = true;
    cfg.stop_at = tail + 4 * epoch;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-far-retry") {
    // In fixed mode beside the 300-cycle chain of t0 and the 40-cycle loads of t1, the integer
    // thread t2 commits about 3,150 micro-ops per counted window at level 64 and 4,340 at 32, while
    // t1 falls from about 820 to 630. The far trial down to 32 therefore clears the bar but leaves
    // t1 below its floor, and it is run again with t1 held at 64.
    const uint64_t epoch = 2048;
    const uint32_t ctrl = GW_CTRL_GATE_MISS_EN;
    plan->mix = "far-retry";
    knob(*plan, cfg, 0, "chain", "1");
    knob(*plan, cfg, 0, "latency", "300");
    knob(*plan, cfg, 1, "weights", "30,5,0,0,55,5,5,0");
    knob(*plan, cfg, 1, "miss", "1");
    knob(*plan, cfg, 1, "latency", "40");
    cfg.active_mask = 0x7;
    cfg.park_from_start = 0x8;

    // The miss hold stays off, so that the chain keeps its caps while it waits. SLACK keeps the
    // floor of the chain, which commits about 6 micro-ops an epoch, at 0.
    plan->writes = {{0, GW_LEVEL_LOW, 32},
                    {0, GW_LEVEL_HIGH, 64},
                    {0, GW_LEVEL_STEP, 32},
                    {0, GW_LEVEL_INIT, 64},
                    {0, GW_EPOCH, epoch},
                    {0, GW_SETTLE, 256},
                    {0, GW_TRIAL, trial_setting(2, 4)},
                    {0, GW_GUARD, 16u << GW_GUARD_SLACK_SHIFT | 4},
                    {0, GW_CTRL, ctrl | GW_CTRL_MODE_FIXED}};
    write_all_fixed(*plan, 0, 64);
    plan->writes.push_back({epoch + 700, GW_CTRL, ctrl | GW_CTRL_MODE_THREAD});
    plan->expect_far_retry = true;
    plan->strict_levels = true;
    plan->print_levels = true;
    plan->check_bounds = true;
    cfg.stop_at = 12 * epoch;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-run-joint" || test == "caps-repeat-skip") {
    // Up to level 24 the quiet integer mix commits nearly in proportion to its level, with about 1%
    // noise from epoch to epoch, so a step up of a busy thread is kept and a step down refused. The
    // far trial up leaves both threads at HIGH 16, and the refused joint trial down, forced at HIGH,
    // starts the thread phase at the end of epoch 5.
    const uint64_t epoch = 1024;
    const bool skip = test == "caps-repeat-skip";
    plan->mix = skip ? "repeat-skip" : "run-joint";
    cfg.active_mask = 0x3;
    cfg.park_from_start = 0xC;
    plan->writes = {{0, GW_LEVEL_LOW, 8},
                    {0, GW_LEVEL_HIGH, 16},
                    {0, GW_LEVEL_STEP, 8},
                    {0, GW_LEVEL_INIT, 8},
                    {0, GW_EPOCH, epoch},
                    {0, GW_SETTLE, 256},
                    {0, GW_TRIAL, trial_setting(1, 4)},
                    {0, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_FIXED}};
    write_all_fixed(*plan, 0, 8);
    plan->writes.push_back({epoch + 700, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_THREAD});

    // The bounds written in epoch 6 make its trial void. With HIGH 32 each thread is kept one step
    // up in turn, so the joint phase returns upward. With t1 nearly idle its step up is refused,
    // which leaves it at the new LOW 16 turned downward, and its next turn is skipped.
    if (skip) {
      knob(*plan, cfg, 1, "withhold", "0.95");
      knob(*plan, cfg, 1, "group", "1");
      plan->writes.push_back({6 * epoch + 100, GW_LEVEL_LOW, 16});
      plan->writes.push_back({6 * epoch + 100, GW_LEVEL_HIGH, 24});
      plan->expect_skipped_repeat = true;
    } else {
      plan->writes.push_back({6 * epoch + 100, GW_LEVEL_HIGH, 32});
      plan->expect_run_joint = true;
    }
    plan->strict_levels = true;
    plan->print_levels = true;
    plan->check_bounds = true;
    cfg.stop_at = 15 * epoch;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-park") {
    // parks in per-thread epochs, so that trials are void
    plan->mix = "park";
    cfg.park_interval = 6000;
    plan->writes = {{0, GW_EPOCH, 512}, {0, GW_SETTLE, 64}, {0, GW_TRIAL, trial_setting(2, 0)}, {0, GW_GRACE, 1},
                    {0, GW_CTRL, GW_CTRL_MODE_THREAD}};
    plan->expect_void = true;
    cfg.stop_at = 40000;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-hold") {
    plan->mix = "hold";
    for (auto &[key, value] : std::vector<std::pair<std::string, std::string>>{
             {"chain", "256"}, {"latency", "300"}, {"withhold", "0.3"}, {"group", "2"}}) {
      knob(*plan, cfg, 0, key, value);
    }
    // a shorter epoch, so that the mode write takes effect early
    plan->writes.push_back({0, GW_EPOCH, 512});
    plan->writes.push_back({0, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_FIXED});
    write_all_fixed(*plan, 0, 64);
    plan->check_bounds = true;
    plan->expect_late_hold = true;
    plan->watch_thread = 0;
    cfg.stop_at = 40000;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test == "caps-uncapped") {
    plan->mix = "uncapped";
    knob(*plan, cfg, 0, "miss", "0.5");
    knob(*plan, cfg, 0, "latency", "40");
    for (int t = 1; t < NUM_THREADS; t++) {
      knob(*plan, cfg, t, "chain", "1");
      knob(*plan, cfg, t, "latency", "300");
    }
    plan->writes.push_back({0, GW_EPOCH, 512});
    plan->writes.push_back({0, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_FIXED});
    write_all_fixed(*plan, 0, 16);
    plan->check_bounds = true;
    plan->expect_uncapped = true;
    cfg.stop_at = 30000;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else if (test.compare(0, 10, "isolation-") == 0) {
    // thread 0 runs a chain of 300-cycle misses, or stays parked for the baseline
    std::string kind = test.substr(10);
    bool baseline = option(argc, argv, "baseline", "0") == "1";
    plan->mix = test;
    knob(*plan, cfg, 0, "chain", "1");
    knob(*plan, cfg, 0, "latency", "300");
    int neighbors = kind == "two" ? 2 : 3;
    for (int t = 1; t <= neighbors; t++) {
      if (kind == "l2") {
        knob(*plan, cfg, t, "miss", "1");
        knob(*plan, cfg, t, "latency", "40");
      } else if (kind == "fp") {
        knob(*plan, cfg, t, "weights", "30,8,0,0,14,6,42,0");
        knob(*plan, cfg, t, "fpint", "0");
      } else if (kind != "alu" && kind != "two") {
        error = "unknown isolation kind " + kind;
        return false;
      }
    }
    if (neighbors == 2) {
      cfg.active_mask = 0x7;
      cfg.park_from_start |= 0x8;
    }
    if (baseline) cfg.park_from_start |= 0x1;

    // reset settings unless an epoch or mode is given
    std::string epoch = option(argc, argv, "epoch", "");
    std::string mode = option(argc, argv, "cap-mode", "");
    if (!epoch.empty()) {
      uint64_t cycles = std::strtoull(epoch.c_str(), nullptr, 0);
      if (cycles < 64) {
        error = "isolation needs --epoch of 64 or more";
        return false;
      }
      plan->writes.push_back({0, GW_EPOCH, uint32_t(cycles)});
      plan->writes.push_back({0, GW_THRESHOLD, scaled_threshold(cycles)});
    }
    if (mode == "global") {
      plan->writes.push_back({0, GW_CTRL, CTRL_HOLD | GW_CTRL_MODE_GLOBAL});
    } else if (!mode.empty() && mode != "thread") {
      error = "unknown --cap-mode " + mode;
      return false;
    }
    plan->print_levels = option(argc, argv, "print-levels", "0") == "1";
    plan->count_stalls = true;
    plan->count_from = 2000;
    plan->count_to = 34000;
    // a few cycles past the window for the STALL_CAP reads
    cfg.stop_at = 34000 + 64;
    cfg.max_cycles = cfg.stop_at + 1000;
  } else {
    return false;
  }
  cfg.caps = plan;
  return true;
}

}  // namespace gwtb
