#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace gwtb {

enum CapMode { CAP_FIXED = 0, CAP_GLOBAL = 1, CAP_THREAD = 2 };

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
  uint32_t epoch = 65536;
  uint32_t threshold = 655;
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

// the hill climber of both adaptive modes, from the unit description
class Climber {
 public:
  void reset(const CapRegs &regs);
  void epoch_end(uint64_t total, const CapRegs &regs, const bool parked[NUM_THREADS]);
  int level(int thread, const CapRegs &regs) const;
  int mode() const { return mode_; }
  std::string describe() const;

  // what the global trace has gone through
  int steps = 0;
  int turns = 0;
  int drops = 0;
  int below_threshold = 0;

  // what the per-thread trials have gone through
  int trials = 0;
  int joint_trials = 0;
  int accepts = 0;

 private:
  void start(int mode, const CapRegs &regs);
  void step(int level, bool up, const CapRegs &regs, int &new_level, bool &new_up) const;

  int mode_ = CAP_THREAD;
  bool first_ = true;
  uint64_t stored_ = 0;
  int global_level_ = 40;
  bool global_up_ = true;
  int global_grace_ = 0;

  // per-thread mode, candidate NUM_THREADS is the joint candidate
  int accepted_[NUM_THREADS] = {};
  bool up_[NUM_THREADS] = {};
  int grace_[NUM_THREADS] = {};
  bool reversed_[NUM_THREADS] = {};
  bool joint_up_ = true;
  int joint_grace_ = 0;
  bool joint_reversed_ = false;
  bool trial_ = false;
  int trial_candidate_ = 0;
  bool on_trial_[NUM_THREADS] = {};
  int trial_level_[NUM_THREADS] = {};
  bool trial_up_[NUM_THREADS] = {};
  int last_tried_ = NUM_THREADS;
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
  int held_state(int thread) const;

  Env &env_;
  const CapsPlan &plan_;
  CapRegs regs_;
  CapRegs pending_;
  Climber climber_;
  size_t next_write_ = 0;
  uint64_t epoch_count_ = 0;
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
