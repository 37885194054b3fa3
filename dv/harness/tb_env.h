#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_ports.h"

class Vgw_tb_top;
class VerilatedContext;

namespace gwtb {

class Directed;
class Invariants;
struct CapsPlan;
class CapsMonitor;

constexpr int MEM_BYTES = 256;
constexpr uint64_t NO_CYCLE = ~uint64_t(0);

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  bool chance(double p) { return p > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < p; }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(engine_); }
  int pick(const int *weights, int count);

 private:
  std::mt19937_64 engine_;
};

uint64_t mix64(uint64_t value);

// one instruction of a thread's program, with the values the reference expects
struct ProgOp {
  int64_t index = 0;
  uint8_t cls = ALU;
  AReg src[3];
  AReg dst;
  bool ckpt = false;
  bool dec_exc = false;
  bool exec_exc = false;
  uint8_t cause = 0;
  uint64_t imm = 0;
  unsigned size = 8;
  bool sign_extend = false;
  bool nan_box = false;
  uint64_t pc = 0;
  bool fixed_addr = false;
  bool from_log = false;
  uint64_t addr = 0;
  uint64_t exp_src[3] = {};
  uint64_t exp_result = 0;
  bool check_result = true;
  bool check_src = true;
  bool chain = false;
};

bool has_dst(const AReg &dst);

struct Uop;
using UopPtr = std::shared_ptr<Uop>;

// one instance presented by the decode model
struct Uop {
  uint64_t id = 0;
  uint32_t payload = 0;
  int thread = 0;
  bool wrong = false;
  uint16_t ftag = 0;
  ProgOp op;
  bool mispredict = false;
  uint64_t target = 0;
  uint64_t key = 0;

  uint64_t transfer_cycle = NO_CYCLE;
  uint64_t pos = 0;
  uint64_t order = 0;
  UopPtr producer[3];

  int rob = -1;
  int seq_seen = -1;
  bool dst_known = false;
  Tag dst_tag;
  int ckpt_index = -1;
  int issues = 0;
  bool in_unit = false;
  uint64_t first_issue = NO_CYCLE;
  uint64_t complete_cycle = NO_CYCLE;
  bool complete_exc = false;
  uint64_t commit_cycle = NO_CYCLE;
  uint64_t kill_cycle = NO_CYCLE;
  bool resolved = false;
  uint64_t r1_cycle = NO_CYCLE;
  uint64_t miss_cycle = NO_CYCLE;

  bool st_issued = false;
  uint64_t st_issue_cycle = NO_CYCLE;
  uint16_t st_poison = 0;
  uint64_t st_addr = 0;
  uint64_t st_data = 0;

  bool alive() const { return commit_cycle == NO_CYCLE && kill_cycle == NO_CYCLE; }
};

enum ExecKind { EX_FIXED, EX_BRANCH, EX_LOAD, EX_STORE, EX_DIV, EX_FDIV };

struct Exec {
  UopPtr uop;
  int port = 0;
  int kind = EX_FIXED;
  uint64_t issue = 0;
  uint16_t poison = 0;
  bool dropped = false;
  uint64_t drop_cycle = NO_CYCLE;
  bool cancelled = false;
  int ckpt = 0;
  uint64_t result = 0;
  uint64_t due = 0;
  // completion report of a fixed-latency result held back this many cycles, and its cycle once the result is out
  uint64_t report_delay = 0;
  uint64_t report = NO_CYCLE;
  int status = LSU_HIT;
  int slot = -1;
  bool stale_ok = false;
  std::string src_error;
};
using ExecPtr = std::shared_ptr<Exec>;

struct Config {
  std::string test = "smoke";
  uint64_t seed = 1;
  uint64_t max_cycles = 40000;
  uint64_t program_length = 2000;
  // random stream length in cycles, after which the programs end and the run drains
  uint64_t run_cycles = 0;
  uint8_t active_mask = ALL_THREADS;
  int weight[8] = {40, 12, 5, 2, 16, 10, 10, 2};
  double p_ckpt = 0.9;
  // chance that a program quad (index a multiple of four) is three or four checkpoint-taking branches
  double p_branch_group = 0;
  double p_mispredict = 0.1;
  double p_dec_exc = 0.002;
  double p_exec_exc = 0.002;
  double p_junk_exc = 0.02;
  double p_withhold = 0.1;
  double p_short_group = 0.15;
  int max_group = RENAME_WIDTH;
  double p_miss = 0.05;
  double p_conflict = 0.05;
  double p_pair_conflict = 0.3;
  int miss_min = 20;
  int miss_max = 80;
  int div_min = 6;
  int div_max = 24;
  double p_unit_busy = 0.05;
  double p_stale_report = 0.5;
  double p_release = 0.5;
  int release_delay = 3;
  double p_fp_dst_int = 0.1;
  int reg_window = ARCH_REGS - 1;
  // park: mean cycles between park requests per thread, 0 for none
  int park_interval = 0;
  int park_hold_min = 20;
  int park_hold_max = 200;
  uint8_t park_from_start = 0;
  uint64_t park_release = 0;
  uint64_t stop_at = 0;
  uint8_t chain_mask = 0;
  int chain_every = 1;
  bool measure_isolation = false;
  uint64_t isolation_window = 4000;
  uint64_t reset_at = 0;
  int reset_cycles = 2;
  uint64_t watchdog = 2000;
  bool check_caps = false;
  // fixed mode at this level from reset, with adaptation stopped (0 keeps the reset mode)
  int fixed_level = 0;
  int apb_interval = 97;
  bool measure_rename = false;
  std::string measure_name = "rename";
  double rename_target = 4.0;
  // every structure must have room for the next group in every cycle
  bool check_room = false;
  bool measure_mispredict = false;
  uint64_t measure_from = 2000;
  uint64_t measure_to = 0;
  std::string iss_logs[NUM_THREADS];
  bool iss = false;
  int max_errors = 1;
  bool verbose = false;
  // checks listed as known failing report without failing the run
  std::string known_checks;
  // checks that cannot run on this model, such as those on vectors that synthesis ties off
  std::string skipped_checks;
  std::shared_ptr<CapsPlan> caps;
};

// the quiet integer mix of the rename targets, shared by the cap runs
void rate_mix(Config &cfg);

struct PregState {
  uint64_t value = 0;
  uint64_t pending = 0;
  uint64_t pending_from = NO_CYCLE;
  Uop *writer = nullptr;
  Uop *pending_writer = nullptr;
  // 0 free, 1 mapped, 2 in flight
  int state = 0;
  Uop *owner = nullptr;
};

class ProgramSource {
 public:
  virtual ~ProgramSource() = default;
  // the op at this index, or false past the end of the program
  virtual bool fetch(int thread, int64_t index, ProgOp &op) = 0;
  virtual void reset() = 0;
  virtual uint64_t initial_reg(int thread, bool fp, int areg) = 0;
  virtual uint8_t initial_mem(int thread, uint64_t offset) = 0;
};

struct ThreadState {
  // decode
  int64_t cursor = 0;
  bool junk = false;
  std::deque<UopPtr> pending;
  uint16_t next_ftag = 0;

  // reference
  std::deque<UopPtr> live;
  uint64_t next_pos = 0;
  uint64_t next_order = 0;
  bool seq_known = false;
  int seq_base = 0;
  int64_t next_commit = 0;
  uint64_t commits = 0;
  uint64_t traps = 0;
  UopPtr cmap[2][ARCH_REGS];
  UopPtr smap[2][ARCH_REGS];
  std::deque<UopPtr> sq;
  std::deque<UopPtr> unreleased;
  std::unordered_map<uint16_t, UopPtr> by_ftag;
  std::unordered_map<uint64_t, uint8_t> mem;

  // recovery
  std::vector<UopPtr> mispredicts;
  uint64_t mispredict_cycle = NO_CYCLE;
  bool park = false;
  bool park_prev = false;
  uint64_t park_due = NO_CYCLE;
  bool park_flushed = false;
  uint64_t park_change = 0;
  bool parked_prev = false;
  uint64_t empty_since = NO_CYCLE;
  uint64_t flush_cycle = NO_CYCLE;

  // lower bounds of occupancy
  int held_int = 0;
  int held_fp = 0;
  int held_rob = 0;
  int held_lq = 0;
  int held_ckpt = 0;
};

struct Announce {
  bool expect_clear = false;
  bool expect_cancel = false;
  bool unchecked = false;
};

class Env {
  friend class Invariants;

 public:
  Env(const Config &config, VerilatedContext *context, Vgw_tb_top *top, ProgramSource *source);
  int run();

  uint64_t errors() const { return errors_; }
  bool target_missed() const { return target_missed_; }
  void attach(Directed *directed) { directed_ = directed; }

 private:
  friend class Directed;
  Directed *directed_ = nullptr;

  // cycle phases
  void reset_models();
  void cycle_outputs();
  void cycle_inputs();
  void after_edge();

  // reference model
  void check_reset_outputs(bool after_edge);
  void observe_commits();
  void observe_flushes();
  void observe_issues();
  void apply_spec_masks();
  void check_issue_values();
  void observe_parked();
  void kill_uop(const UopPtr &uop);
  void rebuild_smap(int thread);
  void record_transfer(int thread, const UopPtr &uop);
  void retire(const UopPtr &uop);
  void note_dst(const UopPtr &uop, const Tag &tag);
  int expected_seq(const Uop &uop) const;
  void observe_seq(Uop &uop, int seq, const char *where);
  Tag initial_tag(int thread, bool fp, int areg) const;

  // models
  UopPtr make_correct(int thread, int64_t index);
  UopPtr make_junk(int thread);
  void fill_pending(int thread);
  void drive_decode();
  void drive_results();
  void drive_release();
  void drive_park();
  void drive_apb();
  void issue_to_unit(int port, const Issue &iss, const UopPtr &uop);
  uint64_t compute(const Uop &uop, const uint64_t src[3]) const;
  uint64_t mem_offset(const Uop &uop, uint64_t base) const;
  uint64_t load_value(const Uop &uop, uint64_t offset);
  uint8_t mem_byte(int thread, uint64_t addr);
  uint64_t read_preg(const Tag &tag, uint64_t cycle, Uop **writer);
  void write_preg(const Tag &tag, uint64_t value, uint64_t visible, Uop *writer);
  void slot_announce_check();
  void check_caps();
  void check_watchdog();
  bool finished();

  // measurement
  void measure_r1();
  void print_measurements();

  // every-cycle checks of tb_invariants.cc, and the end of a stream of run_cycles
  std::shared_ptr<Invariants> invariants_;
  void end_programs();

  void fail(const std::string &message);
  void note(const std::string &message);
  std::string describe(const Uop &uop) const;

  friend class CapsMonitor;

  Config cfg_;
  Config tcfg_[NUM_THREADS];
  std::shared_ptr<CapsMonitor> caps_;
  VerilatedContext *context_;
  Vgw_tb_top *top_;
  ProgramSource *source_;
  Rng rng_decode_;
  Rng rng_exec_;
  Rng rng_test_;

  uint64_t cycle_ = 0;
  uint64_t since_reset_ = 0;
  bool in_reset_ = true;
  int reset_edges_ = 0;
  uint64_t errors_ = 0;
  uint64_t next_id_ = 1;
  uint64_t last_progress_ = 0;

  ThreadState th_[NUM_THREADS];
  std::unordered_map<uint32_t, UopPtr> by_payload_;
  std::deque<std::pair<uint64_t, uint32_t>> dead_payloads_;
  PregState preg_[2][PREG_MAX];
  Uop *rob_owner_[ROB_ENTRIES] = {};

  std::vector<ExecPtr> inflight_;
  std::vector<ExecPtr> fills_;
  ExecPtr div_unit_;
  ExecPtr fdiv_unit_;
  bool div_busy_in_[2] = {};
  bool fdiv_busy_in_[2] = {};
  uint64_t div_issue_[2] = {NO_CYCLE, NO_CYCLE};
  uint64_t fdiv_issue_[2] = {NO_CYCLE, NO_CYCLE};
  struct StatusEvent {
    uint64_t cycle;
    int lport;
    int status;
    ExecPtr exec;
  };
  std::deque<StatusEvent> statuses_;
  std::map<uint64_t, Announce[NUM_SLOTS]> announce_;
  uint64_t slot_issue_[NUM_SLOTS];
  std::map<uint64_t, ExecPtr> bus_due_[NUM_PORTS];

  // outputs of the current cycle
  uint16_t dec_ready_[NUM_THREADS] = {};
  bool flush_valid_[NUM_THREADS] = {};
  FlushPort flush_[NUM_THREADS];
  bool trap_valid_[NUM_THREADS] = {};
  TrapPort trap_[NUM_THREADS];
  bool iss_valid_[NUM_PORTS] = {};
  Issue iss_[NUM_PORTS];
  bool cmt_valid_[COMMIT_WIDTH] = {};
  CommitPort cmt_[COMMIT_WIDTH];
  uint16_t spec_cancel_ = 0;
  uint16_t spec_clear_ = 0;
  uint8_t parked_ = 0;
  uint8_t fetch_gate_ = 0;

  // decode presented this cycle
  int presented_[NUM_THREADS] = {};
  bool force_present_ = false;
  bool first_after_reset_ = false;
  bool restart_[NUM_THREADS] = {};
  int64_t restart_cursor_[NUM_THREADS] = {};
  bool restart_junk_[NUM_THREADS] = {};
  bool stop_ = false;
  bool done_ = false;
  uint64_t drained_at_ = NO_CYCLE;

  // register block driver
  struct ApbOp {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    int kind = 0;
    int thread = 0;
    int res = 0;
  };
  void apb_read(uint32_t addr, int kind, uint32_t expect = 0, int thread = 0, int res = 0);
  void apb_write(uint32_t addr, uint32_t data);
  void apb_sample();
  void do_reset(int cycles);
  void tick();
  void snapshot_occupancy();
  void purge_dead();
  void trace_outputs();
  std::deque<ApbOp> apb_queue_;
  int apb_phase_ = 0;
  ApbOp apb_op_{};
  uint64_t apb_next_sample_ = 0;
  uint32_t level_[NUM_THREADS] = {};
  bool level_known_[NUM_THREADS] = {};
  bool final_checks_queued_ = false;
  bool final_checks_done_ = false;
  uint64_t commits_total_[NUM_THREADS] = {};
  uint64_t commits_at_[NUM_THREADS] = {};

  // statistics
  uint64_t stat_transfers_ = 0;
  uint64_t stat_mispredicts_ = 0;
  uint64_t stat_traps_ = 0;
  uint64_t stat_parks_ = 0;
  uint64_t stat_misses_ = 0;
  uint64_t stat_conflicts_ = 0;
  uint64_t stat_cancels_ = 0;
  uint64_t stat_replays_ = 0;
  uint64_t stat_stale_ = 0;
  uint64_t stat_issues_ = 0;
  uint64_t stat_resets_ = 0;
  uint64_t stat_apb_ = 0;

  // measurement
  uint64_t meas_transfers_ = 0;
  uint64_t meas_cycles_ = 0;
  struct MispredictProbe {
    int thread;
    uint64_t resolve_cycle;
    uint64_t flush_cycle;
  };
  std::vector<MispredictProbe> probes_;
  std::vector<uint64_t> latencies_;
  uint64_t window_commits_[2][NUM_THREADS] = {};
  bool target_missed_ = false;
  int cap_peak_[7] = {};
};

}  // namespace gwtb
