#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace gwtb {

enum CapMode { CAP_FIXED = 0, CAP_GLOBAL = 1, CAP_THREAD = 2 };

// structures with a cap: INT, FP, ROB, SCHED, LQ, SQ, CKPT
constexpr int NUM_CAP_RES = 7;

// register accesses of the monitor, apart from the kinds of tb_run.cc
constexpr int APB_CAPS_WRITE = 100;
constexpr int APB_CAPS_READ = 101;

// register settings of the cap controller as the reference sees them
struct CapRegs {
  int mode = CAP_THREAD;
  int low = 8;
  int high = 128;
  int step = 8;
  int init = 40;
  uint32_t epoch = 4096;
  uint32_t threshold = 300;
  uint32_t settle = 1024;
  int guard_shift = 3;
  uint32_t guard_slack = 384;
  int pairs = 2;
  int bar_shift = 6;
  int grace = 5;
  int miss_level = 8;
  int miss_hold = 64;
  int miss_delay = 48;
  bool miss_hold_en = true;
  uint32_t ratio0 = 0x040C0408;
  uint32_t ratio1 = 0x00010304;
  std::array<int, NUM_THREADS> fixed = filled(40);

  int cap(int level, int res) const;
  bool write(uint32_t addr, uint32_t data);
};

// committed micro-ops of one epoch's counting window, 32 bits and saturating like the unit's
struct EpochCounts {
  uint32_t thread[NUM_THREADS] = {};
  uint32_t total = 0;
};

// the level algorithms of the unit description, one evaluation per epoch
class Climber {
 public:
  enum Outcome { NO_TRIAL, CHOSEN, NEXT_PAIR, KEPT, REFUSED, GUARD_REFUSED, VOID };
  enum TrialKind { TRIAL_NONE, TRIAL_FAR, TRIAL_JOINT, TRIAL_THREAD };

  void reset(const CapRegs &regs);
  void restart(int mode, const CapRegs &regs);
  // one cycle of the unit with its registers, commits per thread and i_park_active, ending
  // with the clock edge
  void cycle(const CapRegs &regs, const int commits[NUM_THREADS], const bool parked[NUM_THREADS]);
  // the level after the last evaluation, which per-thread mode puts in force in the third cycle
  // of the next epoch
  int level(int thread, const CapRegs &regs) const;
  // the level in force in the current cycle
  int level_in_force(int thread, const CapRegs &regs) const;
  int mode() const { return mode_; }
  bool moves(int thread) const { return search_.trial_epoch && search_.trial.moved[thread]; }
  std::string describe() const;

  // the epoch as cycle() follows it
  uint64_t offset = 0;
  bool ended = false;
  EpochCounts counts;
  EpochCounts last_counts;
  bool park_record = false;
  bool settings_record = false;

  // what the global trace has gone through
  int steps = 0;
  int turns = 0;
  int drops = 0;
  int below_threshold = 0;

  // what the per-thread trials have gone through, [0] down and [1] up for joint and thread trials
  int trials = 0;
  int far_trials = 0;
  int joint_trials = 0;
  int forced = 0;
  int kept[2] = {};
  int refused[2] = {};
  int far_kept = 0;
  int far_refused = 0;
  int far_retries = 0;
  int retry_trials = 0;
  int guard_refusals = 0;
  int paired_judgements = 0;
  int void_trials = 0;
  int park_voids = 0;
  int settings_voids = 0;
  int dropped = 0;
  int skipped = 0;
  int skipped_repeats = 0;
  int last_skipped = -1;
  int run_entries = 0;
  int idle_references = 0;
  int phase_changes = 0;
  Outcome last_outcome = NO_TRIAL;
  TrialKind last_kind = TRIAL_NONE;

 private:
  enum FarStage { FAR_DOWN, FAR_UP, FAR_NONE };

  struct ThreadClimb {
    int accepted = 40;
    bool up = true;
    bool reversed = false;
    int grace = 0;
  };

  struct Trial {
    TrialKind kind = TRIAL_NONE;
    int thread = 0;
    bool up = true;
    bool moved[NUM_THREADS] = {};
    bool guarded[NUM_THREADS] = {};
    int level[NUM_THREADS] = {};
    int pairs = 1;
    int begun = 0;
  };

  // per-thread mode state
  struct SearchState {
    ThreadClimb climb[NUM_THREADS];
    FarStage far = FAR_DOWN;
    bool far_retry = false;
    bool far_held[NUM_THREADS] = {};
    bool joint_phase = true;
    bool joint_up = true;
    bool joint_reversed = false;
    int refusals = 0;
    int run = 0;
    bool run_up = true;
    int turn = 0;
    bool trial_epoch = false;
    Trial trial;
    uint32_t reference[NUM_THREADS] = {};
    uint32_t reference_total = 0;
    uint32_t tried[NUM_THREADS] = {};
    uint32_t tried_total = 0;
    bool void_park = false;
    bool void_settings = false;
    uint64_t bar = 0;
    uint32_t floor[NUM_THREADS] = {};
  };

  int bound_low(const CapRegs &regs) const;
  int bound_high(const CapRegs &regs) const;
  void epoch_end(const CapRegs &regs, const bool parked[NUM_THREADS]);
  void global_epoch(uint32_t total, const CapRegs &regs);
  void reference_end(const CapRegs &regs, const bool parked[NUM_THREADS]);
  void choose(const CapRegs &regs, const bool parked[NUM_THREADS]);
  void begin_trial(TrialKind kind, const CapRegs &regs, const bool parked[NUM_THREADS]);
  void trial_end(const CapRegs &regs);
  void judge(const CapRegs &regs);
  void end_trial();
  void next_far_stage();
  void thread_phase_start();
  void drop_evaluation();
  bool blocked(int level, bool up, const CapRegs &regs) const;
  int moved_level(int level, bool up, const CapRegs &regs) const;

  int mode_ = CAP_THREAD;
  int in_force_[NUM_THREADS] = {};
  int pending_[NUM_THREADS] = {};
  int pending_cycles_ = 0;

  // register values of the last cycle, for the settings record
  uint32_t last_epoch_ = 0;
  uint32_t last_settle_ = 0;
  int last_low_ = 0;
  int last_high_ = 0;

  // global mode
  bool first_ = true;
  uint64_t stored_ = 0;
  int global_level_ = 40;
  bool global_up_ = true;
  int global_grace_ = 0;

  // per-thread mode, and its copy from the last epoch end for a dropped evaluation
  SearchState search_;
  SearchState before_evaluation_;
  bool parked_last_[NUM_THREADS] = {};
};

struct TimedWrite {
  uint64_t cycle;
  uint32_t addr;
  uint32_t data;
};

// what a caps run programs, checks and counts
struct CapsPlan {
  std::vector<std::pair<std::string, std::string>> knobs[NUM_THREADS];
  std::vector<TimedWrite> writes;
  std::string mix;
  bool trace = false;
  bool print_levels = false;
  bool check_bounds = false;
  bool expect_uncapped = false;
  bool expect_late_hold = false;
  bool count_stalls = false;
  uint64_t min_commits = 0;
  bool expect_void = false;
  // a LEVEL read that differs from the model fails the run
  bool strict_levels = false;
  // successive per-thread epoch ends at which the model must hold some thread at LOW
  int min_low_run = 0;
  // epoch ends the model must reach with SETTLE below 3 in per-thread mode, and with STEP 0 in an
  // adaptive mode while a level lies outside the bounds
  bool expect_low_settle = false;
  bool expect_step_zero_outside = false;
  // per-thread outcomes the model must reach, each shown by the LEVEL reads of the epoch after it
  bool expect_far_retry = false;
  bool expect_run_joint = false;
  bool expect_skipped_repeat = false;
  uint64_t count_from = 0;
  uint64_t count_to = 0;
  uint64_t block_cycles = 0;
  int watch_thread = 0;
};

bool apply_knob(Config &cfg, const std::string &key, const std::string &value);
Config thread_config(const Config &cfg, int thread);
bool load_mix(const std::string &file, const std::string &name, CapsPlan &plan, Config &cfg, std::string &error);
bool configure_caps(Config &cfg, int argc, char **argv, std::string &error);

class CapsMonitor {
 public:
  explicit CapsMonitor(Env &env);
  void on_reset();
  void on_cycle();
  void on_apb(uint32_t addr, bool write, uint32_t data, int thread);
  void report();

 private:
  void queue_writes();
  void sample_levels();
  void track_hold(int thread);
  void check_bounds();
  bool caps_apply() const;
  void check_drains();
  void follow_trace(int mode_before, const int in_force[NUM_THREADS]);
  void note_outcomes(int retries, int runs, int skips);
  void check_outcomes();
  void holdings(int thread, int held[NUM_CAP_RES]) const;
  int held_state(int thread) const;

  Env &env_;
  const CapsPlan &plan_;
  CapRegs regs_;
  CapRegs pending_;
  Climber climber_;
  size_t next_write_ = 0;
  int lowered_to_[NUM_THREADS] = {};
  uint64_t drains_past_settle_ = 0;
  uint64_t epoch_index_ = 0;
  uint64_t epoch_start_ = 0;
  uint64_t commits_ = 0;
  uint64_t window_[NUM_THREADS] = {};
  std::vector<std::array<uint32_t, NUM_THREADS>> blocks_;
  uint64_t last_write_ = 0;
  uint64_t expected_level_[NUM_THREADS] = {};
  uint64_t levels_checked_ = 0;
  uint64_t level_errors_ = 0;
  std::vector<std::string> trace_;
  std::vector<std::array<int, NUM_THREADS>> seen_levels_;

  // runs at LOW of the per-thread trace, counted while the bounds stay as they were at the mode change
  int start_low_ = 0;
  int start_high_ = 0;
  int start_init_ = 0;
  int low_run_[NUM_THREADS] = {};
  int longest_low_run_ = 0;
  int longest_low_thread_ = -1;
  uint64_t longest_low_end_ = 0;
  uint64_t low_settle_ends_ = 0;
  uint64_t step_zero_outside_ends_ = 0;

  // choices that reached a targeted outcome, and the levels the next epoch must read
  enum OutcomeKind { OUTCOME_RETRY, OUTCOME_RUN_JOINT, OUTCOME_SKIP };
  struct OutcomeSeen {
    OutcomeKind kind;
    uint64_t epoch;
    int thread;
    std::array<int, NUM_THREADS> levels;
    std::array<bool, NUM_THREADS> moved;
    std::array<bool, NUM_THREADS> parked;
  };
  std::vector<OutcomeSeen> outcomes_;

  // miss hold estimate per thread
  Uop *head_[NUM_THREADS] = {};
  uint64_t head_since_[NUM_THREADS] = {};
  uint64_t missed_run_[NUM_THREADS] = {};
  uint64_t last_maybe_[NUM_THREADS] = {};
  uint64_t last_sure_[NUM_THREADS] = {};
  bool parked_prev_[NUM_THREADS] = {};

  uint64_t bound_checks_ = 0;
  uint64_t uncapped_cycles_ = 0;
  uint64_t early_renames_ = 0;
  uint64_t held_cycles_ = 0;

  // window counts of the isolation runs
  int64_t stall_cap_[NUM_THREADS] = {};
  uint64_t hold_sure_[NUM_THREADS] = {};
  uint64_t hold_unsure_[NUM_THREADS] = {};
};

}  // namespace gwtb
