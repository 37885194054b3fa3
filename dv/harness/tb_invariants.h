#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_caps.h"
#include "tb_env.h"

namespace gwtb {

class Invariants {
 public:
  explicit Invariants(Env &env);

  void reset();
  void begin_cycle();
  void end_cycle();
  void print();

  uint32_t stall_count(int thread, int cause) const { return stall_count_[thread][cause]; }

 private:
  enum { R_INT, R_FP, R_ROB, R_SCHED, R_LQ, R_SQ, R_CKPT, R_COUNT };

  // a renamed micro-op, from R1 until it commits or is killed
  struct Track {
    UopPtr uop;
    uint64_t r1_cycle = 0;
    int seq = 0;
    int rob = 0;
    int preg = 0;
    int ckpt = 0;
    bool int_dst = false;
    bool fp_dst = false;
    bool is_load = false;
    bool is_store = false;
    bool needs_sched = false;
    bool takes_ckpt = false;
    uint64_t ckpt_free = NO_CYCLE;
    bool missed = false;
    uint64_t miss_cycle = NO_CYCLE;
    int issues = 0;
    uint64_t last_issue = 0;
    int dropped = 0;
    int completions = 0;
  };

  // an issue that is still in an execution unit
  struct Instance {
    int thread = 0;
    int rob = 0;
    int seq = 0;
    int port = 0;
    uint64_t cycle = 0;
    uint16_t poison = 0;
    bool load = false;
  };

  struct Counts {
    int held[R_COUNT] = {};
    int sched_upper = 0;
  };

  void fail(const std::string &message);
  Track *find(int thread, int rob, int seq);
  Counts count(int thread) const;
  uint32_t reg(uint32_t addr) const;
  uint32_t cap(int thread, int res) const;
  uint32_t own_cap(int thread, int res) const;
  uint32_t miss_cap(int res) const;
  bool capped(int thread) const;
  int split_expect(int thread);
  int queued(int thread) const;

  void snoop_apb();
  void read_r1();
  void observe_units();
  void sweep();
  void check_ownership();
  void check_occupancy();
  void check_caps();
  void check_level();
  void advance_caps_model();
  void check_stalls();
  void check_fetch_gate();
  void note_isolation_events();
  void check_isolation();
  void measure_lost_slots();

  // stall diagnostics of a rename-rate window
  bool in_rate_window() const;
  uint64_t operands_ready(const Uop &uop) const;
  void note_ckpt_free(const Track &track);
  void probe_rate();
  void print_rate() const;

  // lone-thread windows: slots lost by full groups, by the structure without room (tb_run.cc)
  void track_sched_release();
  void room_occupancy(int own[NUM_THREADS][R_COUNT], int bank_held[ROB_BANKS]) const;
  int group_blocker(int thread, int slots, int *fitting);
  void measure_full_groups();
  void print_full_groups() const;

  Env &env_;
  uint64_t now_ = 0;
  std::vector<Track> tracked_[NUM_THREADS];
  std::vector<Instance> units_;
  int unreleased_[NUM_THREADS] = {};
  R1Slot r1_[RENAME_WIDTH];
  int took_[NUM_THREADS] = {};
  int used_ = 0;

  // register values seen by the block, from the APB writes of the test
  uint32_t regs_[64] = {};

  // per-cycle history, newest first
  static constexpr int HISTORY = 8;

  bool park_in_[HISTORY][NUM_THREADS] = {};
  bool flushed_[HISTORY][NUM_THREADS] = {};
  bool mispredict_in_[HISTORY][NUM_THREADS] = {};
  bool stalled_[HISTORY][NUM_THREADS] = {};
  bool head_missed_[HISTORY][NUM_THREADS] = {};
  int miss_run_[NUM_THREADS] = {};
  int ckpt_alloc_[NUM_THREADS] = {};
  int ckpt_freed_[NUM_THREADS] = {};
  int ckpt_expect_[NUM_THREADS] = {};
  int occ_rtl_[NUM_THREADS][R_COUNT] = {};
  int held_start_[NUM_THREADS][R_COUNT] = {};
  bool occ_sampled_ = false;

  // cap model: registers and climber of this cycle, and the level, registers and miss hold that the
  // caps of this cycle were registered from
  CapRegs cap_regs_;
  Climber climber_;
  uint64_t epochs_ = 0;
  int force_level_[NUM_THREADS] = {};
  CapRegs force_regs_;
  bool held_[NUM_THREADS] = {};
  uint64_t last_hold_cond_[NUM_THREADS] = {};

  // isolation: threads to compare in the cycle after another thread's flush
  struct Isolation {
    uint64_t flush_cycle = 0;
    int flushed = 0;
    int thread = 0;
    int occ_before[R_COUNT] = {};
    int held_before[R_COUNT] = {};
    int sched_alloc = 0;
    bool ckpt_quiet = false;
    bool own_flush = false;
  };
  std::vector<Isolation> isolation_;
  void check_isolation_counts(const Isolation &record, const Counts &counts, const std::string &event);
  uint64_t ckpt_busy_[NUM_THREADS] = {};
  int sched_alloc_prev_[NUM_THREADS] = {};
  int commits_recent_[NUM_THREADS][4] = {};
  uint64_t flush_recent_[NUM_THREADS] = {};
  uint64_t since_reset_ = 0;
  uint32_t gate_prev_ = 0;
  uint32_t parked_prev_ = 0;
  uint64_t print_[NUM_THREADS] = {};
  uint64_t begin_print_[NUM_THREADS] = {};

  // stall pulses since the counter was last cleared
  uint32_t stall_count_[NUM_THREADS][4] = {};

  // mispredict windows for the lost-slot measurement
  struct Window {
    int thread = 0;
    uint64_t start = 0;
    bool flushed = false;
  };
  std::vector<Window> windows_;

  // statistics
  uint64_t checked_cycles_ = 0;
  uint64_t cap_checks_ = 0;
  uint64_t cap_skips_ = 0;
  uint64_t level_checks_ = 0;
  uint64_t completions_ = 0;
  uint64_t replays_ = 0;
  uint64_t stall_compares_ = 0;
  uint64_t stall_skips_ = 0;
  uint64_t split_cap_ = 0;
  uint64_t split_fit_ = 0;
  uint64_t gate_must_ = 0;
  uint64_t gate_must_not_ = 0;
  uint64_t known_gate_ = 0;
  uint64_t branch_groups_[5] = {};
  uint64_t head_branches_[5] = {};
  uint64_t lost_slots_ = 0;
  uint64_t window_cycles_ = 0;
  uint64_t open_cycles_ = 0;
  uint64_t isolation_checks_ = 0;
  uint64_t isolation_ckpt_exact_ = 0;
  uint64_t isolation_regs_ = 0;
  uint64_t uncapped_groups_ = 0;
  uint64_t held_groups_ = 0;
  std::string first_lost_;
  int reported_ = 0;

  // rate window: checkpoint lifetimes from R1 to the free edge and their parts, checkpoints held per cycle,
  // and the state of the held checkpoints' branches in each STALL_CKPT cycle
  static constexpr int LIFE_BINS = 48;
  uint64_t rate_cycles_ = 0;
  uint64_t life_hist_[LIFE_BINS] = {};
  uint64_t life_count_ = 0;
  uint64_t life_sum_ = 0;
  uint64_t life_operand_sum_ = 0;
  uint64_t life_port_sum_ = 0;
  uint64_t held_hist_[NUM_CHECKPOINTS + 1] = {};
  uint64_t ckpt_stalls_ = 0;
  uint64_t ckpt_stall_held_[4] = {};
  uint64_t ckpt_stalls_reuse_ = 0;
  uint64_t pool_stalls_ = 0;
  uint64_t group_sizes_[RENAME_WIDTH + 1] = {};
  uint64_t branch_waits_ = 0;
  uint64_t branch_waits_port_idle_ = 0;
  uint64_t ready_waits_ = 0;
  uint64_t ready_waits_port_idle_ = 0;
  uint64_t ckpt_groups_[RENAME_WIDTH + 1] = {};
  uint64_t renamed_class_[8] = {};
  uint64_t port_issues_[NUM_PORTS] = {};
  uint64_t occ_sum_[R_COUNT] = {};
  int occ_peak_[R_COUNT] = {};

  // issued scheduler entries before their release, by the issue bundle's poison and the clears
  struct SchedHold {
    int thread = 0;
    uint64_t issue = 0;
    uint16_t poison = 0;
    bool load = false;
  };
  std::vector<SchedHold> sched_holds_;
  uint64_t sched_below_rtl_ = 0;
  uint64_t sched_above_rtl_ = 0;
  uint64_t sched_gap_sum_ = 0;
  int sched_gap_peak_ = 0;

  // full groups of a lone-thread window
  uint64_t full_cycles_ = 0;
  uint64_t room_lost_[R_COUNT] = {};
  uint64_t room_cycles_[R_COUNT] = {};
  uint64_t free_lost_ = 0;
  uint64_t short_cycles_ = 0;
  uint64_t short_lost_ = 0;
  uint64_t room_checks_ = 0;
  uint64_t room_failures_ = 0;
  int room_peak_[R_COUNT] = {};
  std::string first_free_lost_;
};

}  // namespace gwtb
