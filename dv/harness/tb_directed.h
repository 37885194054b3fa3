#pragma once

#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_program.h"

namespace gwtb {

constexpr uint64_t HOLD = uint64_t(1) << 60;

// what the scenario decides for one program index
struct Mark {
  bool mispredict = false;
  bool miss = false;
  bool conflict = false;
  // fill or DIV/FDIV latency after the status or issue, HOLD until released, 0 for the model's own
  uint64_t delay = 0;
  // completion report of an ALU, MUL or FPU micro-op this many cycles after its result
  uint64_t report_delay = 0;
  // only the first correct-path instance that enters the rename queue
  bool once = false;
  bool used = false;
};

// a directed run writes its own programs and steers the neighbor models through hooks of Env
class Directed : public ProgramSource {
 public:
  explicit Directed(const Config &cfg);
  ~Directed() override = default;
  void bind(Env *env) { env_ = env; }

  bool fetch(int thread, int64_t index, ProgOp &op) override;
  void reset() override {}
  uint64_t initial_reg(int thread, bool fp, int areg) override;
  uint8_t initial_mem(int thread, uint64_t offset) override;

  // hooks
  void made(Uop &uop);
  int present(int thread, int count);
  bool park(int thread, bool want);
  int load_status(const Uop &uop, int status);
  void scheduled(Exec &exec);
  void observe();
  void finish();

 protected:
  virtual void step() = 0;
  virtual void last_checks() {}
  virtual void timing(Exec &exec, const Mark &mark);
  virtual int group(int thread, int allowed) { return allowed; }

  // program
  int64_t append(int thread, ProgOp op, Mark mark = Mark());
  int64_t length(int thread) const { return int64_t(ops_[thread].size()); }
  // the wrong path after the correct-path op at index, then nothing until the flush
  void wrong_path(int thread, int64_t after, std::vector<std::pair<ProgOp, Mark>> ops);
  static ProgOp alu(int dst, int src0, int src1 = -1);
  static ProgOp branch(int src, bool ckpt = true);
  static ProgOp load(int dst, int base, bool fp = false);
  static ProgOp store(int data, int base);
  static ProgOp mul(int dst, int src0, int src1);
  static ProgOp div(int dst, int src0, int src1);
  static ProgOp fpu(int dst, int src0, int src1);
  static ProgOp fdiv(int dst, int src0, int src1);
  void stream(int thread, int count, const int *weights);
  Mark *mark(const Uop &uop);
  static bool takes_ckpt(const Uop &uop);
  void fixed_levels(uint32_t level);
  uint32_t cap(int t, int res) const;

  // view of the engine and the reference
  uint64_t now() const;
  uint64_t since_reset() const;
  ThreadState &thread(int t) const;
  bool flushed(int t) const;
  const FlushPort &flush_port(int t) const;
  bool trapped(int t) const;
  const TrapPort &trap_port(int t) const;
  int commits_of(int t) const;
  const Uop *first_commit(int t) const;
  bool commit_valid(int c) const;
  const CommitPort &commit(int c) const;
  bool parked(int t) const;
  bool issued_on(int port, int *thread_out = nullptr) const;
  std::vector<std::pair<int, Issue>> issues() const;
  std::vector<ExecPtr> cancelled_now() const;
  uint16_t spec_cancel() const;
  UopPtr uop_by_ftag(int t, uint16_t ftag) const;
  void release(uint64_t uop_id, uint64_t at);
  const Uop *live_op(int t, int64_t index) const;
  void release_op(int t, int64_t index, uint64_t at);
  static int never_committed(const std::vector<UopPtr> &list);
  bool unit_holds(uint64_t uop_id) const;
  const Uop *head_before(int t) const { return head_before_[t].get(); }
  uint32_t level_out(int t) const;

  // rename group tracking
  bool renamed(const Uop &uop) const { return r1_.count(uop.id) != 0; }
  uint64_t r1_cycle(const Uop &uop) const;
  int r1_slots(int t) const { return r1_now_[t]; }
  const std::vector<UopPtr> &r1_group(int t) const { return r1_list_[t]; }
  int r1_total() const;
  int r1_ckpt_slots() const { return r1_ckpt_now_; }
  int queued(int t) const;
  const Uop *queue_head(int t) const;
  int ckpt_held(int t) const;
  int held(int t, int res, bool upper) const;
  bool lost_slot(int t) const;

  // register block
  void write_reg(uint32_t addr, uint32_t data);
  void expect_reg(uint32_t addr, uint32_t value);
  void check_occupancy(int t);
  bool apb_idle() const;

  void fail(const std::string &message);
  std::string describe(const Uop &uop) const;
  void note(const std::string &message);
  void need(bool covered, const std::string &what);

  Config cfg_;
  Env *env_ = nullptr;
  Rng rng_;
  int64_t gate_[NUM_THREADS];
  int64_t limit_[NUM_THREADS];
  bool park_req_[NUM_THREADS] = {};
  bool check_park_rename_ = false;
  bool started_ = false;
  uint64_t park_rise_[NUM_THREADS] = {};
  std::array<uint32_t, NUM_THREADS> level_ = filled(uint32_t(40));
  std::array<int64_t, NUM_THREADS> last_commit_index_ = filled(int64_t(-1));
  uint64_t last_commit_cycle_[NUM_THREADS] = {};
  int resumed_[3] = {};

 private:
  void track_r1();
  void track_commits();
  void check_ckpt_indices();
  void check_ckpt_resume();
  void follow_script(Uop &uop);

  std::map<uint64_t, Mark> uop_marks_;
  std::map<int64_t, std::vector<std::pair<ProgOp, Mark>>> scripts_[NUM_THREADS];
  const std::vector<std::pair<ProgOp, Mark>> *script_[NUM_THREADS] = {};
  size_t script_pos_[NUM_THREADS] = {};
  std::set<uint64_t> withheld_;
  std::map<uint16_t, uint32_t> ftag_payload_[NUM_THREADS];
  std::map<uint64_t, Exec *> held_exec_;
  int queued_[NUM_THREADS] = {};
  std::vector<UopPtr> r1_list_[NUM_THREADS];
  UopPtr head_before_[NUM_THREADS];
  std::vector<UopPtr> holders_;
  std::vector<UopPtr> mispredict_hold_;
  bool pool_full_ = false;
  bool waiting_[NUM_THREADS] = {};
  bool flush_freed_[NUM_THREADS] = {};
  bool flush_full_[NUM_THREADS] = {};

  std::vector<ProgOp> ops_[NUM_THREADS];
  std::map<int64_t, Mark> marks_[NUM_THREADS];
  ProgramState state_[NUM_THREADS];
  std::map<uint64_t, uint64_t> r1_;
  int r1_now_[NUM_THREADS] = {};
  int r1_ckpt_now_ = 0;
  int r1_int_ = 0;
  int r1_fp_ = 0;
  int r1_bank_[ROB_BANKS] = {};
};

bool configure_directed(Config &cfg);
std::unique_ptr<Directed> make_directed(const Config &cfg);

}  // namespace gwtb
