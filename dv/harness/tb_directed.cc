#include "tb_directed.h"

#include <algorithm>
#include <climits>
#include <cstdio>

#include "Vgw_tb_top.h"
#include "gw_regs.h"
#include "tb_program.h"

namespace gwtb {

namespace {

// APB_EXPECT and APB_OCC of the register block driver in tb_run.cc
constexpr int APB_KIND_EXPECT = 1;
constexpr int APB_KIND_OCC = 3;

enum Res { RES_INT, RES_FP, RES_ROB, RES_SCHED, RES_LQ, RES_SQ, RES_CKPT, NUM_RES };
const int res_size[NUM_RES] = {131, 64, 192, 64, 64, 48, 16};
const uint32_t ratio[NUM_RES] = {8, 4, 12, 4, 4, 3, 1};

uint32_t cap_of(uint32_t level, int res) {
  return std::max<uint32_t>(1, std::min<uint32_t>(level * ratio[res] / 8, res_size[res]));
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

AReg int_reg(int areg) { return AReg{true, false, uint8_t(areg)}; }
AReg fp_reg(int areg) { return AReg{true, true, uint8_t(areg)}; }

}  // namespace

Directed::Directed(const Config &cfg) : cfg_(cfg), rng_(mix64(cfg.seed * 11 + 5)) {
  for (int t = 0; t < NUM_THREADS; t++) {
    gate_[t] = INT64_MAX;
    limit_[t] = INT64_MAX;
    state_[t].reset(t);
  }
}

uint64_t Directed::initial_reg(int thread, bool fp, int areg) { return initial_reg_value(thread, fp, areg); }
uint8_t Directed::initial_mem(int thread, uint64_t offset) { return initial_mem_byte(thread, offset); }

// program

int64_t Directed::append(int thread, ProgOp op, Mark mark) {
  op.index = length(thread);
  op.imm = mix64(uint64_t(thread) << 32 ^ uint64_t(op.index));
  if ((op.dec_exc || op.exec_exc) && op.cause == 0) op.cause = uint8_t(1 + op.index % 15);
  state_[thread].evaluate(thread, op);
  ops_[thread].push_back(op);
  if (mark.mispredict || mark.miss || mark.conflict || mark.delay || mark.report_delay) marks_[thread][op.index] = mark;
  return op.index;
}

ProgOp Directed::alu(int dst, int src0, int src1) {
  ProgOp op;
  op.cls = ALU;
  op.src[0] = int_reg(src0);
  if (src1 >= 0) op.src[1] = int_reg(src1);
  op.dst = int_reg(dst);
  return op;
}

ProgOp Directed::branch(int src, bool ckpt) {
  ProgOp op;
  op.cls = BRANCH;
  op.src[0] = int_reg(src);
  op.src[1] = int_reg(1);
  op.ckpt = ckpt;
  return op;
}

ProgOp Directed::load(int dst, int base, bool fp) {
  ProgOp op;
  op.cls = LOAD;
  op.src[0] = int_reg(base);
  op.dst = fp ? fp_reg(dst) : int_reg(dst);
  return op;
}

ProgOp Directed::store(int data, int base) {
  ProgOp op;
  op.cls = STORE;
  op.src[0] = int_reg(base);
  op.src[1] = int_reg(data);
  return op;
}

ProgOp Directed::mul(int dst, int src0, int src1) {
  ProgOp op = alu(dst, src0, src1);
  op.cls = MUL;
  return op;
}

ProgOp Directed::div(int dst, int src0, int src1) {
  ProgOp op = alu(dst, src0, src1);
  op.cls = DIV;
  return op;
}

ProgOp Directed::fpu(int dst, int src0, int src1) {
  ProgOp op;
  op.cls = FPU;
  op.src[0] = fp_reg(src0);
  op.src[1] = fp_reg(src1);
  op.dst = fp_reg(dst);
  return op;
}

ProgOp Directed::fdiv(int dst, int src0, int src1) {
  ProgOp op = fpu(dst, src0, src1);
  op.cls = FDIV;
  return op;
}

// random micro-ops of the given class weights, without exceptions
void Directed::stream(int thread, int count, const int *weights) {
  Config local = cfg_;
  std::copy(weights, weights + 8, local.weight);
  local.p_dec_exc = 0;
  local.p_exec_exc = 0;
  local.p_junk_exc = 0;
  for (int i = 0; i < count; i++) {
    ProgOp op;
    random_op(rng_, local, op, false);
    op.dec_exc = op.exec_exc = false;
    op.cause = 0;
    append(thread, op);
  }
}

void Directed::wrong_path(int thread, int64_t after, std::vector<std::pair<ProgOp, Mark>> ops) {
  scripts_[thread][after] = std::move(ops);
}

bool Directed::fetch(int thread, int64_t index, ProgOp &op) {
  if (index < 0 || index >= length(thread) || index >= limit_[thread]) return false;
  op = ops_[thread][index];
  return true;
}

Mark *Directed::mark(const Uop &uop) {
  auto found = uop_marks_.find(uop.id);
  return found == uop_marks_.end() ? nullptr : &found->second;
}

// hooks

void Directed::made(Uop &uop) {
  ftag_payload_[uop.thread][uop.ftag] = uop.payload;
  if (uop.wrong) {
    uop.mispredict = false;
    follow_script(uop);
    return;
  }
  auto script = scripts_[uop.thread].find(uop.op.index);
  script_[uop.thread] = script == scripts_[uop.thread].end() ? nullptr : &script->second;
  script_pos_[uop.thread] = 0;
  auto found = marks_[uop.thread].find(uop.op.index);
  if (found == marks_[uop.thread].end()) {
    uop.mispredict = false;
    return;
  }
  Mark &m = found->second;
  if (m.once && m.used) {
    uop.mispredict = false;
    return;
  }
  uop.mispredict = m.mispredict && uop.op.ckpt && !uop.op.dec_exc;
  uop_marks_[uop.id] = m;
}

// a scripted wrong path replaces the decode model's random one
void Directed::follow_script(Uop &uop) {
  const auto *script = script_[uop.thread];
  if (!script) return;
  size_t &pos = script_pos_[uop.thread];
  if (pos == script->size()) {
    withheld_.insert(uop.id);
    return;
  }
  ProgOp op = script->at(pos).first;
  const Mark &m = script->at(pos).second;
  pos++;
  op.index = -1;
  op.check_src = false;
  op.imm = uop.op.imm;
  uop.op = op;
  if (m.miss || m.conflict || m.delay || m.report_delay) uop_marks_[uop.id] = m;
}

int Directed::present(int thread, int count) {
  const ThreadState &th = env_->th_[thread];
  int allowed = 0;
  while (allowed < count) {
    const Uop &uop = *th.pending[allowed];
    if (!uop.wrong && uop.op.index >= gate_[thread]) break;
    if (uop.wrong && withheld_.count(uop.id)) break;
    allowed++;
  }
  return group(thread, allowed);
}

bool Directed::park(int thread, bool want) {
  if ((cfg_.park_from_start >> thread) & 1) return want;
  bool request = park_req_[thread];
  bool before = env_->th_[thread].park;
  if (request && !before) park_rise_[thread] = now();
  if (before && check_park_rename_ && r1_now_[thread]) {
    fail("t" + std::to_string(thread) + " renames " + std::to_string(r1_now_[thread]) +
         " in a cycle after one in which its i_park was high");
  }
  return request;
}

int Directed::load_status(const Uop &uop, int status) {
  const Mark *m = mark(uop);
  if (!m || uop.issues > 1) return LSU_HIT;
  if (m->miss) return LSU_MISS;
  if (m->conflict) return LSU_CONFLICT;
  return LSU_HIT;
}

void Directed::scheduled(Exec &exec) {
  const Mark *m = mark(*exec.uop);
  if (exec.kind == EX_FIXED && m) exec.report_delay = m->report_delay;
  bool fill = exec.kind == EX_LOAD && exec.status == LSU_MISS && exec.slot >= 0;
  bool unit = exec.kind == EX_DIV || exec.kind == EX_FDIV;
  if (!fill && !unit) return;
  timing(exec, m ? *m : Mark());
}

void Directed::timing(Exec &exec, const Mark &mark) {
  if (mark.delay == HOLD) {
    exec.due = HOLD;
    held_exec_[exec.uop->id] = &exec;
  } else if (mark.delay) {
    exec.due = env_->cycle_ + mark.delay;
  }
}

void Directed::release(uint64_t uop_id, uint64_t at) {
  auto found = held_exec_.find(uop_id);
  if (found == held_exec_.end()) return;
  Exec *exec = found->second;
  held_exec_.erase(found);
  auto live = [&](const std::vector<ExecPtr> &list) {
    for (auto &e : list) {
      if (e.get() == exec) return true;
    }
    return false;
  };
  bool present = live(env_->fills_) || live(env_->inflight_) || env_->div_unit_.get() == exec ||
                 env_->fdiv_unit_.get() == exec;
  if (present) exec->due = at;
}

// the live correct-path instance of a program index
const Uop *Directed::live_op(int t, int64_t index) const {
  for (auto &uop : env_->th_[t].live) {
    if (!uop->wrong && uop->op.index == index) return uop.get();
  }
  return nullptr;
}

void Directed::release_op(int t, int64_t index, uint64_t at) {
  if (const Uop *uop = live_op(t, index)) release(uop->id, at);
}

int Directed::never_committed(const std::vector<UopPtr> &list) {
  int count = 0;
  for (auto &uop : list) count += uop->commit_cycle == NO_CYCLE;
  return count;
}

bool Directed::unit_holds(uint64_t uop_id) const { return held_exec_.count(uop_id) != 0; }

// the o_level field of thread t, nine bits per thread
uint32_t Directed::level_out(int t) const {
  return uint32_t(uint64_t(env_->top_->o_level) >> (9 * t)) & GW_LEVEL_MASK;
}

// view

uint64_t Directed::now() const { return env_->cycle_; }
uint64_t Directed::since_reset() const { return env_->since_reset_; }
ThreadState &Directed::thread(int t) const { return env_->th_[t]; }
bool Directed::flushed(int t) const { return env_->flush_valid_[t]; }
const FlushPort &Directed::flush_port(int t) const { return env_->flush_[t]; }
bool Directed::trapped(int t) const { return env_->trap_valid_[t]; }
const TrapPort &Directed::trap_port(int t) const { return env_->trap_[t]; }
bool Directed::parked(int t) const { return (env_->parked_ >> t) & 1; }
uint16_t Directed::spec_cancel() const { return env_->spec_cancel_; }

int Directed::commits_of(int t) const {
  int count = 0;
  for (int c = 0; c < COMMIT_WIDTH; c++) count += env_->cmt_valid_[c] && env_->cmt_[c].thread == t;
  return count;
}

// the oldest micro-op of t on the commit port, which takes a thread's commits in slot order
const Uop *Directed::first_commit(int t) const {
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    if (env_->cmt_valid_[c] && env_->cmt_[c].thread == t) return uop_by_ftag(t, env_->cmt_[c].ftag).get();
  }
  return nullptr;
}

bool Directed::commit_valid(int c) const { return env_->cmt_valid_[c]; }
const CommitPort &Directed::commit(int c) const { return env_->cmt_[c]; }

bool Directed::issued_on(int port, int *thread_out) const {
  if (!env_->iss_valid_[port]) return false;
  if (thread_out) *thread_out = env_->iss_[port].thread;
  return true;
}

std::vector<std::pair<int, Issue>> Directed::issues() const {
  std::vector<std::pair<int, Issue>> list;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (env_->iss_valid_[p]) list.emplace_back(p, env_->iss_[p]);
  }
  return list;
}

std::vector<ExecPtr> Directed::cancelled_now() const {
  std::vector<ExecPtr> list;
  auto scan = [&](const std::vector<ExecPtr> &execs) {
    for (auto &e : execs) {
      if (e->cancelled && e->drop_cycle == env_->cycle_) list.push_back(e);
    }
  };
  scan(env_->inflight_);
  scan(env_->fills_);
  return list;
}

UopPtr Directed::uop_by_ftag(int t, uint16_t ftag) const {
  auto live = env_->th_[t].by_ftag.find(ftag);
  if (live != env_->th_[t].by_ftag.end()) return live->second;
  auto seen = ftag_payload_[t].find(ftag);
  if (seen == ftag_payload_[t].end()) return nullptr;
  auto found = env_->by_payload_.find(seen->second);
  return found == env_->by_payload_.end() ? nullptr : found->second;
}

uint64_t Directed::r1_cycle(const Uop &uop) const {
  auto found = r1_.find(uop.id);
  return found == r1_.end() ? NO_CYCLE : found->second;
}

int Directed::r1_total() const {
  int total = 0;
  for (int t = 0; t < NUM_THREADS; t++) total += r1_now_[t];
  return total;
}

int Directed::queued(int t) const { return queued_[t]; }

const Uop *Directed::queue_head(int t) const {
  for (auto &uop : env_->th_[t].live) {
    if (!renamed(*uop) && uop->transfer_cycle < now()) return uop.get();
  }
  return nullptr;
}

bool Directed::takes_ckpt(const Uop &uop) { return uop.op.ckpt && !uop.op.dec_exc; }

int Directed::ckpt_held(int t) const {
  int count = 0;
  for (auto &uop : env_->th_[t].live) count += renamed(*uop) && takes_ckpt(*uop) && !uop->resolved;
  return count;
}

// occupancy from the rename group, without this cycle's group; upper adds this cycle's commits
int Directed::held(int t, int res, bool upper) const {
  int count = 0;
  for (auto &uop : env_->th_[t].live) {
    if (!renamed(*uop) || r1_cycle(*uop) == now()) continue;
    const ProgOp &op = uop->op;
    bool exc = op.dec_exc;
    switch (res) {
      case RES_INT: count += !exc && has_dst(op.dst) && !op.dst.fp; break;
      case RES_FP: count += !exc && has_dst(op.dst) && op.dst.fp; break;
      case RES_ROB: count++; break;
      case RES_LQ: count += !exc && op.cls == LOAD; break;
      case RES_CKPT: count += takes_ckpt(*uop) && !uop->resolved; break;
      case RES_SCHED: count += upper && !exc && uop->complete_cycle == NO_CYCLE; break;
      default: break;
    }
  }
  if (res == RES_SQ) {
    for (auto &store : env_->th_[t].sq) count += renamed(*store) && r1_cycle(*store) != now();
  }
  if (upper) {
    for (int c = 0; c < COMMIT_WIDTH; c++) {
      if (!env_->cmt_valid_[c] || env_->cmt_[c].thread != t) continue;
      const CommitPort &cp = env_->cmt_[c];
      switch (res) {
        case RES_INT: count += cp.dst_valid && !cp.dst_fp; break;
        case RES_FP: count += cp.dst_valid && cp.dst_fp; break;
        case RES_ROB: count++; break;
        case RES_LQ: count += cp.is_load; break;
        default: break;
      }
    }
  }
  return count;
}

// t took fewer slots than it had queued, though its next micro-op fits every cap and pool with a margin
bool Directed::lost_slot(int t) const {
  int took = r1_now_[t];
  if (took >= std::min(queued_[t], RENAME_WIDTH) || r1_total() >= RENAME_WIDTH) return false;
  int threads = 0;
  for (int u = 0; u < NUM_THREADS; u++) threads += r1_now_[u] > 0;
  if (took == 0 && threads >= 2) return false;

  const Uop *next = nullptr;
  int position = 0;
  for (auto &uop : env_->th_[t].live) {
    if ((renamed(*uop) && r1_cycle(*uop) != now()) || uop->transfer_cycle >= now()) continue;
    if (position++ == took) {
      next = uop.get();
      break;
    }
  }
  if (!next || !env_->th_[t].seq_known) return false;
  const ProgOp &op = next->op;
  bool exc = op.dec_exc;
  bool int_dst = !exc && has_dst(op.dst) && !op.dst.fp;
  bool fp_dst = !exc && has_dst(op.dst) && op.dst.fp;

  // caps, with this cycle's commits still counted
  int unparked = 0;
  for (int u = 0; u < NUM_THREADS; u++) unparked += !thread(u).park_prev;
  int share[NUM_RES] = {};
  for (auto &uop : r1_list_[t]) {
    const ProgOp &mine = uop->op;
    bool mine_exc = mine.dec_exc;
    share[RES_INT] += !mine_exc && has_dst(mine.dst) && !mine.dst.fp;
    share[RES_FP] += !mine_exc && has_dst(mine.dst) && mine.dst.fp;
    share[RES_LQ] += !mine_exc && mine.cls == LOAD;
    share[RES_SQ] += !mine_exc && mine.cls == STORE;
    share[RES_CKPT] += takes_ckpt(*uop);
  }
  share[RES_ROB] = share[RES_SCHED] = took + 1;
  share[RES_INT] += int_dst;
  share[RES_FP] += fp_dst;
  share[RES_LQ] += !exc && op.cls == LOAD;
  share[RES_SQ] += !exc && op.cls == STORE;
  share[RES_CKPT] += takes_ckpt(*next);
  for (int r = 0; r < NUM_RES && unparked > 1; r++) {
    if (held(t, r, true) + share[r] > int(cap(t, r))) return false;
  }

  // shared pools: two free registers in every bank of the file, and margins for what the ports do not show
  auto banks_free = [&](bool fp) {
    const uint32_t *free = fp ? gwtb::words(env_->top_->o_fp_free) : gwtb::words(env_->top_->o_int_free);
    int per_bank[4] = {};
    for (int p = 1; p < (fp ? FP_PREGS : INT_PREGS); p++) per_bank[p % 4] += int(get_bits(free, p, 1));
    return *std::min_element(per_bank, per_bank + 4) >= 2;
  };
  if (int_dst && (r1_int_ + 1 > RENAME_WIDTH || !banks_free(false))) return false;
  if (fp_dst && (r1_fp_ + 1 > RENAME_WIDTH || !banks_free(true))) return false;
  int total[NUM_RES] = {};
  for (int u = 0; u < NUM_THREADS; u++) {
    for (int r = 0; r < NUM_RES; r++) total[r] += held(u, r, true);
  }
  int group = r1_total();
  if (takes_ckpt(*next) && (total[RES_CKPT] + r1_ckpt_now_ + 2 > res_size[RES_CKPT] || r1_ckpt_now_ + 1 > 2)) {
    return false;
  }
  int bank = env_->expected_seq(*next) % ROB_BANKS;
  if (r1_bank_[bank] + 1 > 2 || total[RES_ROB] + group + 8 > res_size[RES_ROB]) return false;
  return total[RES_SCHED] + group + 2 <= res_size[RES_SCHED] && total[RES_LQ] + group + 1 <= res_size[RES_LQ] &&
         total[RES_SQ] + group + 1 <= res_size[RES_SQ];
}

// register block

void Directed::write_reg(uint32_t addr, uint32_t data) { env_->apb_write(addr, data); }
void Directed::expect_reg(uint32_t addr, uint32_t value) { env_->apb_read(addr, APB_KIND_EXPECT, value); }

void Directed::check_occupancy(int t) {
  for (int r = 0; r < NUM_RES; r++) env_->apb_read(GW_THREAD_BASE(t) + 4 + 4 * r, APB_KIND_OCC, 0, t, r);
}

bool Directed::apb_idle() const { return env_->apb_queue_.empty() && env_->apb_phase_ == 0; }

void Directed::fail(const std::string &message) { env_->fail(cfg_.test + ": " + message); }
std::string Directed::describe(const Uop &uop) const { return env_->describe(uop); }
void Directed::note(const std::string &message) { env_->note(message); }

void Directed::need(bool covered, const std::string &what) {
  if (!covered) fail("not reached: " + what);
}

void Directed::fixed_levels(uint32_t level) {
  write_reg(GW_EPOCH, 0);
  write_reg(GW_CTRL, (GW_CTRL_RESET & ~(GW_CTRL_MODE_MASK | GW_CTRL_MISS_HOLD_EN)) | GW_CTRL_MODE_FIXED);
  for (int t = 0; t < NUM_THREADS; t++) write_reg(GW_FIXED_LEVEL(t), level);
  for (int t = 0; t < NUM_THREADS; t++) level_[t] = level;
}

uint32_t Directed::cap(int t, int res) const { return cap_of(level_[t], res); }

// every cycle, after the reference has taken the cycle's outputs

void Directed::track_r1() {
  // a mark is spent by the first instance that enters the rename queue, not by one dropped before it
  for (int t = 0; t < NUM_THREADS; t++) {
    for (auto &uop : env_->th_[t].live) {
      if (uop->transfer_cycle + 1 != now() || uop->wrong || !uop_marks_.count(uop->id)) continue;
      marks_[t][uop->op.index].used = true;
    }
  }
  for (int t = 0; t < NUM_THREADS; t++) {
    r1_now_[t] = 0;
    r1_list_[t].clear();
    queued_[t] = 0;
    head_before_[t] = nullptr;
    for (auto &uop : env_->th_[t].live) {
      if (renamed(*uop) || uop->transfer_cycle >= now()) continue;
      if (!queued_[t]) head_before_[t] = uop;
      queued_[t]++;
    }
  }
  r1_ckpt_now_ = 0;
  r1_int_ = 0;
  r1_fp_ = 0;
  std::fill(std::begin(r1_bank_), std::end(r1_bank_), 0);
  const uint32_t *slot_words = gwtb::words(env_->top_->o_r1_slot);
  for (int s = 0; s < RENAME_WIDTH; s++) {
    R1Slot slot = unpack_r1_slot(slot_words, s);
    if (!slot.valid) continue;
    r1_int_ += slot.int_dst;
    r1_fp_ += slot.fp_dst;
    r1_bank_[slot.rob % ROB_BANKS]++;
    auto found = env_->th_[slot.thread].by_ftag.find(slot.ftag);
    if (found == env_->th_[slot.thread].by_ftag.end()) {
      if (!flushed(slot.thread)) {
        fail("R1 slot " + std::to_string(s) + " names ftag " + hex(slot.ftag) + " of t" +
             std::to_string(slot.thread) + ", which is no queued micro-op");
      }
      continue;
    }
    const Uop &uop = *found->second;
    r1_list_[slot.thread].push_back(found->second);
    if (renamed(uop)) {
      fail(env_->describe(uop) + " is in R1 again, first in cycle " + std::to_string(r1_cycle(uop)));
      continue;
    }
    if (uop.transfer_cycle >= now()) fail(env_->describe(uop) + " is in R1 in its transfer cycle");
    r1_[uop.id] = now();
    r1_now_[slot.thread]++;
    r1_ckpt_now_ += takes_ckpt(uop);
  }
  if (cfg_.verbose) {
    std::printf("  r1");
    for (int t = 0; t < NUM_THREADS; t++) {
      if (r1_now_[t] || queued_[t]) std::printf(" t%d %d of %d", t, r1_now_[t], queued_[t]);
    }
    std::printf("\n");
  }
}

void Directed::check_ckpt_indices() {
  uint32_t used = 0;
  for (int t = 0; t < NUM_THREADS; t++) {
    for (auto &uop : env_->th_[t].live) {
      if (!takes_ckpt(*uop) || uop->resolved || uop->ckpt_index < 0) continue;
      if (uop->ckpt_index >= 16) {
        fail(env_->describe(*uop) + " issued with checkpoint " + std::to_string(uop->ckpt_index));
      } else if ((used >> uop->ckpt_index) & 1) {
        fail(env_->describe(*uop) + " holds checkpoint " + std::to_string(uop->ckpt_index) +
             ", which another live branch holds");
      }
      used |= 1u << (uop->ckpt_index & 15);
    }
  }
}

void Directed::track_commits() {
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    if (!env_->cmt_valid_[c]) continue;
    int t = env_->cmt_[c].thread;
    UopPtr uop = uop_by_ftag(t, env_->cmt_[c].ftag);
    if (!uop) continue;
    last_commit_index_[t] = uop->op.index;
    last_commit_cycle_[t] = now();
  }
}

// a checkpoint freed at the end of the previous cycle, with all of them held, goes to a waiting branch now
void Directed::check_ckpt_resume() {
  static const char *way[3] = {"resolution", "restore", "full flush"};
  int freed_by = -1;
  for (auto &uop : holders_) {
    if (uop->resolved && !uop->mispredict && uop->kill_cycle == NO_CYCLE) freed_by = 0;
  }
  bool flush_freed[NUM_THREADS] = {};
  for (int t = 0; t < NUM_THREADS; t++) {
    if (flush_freed_[t]) freed_by = flush_full_[t] ? 2 : 1;
    flush_freed[t] = flush_freed_[t];
  }
  if (pool_full_ && freed_by >= 0) {
    int unparked = 0;
    for (int t = 0; t < NUM_THREADS; t++) unparked += !thread(t).park_prev;
    bool waiter = false;
    for (int t = 0; t < NUM_THREADS; t++) {
      if (!waiting_[t] || flush_freed[t] || flushed(t) || thread(t).park_prev) continue;
      if (unparked > 1 && ckpt_held(t) >= int(cap(t, RES_CKPT))) continue;
      if (head_before_[t] && takes_ckpt(*head_before_[t])) waiter = true;
    }
    if (waiter) {
      if (r1_ckpt_now_ == 0) {
        fail(std::string("every checkpoint was held and one was freed by a ") + way[freed_by] +
             " in the previous cycle, and no waiting branch renames in this one");
      } else {
        resumed_[freed_by]++;
      }
    }
  }

  // the state at the end of this cycle, before its frees
  for (auto &uop : holders_) {
    if (uop->resolved && uop->mispredict && uop->alive()) mispredict_hold_.push_back(uop);
  }
  int held_end = 0;
  for (int t = 0; t < NUM_THREADS; t++) {
    flush_freed_[t] = false;
    flush_full_[t] = false;
  }
  auto freed = [&](const UopPtr &uop) {
    held_end++;
    flush_freed_[uop->thread] = true;
    flush_full_[uop->thread] = flush_port(uop->thread).kind != FLUSH_MISPREDICT;
  };
  for (auto &uop : holders_) {
    if (uop->kill_cycle == now()) freed(uop);
  }
  std::vector<UopPtr> still;
  for (auto &uop : mispredict_hold_) {
    if (uop->kill_cycle == now() || (flushed(uop->thread) && uop->alive())) {
      freed(uop);
    } else if (uop->alive()) {
      still.push_back(uop);
    }
  }
  mispredict_hold_.swap(still);
  holders_.clear();
  for (int t = 0; t < NUM_THREADS; t++) {
    for (auto &uop : thread(t).live) {
      if (renamed(*uop) && takes_ckpt(*uop) && !uop->resolved) holders_.push_back(uop);
    }
    waiting_[t] = head_before_[t] && takes_ckpt(*head_before_[t]) && r1_now_[t] == 0;
  }
  held_end += int(holders_.size() + mispredict_hold_.size());
  pool_full_ = held_end >= 16;
}

void Directed::observe() {
  // held missed loads would put their thread under the miss caps, which no directed test is about
  if (!started_) {
    write_reg(GW_CTRL, GW_CTRL_RESET & ~GW_CTRL_MISS_HOLD_EN);
    started_ = true;
  }
  track_r1();
  track_commits();
  check_ckpt_indices();
  check_ckpt_resume();
  step();
}

void Directed::finish() {
  if (env_->stop_ && env_->errors_) return;
  last_checks();
}

// scenarios

namespace {

// ALU, BRANCH, MUL, DIV, LOAD, STORE, FPU, FDIV
const int MIX[8] = {50, 0, 5, 0, 25, 5, 15, 0};
const int MIX_BRANCH[8] = {45, 5, 5, 0, 25, 5, 15, 0};
const int P2_P5[8] = {10, 0, 45, 0, 0, 0, 45, 0};

ProgOp with_exc(ProgOp op) {
  op.exec_exc = true;
  return op;
}

Mark held_miss() {
  Mark m;
  m.miss = true;
  m.delay = HOLD;
  m.once = true;
  return m;
}

Mark held_unit() {
  Mark m;
  m.delay = HOLD;
  m.once = true;
  return m;
}

Mark wrong_branch() {
  Mark m;
  m.mispredict = true;
  m.once = true;
  return m;
}

}  // namespace

// lone thread, groups of four branches, one of them mispredicted
class BranchGroups : public Directed {
 public:
  explicit BranchGroups(const Config &cfg) : Directed(cfg) {
    for (int g = 0; g < 1000; g++) {
      int wrong = rng_.chance(0.5) ? rng_.range(0, 3) : -1;
      for (int s = 0; s < 4; s++) {
        ProgOp op = branch(1 + rng_.range(0, 7));
        if (rng_.chance(0.2)) op.dst = AReg{true, false, uint8_t(8 + rng_.range(0, 7))};
        Mark m;
        m.mispredict = s == wrong;
        append(0, op, m);
      }
    }
  }

 protected:
  // a group after a restart ends at the next group boundary, so every later group is aligned
  int group(int t, int allowed) override {
    const ThreadState &th = thread(t);
    if (allowed == 0 || th.pending.front()->wrong) return allowed;
    return std::min<int>(allowed, 4 - int(th.pending.front()->op.index % 4));
  }

  void step() override {
    if (r1_slots(0) == 4 && r1_ckpt_slots() == 4) full_groups_++;
    if (r1_ckpt_slots() > 0) ckpt_cycles_++;
    if (flushed(0) && flush_port(0).kind == FLUSH_MISPREDICT) {
      UopPtr branch_uop = uop_by_ftag(0, flush_port(0).ftag);
      if (branch_uop && !branch_uop->wrong) by_slot_[branch_uop->op.index % 4]++;
    }
  }

  void last_checks() override {
    std::printf("branch groups: mispredicts by slot %d %d %d %d, R1 groups of four branches %d\n", by_slot_[0],
                by_slot_[1], by_slot_[2], by_slot_[3], full_groups_);
    for (int s = 0; s < 4; s++) need(by_slot_[s] >= 20, "20 mispredicts on slot " + std::to_string(s));
  }

 private:
  int by_slot_[4] = {};
  int full_groups_ = 0;
  int ckpt_cycles_ = 0;
};

// a mispredict of A meets a commit of A and a trap of B, while C and D rename
class Meet : public Directed {
 public:
  static constexpr int A = 0, B = 1, C = 2, D = 3, ROUNDS = 40, SIZE = 4;

  explicit Meet(const Config &cfg) : Directed(cfg) {
    for (int k = 0; k < ROUNDS; k++) {
      append(A, load(6, 1), held_miss());
      append(A, div(5, 2, 3), held_unit());
      append(A, branch(5), wrong_branch());
      append(A, alu(7, 1, 2));
      append(B, alu(8, 1, 2));
      append(B, alu(9, 1, 3));
      append(B, with_exc(fdiv(5, 1, 2)), held_unit());
      append(B, alu(10, 1, 2));
    }
    stream(C, 4000, MIX);
    stream(D, 4000, MIX);
    gate_[A] = gate_[B] = 0;
  }

 protected:
  void step() override {
    check_neighbors();
    check_restart();

    bool idle = thread(A).live.empty() && thread(B).live.empty();
    if (state_ == 0 && idle && round_ < ROUNDS && ++quiet_ > 4) {
      gate_[A] = gate_[B] = SIZE * (round_ + 1);
      state_ = 1;
      quiet_ = 0;
    } else if (state_ == 1) {
      int64_t base = SIZE * round_;
      const Uop *x = live_op(A, base), *w = live_op(A, base + 1), *y = live_op(B, base + 2);
      if (x && w && y && unit_holds(x->id) && unit_holds(w->id) && unit_holds(y->id)) {
        int kx = round_ % 4, ky = (round_ / 4) % 5;
        uint64_t at = now() + 4;
        release(w->id, at);
        release(x->id, at + kx);
        release(y->id, at + ky);
        state_ = 2;
      }
    } else if (state_ == 2 && idle && thread(A).next_commit >= SIZE * (round_ + 1) &&
               thread(B).next_commit >= SIZE * (round_ + 1)) {
      round_++;
      state_ = 0;
      if (round_ == ROUNDS) {
        limit_[C] = thread(C).cursor;
        limit_[D] = thread(D).cursor;
      }
    }

    if (flushed(A) && flush_port(A).kind == FLUSH_MISPREDICT && trapped(B) && commits_of(A) > 0) meet();
  }

  void last_checks() override {
    std::printf("meet: %d cycles with all three events, %d neighbor cycles checked\n", meets_, checked_);
    need(meets_ >= 1, "a mispredict of A with a commit of A and a trap of B in one cycle");
    need(round_ == ROUNDS, "every round");
  }

 private:
  void meet() {
    meets_++;
    UopPtr branch_uop = uop_by_ftag(A, flush_port(A).ftag);
    if (!branch_uop || branch_uop->wrong || branch_uop->op.index % SIZE != 2) {
      fail("the MISPREDICT flush of A does not name the round's branch");
    } else {
      if (!flush_port(A).redirect || flush_port(A).target != branch_uop->target) {
        fail("the MISPREDICT flush of A does not redirect to the branch target");
      }
      if (last_commit_index_[A] >= branch_uop->op.index) fail("A committed past its mispredicted branch");
      restart_index_ = branch_uop->op.index + 1;
      restart_after_ = now();
    }
    UopPtr trap_uop = uop_by_ftag(B, trap_port(B).ftag);
    if (!trap_uop || trap_uop->wrong || trap_uop->op.index % SIZE != 2) {
      fail("the trap of B does not name the FDIV that raised it");
    } else {
      if (trap_port(B).cause != trap_uop->op.cause) fail("the trap of B carries the wrong cause");
      if (last_commit_index_[B] != trap_uop->op.index - 1) {
        fail("the trap of B is not precise: the last commit of B is index " + std::to_string(last_commit_index_[B]));
      }
    }
  }

  // no thread loses a slot while A or B recovers
  void check_neighbors() {
    bool recovery = flushed(A) || flushed(B);
    if (recovery) neighbor_until_ = now() + 1;
    if (now() > neighbor_until_ || round_ >= ROUNDS) return;
    checked_++;
    for (int t = 0; t < NUM_THREADS; t++) {
      if (flushed(t) || thread(t).mispredict_cycle + 1 == now() || !lost_slot(t)) continue;
      fail("t" + std::to_string(t) + " renames " + std::to_string(r1_slots(t)) + " of " + std::to_string(queued(t)) +
           " queued in a group of " + std::to_string(r1_total()) + " during a recovery of A or B, with room in " +
           "every cap and pool");
    }
  }

  void check_restart() {
    if (restart_index_ < 0) return;
    for (auto &uop : thread(A).live) {
      if (uop->transfer_cycle == NO_CYCLE || uop->transfer_cycle <= restart_after_) continue;
      if (uop->wrong || uop->op.index != restart_index_) {
        fail("A restarts at " + env_describe(*uop) + ", expected index " + std::to_string(restart_index_));
      }
      restart_index_ = -1;
      return;
    }
  }

  std::string env_describe(const Uop &uop) {
    return uop.wrong ? "a wrong-path micro-op" : "index " + std::to_string(uop.op.index);
  }

  int round_ = 0;
  int state_ = 0;
  int quiet_ = 0;
  int meets_ = 0;
  int checked_ = 0;
  uint64_t neighbor_until_ = 0;
  int64_t restart_index_ = -1;
  uint64_t restart_after_ = 0;
};

// every checkpoint held, by one thread and then four
class CheckpointsFull : public Directed {
 public:
  explicit CheckpointsFull(const Config &cfg) : Directed(cfg) {
    const int NO_BRANCH[8] = {60, 0, 5, 0, 20, 5, 10, 0};

    // one thread holds all sixteen
    load_[0][0] = append(0, load(5, 1), held_miss());
    for (int i = 0; i < 20; i++) append(0, branch(5));
    for (int i = 0; i < 8; i++) append(0, alu(10 + i, 1, 2));
    for (int t = 1; t < NUM_THREADS; t++) stream(t, 40, NO_BRANCH);
    for (int t = 0; t < NUM_THREADS; t++) first_[t] = length(t);

    // four threads hold four each, t2 and t3 partly on a wrong path that waits on a held load of its own
    const int extra[4] = {8, 3, 3, 3};
    for (int t = 0; t < NUM_THREADS; t++) {
      ProgOp head = load(5, 1);
      if (t == 3) head = with_exc(head);
      load_[1][t] = append(t, head, held_miss());
      if (t == 3) wrong_path(t, load_[1][t], held_branches(4));
      for (int i = 0; i < 4; i++) {
        int64_t index = append(t, branch(5), t == 2 && i == 0 ? wrong_branch() : Mark());
        if (t == 2 && i == 0) wrong_path(t, index, held_branches(3));
      }
      if (t) {
        for (int i = 0; i < 6; i++) append(t, alu(10 + i, 1, 2));
      }
      for (int i = 0; i < extra[t]; i++) append(t, branch(5));
      for (int i = 0; i < 4; i++) append(t, alu(20 + i, 1, 2));
    }
    for (int t = 0; t < NUM_THREADS; t++) gate_[t] = 0;
  }

 protected:
  void step() override {
    int total = 0;
    for (int t = 0; t < NUM_THREADS; t++) total += ckpt_held(t);
    if (total > 16) fail(std::to_string(total) + " checkpoints held");
    // the pool must have been full before this cycle's group
    if (total - r1_ckpt_slots() == 16) check_others();
    bool apb = apb_idle();

    switch (state_) {
      case 0:
        fixed_levels(128);
        state_ = 1;
        break;
      case 1:
        if (apb && ++wait_ > 4) {
          gate_[0] = first_[0];
          for (int t = 1; t < NUM_THREADS; t++) gate_[t] = first_[t];
          state_ = 2;
        }
        break;
      case 2:
        if (ckpt_held(0) == 16 && idle(1) && idle(2) && idle(3) && waiting(0)) {
          one_thread_full_ = true;
          expect_reg(GW_OCC_CKPT(0), 16);
          state_ = 3;
        }
        break;
      case 3:
        if (apb) {
          release_load(0, 0);
          state_ = 4;
        }
        break;
      case 4:
        if (idle(0) && idle(1) && idle(2) && idle(3)) {
          for (int t = 0; t < NUM_THREADS; t++) gate_[t] = load_[1][t] + 5;
          state_ = 5;
        }
        break;
      case 5:
        if (total == 16 && queued(0) + queued(1) + queued(2) + queued(3) == 0) {
          for (int t = 0; t < NUM_THREADS; t++) expect_reg(GW_OCC_CKPT(t), 4);
          for (int t = 0; t < NUM_THREADS; t++) gate_[t] = INT64_MAX;
          state_ = 6;
          wait_ = 0;
        }
        break;
      case 6:
      case 7:
      case 8:
      case 9:
        // free one way at a time once the pool is full again and every queue waits on a branch
        if (apb && ((total == 16 && all_wait()) || state_ == 9)) {
          if (++wait_ > 3) {
            static const int order[4] = {1, 2, 3, 0};
            release_load(1, order[state_ - 6]);
            state_++;
            wait_ = 0;
          }
        } else {
          wait_ = 0;
        }
        if (state_ == 10) break;
        if (state_ >= 8 && timeout_++ > 3000) state_ = 10;
        break;
      default:
        if (state_ == 10) {
          for (int t = 0; t < NUM_THREADS; t++) release_load(1, t);
          state_ = 11;
        }
        break;
    }
  }

  void last_checks() override {
    std::printf("checkpoints: resumed after a resolution %d, a restore %d, a full flush %d, %d cycles checked\n",
                resumed_[0], resumed_[1], resumed_[2], others_checked_);
    need(one_thread_full_, "sixteen checkpoints held by one thread with its next branch waiting");
    need(resumed_[0] >= 1, "rename after a checkpoint freed by a resolution");
    need(resumed_[1] >= 1, "rename after checkpoints freed by a restore");
    need(resumed_[2] >= 1, "rename after checkpoints freed by a full flush");
  }

 private:
  static std::vector<std::pair<ProgOp, Mark>> held_branches(int count) {
    std::vector<std::pair<ProgOp, Mark>> ops = {{load(9, 1), held_miss()}};
    for (int i = 0; i < count; i++) ops.emplace_back(branch(9), Mark());
    return ops;
  }

  // the decode model may hold micro-ops past the gate, so only transferred ones count
  bool idle(int t) const { return thread(t).live.empty(); }
  bool waiting(int t) const { return head_before(t) && takes_ckpt(*head_before(t)); }

  bool all_wait() const {
    for (int t = 0; t < NUM_THREADS; t++) {
      if (queued(t) && !waiting(t)) return false;
    }
    return true;
  }

  void release_load(int phase, int t) { release_op(t, load_[phase][t], now() + 1); }

  // with every checkpoint held, threads whose head is not a branch keep renaming
  void check_others() {
    int shares[NUM_THREADS];
    bool any_wait = false;
    for (int t = 0; t < NUM_THREADS; t++) {
      shares[t] = 0;
      if (waiting(t)) {
        any_wait = true;
        if (r1_slots(t)) fail("t" + std::to_string(t) + " renames with every checkpoint held and a branch at its head");
        continue;
      }
      // the micro-ops before the thread's next branch
      int count = 0;
      for (auto &uop : thread(t).live) {
        if (renamed(*uop) && r1_cycle(*uop) != now()) continue;
        if (uop->transfer_cycle >= now() || takes_ckpt(*uop) || count == 4) break;
        count++;
      }
      shares[t] = count;
    }
    if (!any_wait) return;
    std::sort(shares, shares + NUM_THREADS);
    int expected = std::min(4, shares[NUM_THREADS - 1] + shares[NUM_THREADS - 2]);
    int got = r1_total() - r1_ckpt_slots();
    others_checked_++;
    if (got < expected) {
      fail("with every checkpoint held, R1 takes " + std::to_string(got) + " micro-ops while threads without a " +
           "waiting branch offer " + std::to_string(expected));
    }
  }

  int64_t load_[2][NUM_THREADS] = {};
  int64_t first_[NUM_THREADS] = {};
  int state_ = 0;
  int wait_ = 0;
  int timeout_ = 0;
  int others_checked_ = 0;
  bool one_thread_full_ = false;
};

// a cap lowered below the target thread's holdings while its group is in R1
class CapLowered : public Directed {
 public:
  static constexpr int ROUNDS = 24, BRANCHES = 4, SIZE = 53;
  static constexpr uint32_t HIGH = 40, LOW = 24;
  // FIXED_LEVEL write to the caps at gw_acct: setup, access, register, cap register
  static constexpr uint64_t LANDING = 3;

  CapLowered(const Config &cfg, int target)
      : Directed(cfg), target_(target), name_("t" + std::to_string(target)),
        streams_{(target + 1) % NUM_THREADS, (target + 2) % NUM_THREADS} {
    const int NO_BRANCH[8] = {60, 0, 5, 0, 20, 5, 10, 0};
    for (int k = 0; k < ROUNDS; k++) {
      append(target_, load(5, 1), held_miss());
      for (int i = 0; i < BRANCHES; i++) append(target_, branch(5));
      for (int i = 0; i < SIZE - 1 - BRANCHES; i++) append(target_, alu(10 + i % 20, 1, 2));
    }
    for (int t : streams_) stream(t, 500 * ROUNDS, NO_BRANCH);
    gate_[target_] = 0;
  }

 protected:
  // one micro-op a cycle until the cap lands, so that the thread stays first by scheduler occupancy and
  // within the lowered scheduler cap
  int group(int t, int allowed) override { return t == target_ && state_ < 4 ? std::min(allowed, 1) : allowed; }

  void step() override {
    if (flushed(target_)) fail(name_ + " is flushed, so something it held was reclaimed");

    switch (state_) {
      case 0:
        fixed_levels(HIGH);
        state_ = 1;
        break;
      case 1:
        if (apb_idle() && ++wait_ > 4 && thread(target_).live.empty()) {
          gate_[target_] = SIZE * (round_ + 1);
          opened_ = now();
          state_ = 2;
        }
        break;
      case 2:
        if (now() >= opened_ + offset() && apb_idle()) {
          write_reg(GW_FIXED_LEVEL(target_), LOW);
          written_ = now();
          state_ = 3;
        }
        break;
      case 3:
        if (now() == written_ + LANDING - 1 && level_out(target_) != HIGH) {
          fail(name_ + " reports level " + std::to_string(level_out(target_)) + " " +
               std::to_string(LANDING - 1) + " cycles after the write, before the cap can land");
        }
        if (now() == written_ + LANDING) land();
        break;
      case 4:
        if (now() == drop_at_ + 40) release_op(target_, SIZE * round_, now() + 1);
        if (now() > drop_at_ + 40 && thread(target_).next_commit >= SIZE * (round_ + 1) &&
            thread(target_).live.empty()) {
          if (!renamed_since_) fail(name_ + " never renamed under the lowered cap");
          write_reg(GW_FIXED_LEVEL(target_), HIGH);
          level_[target_] = HIGH;
          round_++;
          state_ = round_ == ROUNDS ? 5 : 1;
          wait_ = 0;
          if (round_ == ROUNDS) {
            for (int t : streams_) limit_[t] = thread(t).cursor;
          }
        }
        break;
      default:
        break;
    }

    check_cap();
  }

  void last_checks() override {
    std::printf("caps: %s, %d rounds, the cap landed with the thread in R1 %d times, below its holdings %d times "
                "and both %d times (checkpoints %d), %d renames under the lowered cap\n",
                name_.c_str(), round_, in_r1_, over_, below_in_r1_, below_in_r1_ckpt_, resumes_);
    need(round_ == ROUNDS, "every round");
    need(in_r1_ >= 1, "a lowered cap landing in a cycle with a group of the thread in R1");
    need(over_ >= 1, "a cap lowered below the thread's holdings");
    need(below_in_r1_ >= 1, "a cap lowered below the thread's holdings in a cycle with a group of the thread in R1");
    need(resumes_ >= 1, "rename of the thread once under the lowered cap");
  }

 private:
  // write cycles 0 to 37 after the round's first micro-op is presented, five apart within each third
  int offset() const { return round_ % 8 * 5 + round_ * 3 / ROUNDS; }

  // the level reaches o_level in the cycle in which the caps reach gw_acct
  void land() {
    if (level_out(target_) != LOW) {
      fail(name_ + " reports level " + std::to_string(level_out(target_)) + " " + std::to_string(LANDING) +
           " cycles after the write of " + std::to_string(LOW));
    }
    static const int counted[] = {RES_INT, RES_FP, RES_ROB, RES_LQ, RES_SQ, RES_CKPT};
    bool grouped = r1_slots(target_) > 0;
    bool over = false;
    for (int res : counted) {
      if (held(target_, res, false) <= int(cap_of(LOW, res))) continue;
      over = true;
      if (grouped && res == RES_CKPT) below_in_r1_ckpt_++;
    }
    in_r1_ += grouped;
    over_ += over;
    below_in_r1_ += grouped && over;
    level_[target_] = LOW;
    drop_at_ = now();
    renamed_since_ = false;
    under_ = 0;
    state_ = 4;
  }

  // every group from the landing cycle on fits the lowered caps on top of what the thread holds at least
  void check_cap() {
    if (state_ != 4) return;
    static const int checked[] = {RES_INT, RES_ROB, RES_LQ, RES_CKPT};
    if (r1_slots(target_)) {
      renamed_since_ = true;
      resumes_++;
      for (int res : checked) {
        int share = 0;
        for (auto &uop : r1_group(target_)) {
          const ProgOp &op = uop->op;
          share += res == RES_ROB || (res == RES_INT && has_dst(op.dst) && !op.dst.fp) ||
                   (res == RES_LQ && op.cls == LOAD) || (res == RES_CKPT && takes_ckpt(*uop));
        }
        // the checkpoint cap stops only a checkpoint request
        if (res == RES_CKPT && share == 0) continue;
        int lower = held(target_, res, false);
        if (lower + share > int(cap(target_, res))) {
          fail(name_ + " renames " + std::to_string(share) + " with at least " + std::to_string(lower) +
               " held, above its lowered cap of " + std::to_string(cap(target_, res)));
        }
      }
      under_ = 0;
      return;
    }
    const Uop *head = queue_head(target_);
    bool fits = queued(target_) > 0 && held(target_, RES_ROB, true) + 1 <= int(cap(target_, RES_ROB)) &&
                held(target_, RES_INT, true) + 1 <= int(cap(target_, RES_INT)) &&
                held(target_, RES_SCHED, true) + 1 <= int(cap(target_, RES_SCHED)) &&
                held(target_, RES_LQ, true) <= int(cap(target_, RES_LQ)) &&
                (!head || !takes_ckpt(*head) || ckpt_held(target_) + 1 <= int(cap(target_, RES_CKPT)));
    under_ = fits ? under_ + 1 : 0;
    if (under_ > 20) {
      fail(name_ + " is under its lowered cap with micro-ops queued and has not renamed for 20 cycles");
      under_ = 0;
    }
  }

  const int target_;
  const std::string name_;
  const int streams_[2];
  int round_ = 0;
  int state_ = 0;
  int wait_ = 0;
  uint64_t opened_ = 0;
  uint64_t written_ = 0;
  uint64_t drop_at_ = 0;
  int in_r1_ = 0;
  int over_ = 0;
  int below_in_r1_ = 0;
  int below_in_r1_ckpt_ = 0;
  int resumes_ = 0;
  int under_ = 0;
  bool renamed_since_ = false;
};

// micro-ops cancelled and waiting to be issued again
class ReplayWatch {
 public:
  void update(const std::vector<ExecPtr> &cancelled) {
    for (auto &exec : cancelled) {
      const UopPtr &uop = exec->uop;
      if (uop->alive() && uop->complete_cycle == NO_CYCLE) waiting_[uop->id] = {uop, uop->issues};
    }
    for (auto it = waiting_.begin(); it != waiting_.end();) {
      const Uop &uop = *it->second.first;
      bool gone = !uop.alive() || uop.complete_cycle != NO_CYCLE || uop.issues > it->second.second;
      it = gone ? waiting_.erase(it) : std::next(it);
    }
  }
  std::vector<UopPtr> of(int t) const {
    std::vector<UopPtr> list;
    for (auto &entry : waiting_) {
      if (entry.second.first->thread == t) list.push_back(entry.second.first);
    }
    return list;
  }

 private:
  std::map<uint64_t, std::pair<UopPtr, int>> waiting_;
};

// a flush of a thread whose load dependents wait in replay
class ReplayFlush : public Directed {
 public:
  static constexpr int A = 0, B = 1, ROUNDS = 6, SIZE = 8;

  explicit ReplayFlush(const Config &cfg) : Directed(cfg) {
    // the loads and dependents sit on the branch's wrong path, or on the correct path for a park
    for (int k = 0; k < ROUNDS; k++) {
      std::vector<std::pair<ProgOp, Mark>> loads = {{load(5, 1), held_miss()}, {load(6, 2), held_miss()},
                                                    {alu(7, 5, 1), Mark()},      {alu(8, 6, 2), Mark()},
                                                    {alu(11, 5, 6), Mark()}};
      if (k % 2 == 0) {
        append(A, div(9, 1, 2), held_unit());
        wrong_path(A, append(A, branch(9), wrong_branch()), loads);
      } else {
        for (auto &entry : loads) append(A, entry.first, entry.second);
      }
      while (length(A) % SIZE) append(A, alu(12 + int(length(A) % 3), 1, 2));
    }
    // a first issue that conflicts keeps the slot bit in a dependent selected in the status cycle
    after_rounds_ = length(A);
    Mark conflict;
    conflict.conflict = true;
    conflict.once = true;
    for (int i = 0; i < 300; i++) {
      append(A, load(13 + i % 6, 1 + i % 3), i % 2 ? conflict : Mark());
      append(A, alu(20 + i % 6, 13 + i % 6, 1));
    }
    for (int i = 0; i < 1500; i++) {
      Mark m;
      m.once = true;
      if (rng_.chance(0.3)) {
        m.miss = true;
        m.delay = uint64_t(rng_.range(10, 40));
      } else if (rng_.chance(0.4)) {
        m.conflict = true;
      }
      append(B, load(5 + i % 8, 1), m);
      append(B, alu(15 + i % 8, 5 + i % 8, 2));
    }
    gate_[A] = 0;
  }

 protected:
  void step() override {
    if (flushed(A)) on_flush();
    replay_.update(cancelled_now());
    if (phase2_) {
      for (auto &entry : issues()) {
        if (entry.second.thread != A) continue;
        bits_ |= entry.second.poison;
        if (entry.second.cls == LOAD) slots_ |= 1u << (5 * (entry.first - 3) + int((since_reset() - 1) % 5));
      }
    }

    switch (state_) {
      case 0:
        if (thread(A).live.empty() && !parked(A) && ++wait_ > 4) {
          gate_[A] = SIZE * (round_ + 1);
          state_ = 1;
          wait_ = 0;
        }
        break;
      case 1:
        if (!replay_.of(A).empty() && !replay_.of(B).empty()) {
          if (round_ % 2 == 0) {
            release_op(A, SIZE * round_, now() + 1);
          } else {
            park_req_[A] = true;
          }
          state_ = 2;
        }
        break;
      case 2:
        if (park_req_[A] && parked(A) && ++wait_ > 8) {
          park_req_[A] = false;
          wait_ = 0;
        }
        if (!park_req_[A] && !parked(A) && thread(A).live.empty() && thread(A).next_commit >= SIZE * (round_ + 1)) {
          round_++;
          state_ = round_ == ROUNDS ? 3 : 0;
        }
        break;
      case 3:
        gate_[A] = INT64_MAX;
        phase2_ = true;
        state_ = 4;
        break;
      default:
        break;
    }
  }

  void last_checks() override {
    int unfinished = never_committed(must_complete_);
    if (unfinished) fail(std::to_string(unfinished) + " micro-ops of B in replay at a flush of A never committed");
    std::printf("replay: %d flushes killed %d waiting dependents of A, %zu replays of B in flight, slots of the "
                "loads of A after the flushes %03x, poison bits %03x\n",
                flushes_, killed_, must_complete_.size(), slots_, bits_);
    need(killed_mispredict_ >= 1, "a restore of A killing dependents that wait in replay");
    need(killed_park_ >= 1, "a park of A killing dependents that wait in replay");
    need(!must_complete_.empty(), "replays of B in flight at a flush of A");
    need(slots_ == (1u << NUM_SLOTS) - 1, "loads of A in every shadow slot after the flushes");
    need(bits_ == (1u << NUM_SLOTS) - 1, "dependents of A on every shadow slot after the flushes");
  }

 private:
  void on_flush() {
    flushes_++;
    int killed = 0;
    for (auto &uop : replay_.of(A)) killed += uop->kill_cycle == now();
    killed_ += killed;
    if (killed) (flush_port(A).kind == FLUSH_MISPREDICT ? killed_mispredict_ : killed_park_)++;
    for (auto &uop : replay_.of(B)) must_complete_.push_back(uop);
  }

  ReplayWatch replay_;
  std::vector<UopPtr> must_complete_;
  int64_t after_rounds_ = 0;
  int round_ = 0;
  int state_ = 0;
  int wait_ = 0;
  int flushes_ = 0;
  int killed_ = 0;
  int killed_mispredict_ = 0;
  int killed_park_ = 0;
  bool phase2_ = false;
  uint32_t slots_ = 0;
  uint32_t bits_ = 0;
};

// a parked thread gives back everything it holds
class ParkRelease : public Directed {
 public:
  explicit ParkRelease(const Config &cfg) : Directed(cfg) {
    head_ = append(0, load(5, 1), held_miss());
    for (int i = 0; i < 12; i++) append(0, alu(10 + i, 5, 1));
    for (int i = 0; i < 5; i++) append(0, branch(5));
    for (int i = 0; i < 8; i++) append(0, load(22 + i % 4, 1));
    for (int i = 0; i < 6; i++) append(0, store(2, 1));
    for (int i = 0; i < 8; i++) append(0, fpu(10 + i, 1, 2));
    for (int i = 0; i < 30; i++) append(0, alu(0, 1, 2));
    part_[0] = length(0);
    pool_load_[0] = append(0, load(5, 1), held_miss());
    for (int i = 0; i < 140; i++) append(0, alu(6 + i % 25, 1, 2));
    part_[1] = length(0);
    pool_load_[1] = append(0, load(5, 1, true), held_miss());
    for (int i = 0; i < 70; i++) append(0, fpu(1 + i % 30, 1, 2));
    part_[2] = length(0);
    for (int t = 1; t < NUM_THREADS; t++) stream(t, 1500, MIX_BRANCH);
    gate_[0] = part_[0];
  }

 protected:
  void step() override {
    if (r1_slots(0)) last_rename_ = now();
    for (int t = 1; t < NUM_THREADS && state_ < 4; t++) {
      if (flushed(t)) fail("t" + std::to_string(t) + " is flushed while only t0 parks");
    }

    switch (state_) {
      case 0:
        if (held(0, RES_ROB, false) >= 55 && now() - last_rename_ > 8) {
          for (int t = 0; t < NUM_THREADS; t++) check_occupancy(t);
          held_at_park_ = held(0, RES_ROB, false);
          park_req_[0] = true;
          state_ = 1;
        }
        break;
      case 1:
        if (flushed(0)) {
          UopPtr boundary = uop_by_ftag(0, flush_port(0).ftag);
          if (flush_port(0).kind != FLUSH_PARK || !flush_port(0).redirect || !boundary || boundary->wrong ||
              boundary->op.index != head_) {
            fail("the park flush does not restart t0 at its oldest micro-op");
          }
          for (int t = 1; t < NUM_THREADS; t++) {
            for (auto &uop : thread(t).live) others_.push_back(uop);
            check_occupancy(t);
          }
          state_ = 2;
        }
        break;
      case 2:
        if (parked(0)) {
          for (uint32_t addr = GW_OCC_INT(0); addr <= GW_OCC_CKPT(0); addr += 4) expect_reg(addr, 0);
          for (int t = 1; t < NUM_THREADS; t++) check_occupancy(t);
          released_ = true;
          state_ = 3;
        }
        break;
      case 3:
        // the others finish, park, and t0 alone fills each free list
        if (apb_idle() && thread(1).live.empty() && thread(2).live.empty() && thread(3).live.empty() &&
            thread(1).next_commit == length(1) && thread(2).next_commit == length(2) &&
            thread(3).next_commit == length(3)) {
          for (int t = 1; t < NUM_THREADS; t++) park_req_[t] = true;
          state_ = 4;
        }
        break;
      case 4:
        if (parked(1) && parked(2) && parked(3)) {
          park_req_[0] = false;
          gate_[0] = part_[1];
          state_ = 5;
        }
        break;
      case 5:
      case 7:
        if (thread(0).next_commit >= (state_ == 5 ? pool_load_[0] : pool_load_[1]) && queued(0) > 0 &&
            now() - last_rename_ > 30) {
          if (state_ == 5) {
            expect_reg(GW_OCC_INT(0), 131);
            expect_reg(GW_OCC_ROB(0), 131);
          } else {
            expect_reg(GW_OCC_FP(0), 64);
            expect_reg(GW_OCC_ROB(0), 64);
          }
          state_++;
        }
        break;
      case 6:
      case 8:
        if (apb_idle()) {
          int which = state_ == 6 ? 0 : 1;
          release_op(0, pool_load_[which], now() + 1);
          pools_checked_++;
          gate_[0] = part_[2];
          state_ = state_ == 6 ? 7 : 9;
        }
        break;
      case 9:
        if (thread(0).live.empty() && thread(0).next_commit == length(0)) {
          for (int t = 1; t < NUM_THREADS; t++) park_req_[t] = false;
          state_ = 10;
        }
        break;
      default:
        break;
    }
  }

  void last_checks() override {
    int lost = never_committed(others_);
    if (lost) fail(std::to_string(lost) + " micro-ops that other threads held at the park never committed");
    std::printf("park: t0 held %d reorder buffer entries at the park, %zu micro-ops of the others in flight, "
                "%d free lists counted\n", held_at_park_, others_.size(), pools_checked_);
    need(released_, "t0 parked after holding its full share");
    need(pools_checked_ == 2, "both free lists counted by a lone thread");
  }

 private:
  int64_t head_ = 0;
  int64_t part_[3] = {};
  int64_t pool_load_[2] = {};
  int state_ = 0;
  uint64_t last_rename_ = 0;
  int held_at_park_ = 0;
  int pools_checked_ = 0;
  bool released_ = false;
  std::vector<UopPtr> others_;
};

// a late restore while older micro-ops commit and another thread takes the freed rows
class LateRestore : public Directed {
 public:
  static constexpr int A = 0, B = 1, ROUNDS = 16, SIZE = 12;

  explicit LateRestore(const Config &cfg) : Directed(cfg) {
    for (int k = 0; k < ROUNDS; k++) {
      append(A, load(5, 1), held_miss());
      append(A, div(6, 1, 2), held_unit());
      for (int i = 0; i < 8; i++) append(A, alu(10 + i, 6, 1));
      append(A, branch(5), wrong_branch());
      append(A, alu(20, 1, 2));
    }
    stream(B, 6000, MIX);
    stream(2, 3000, MIX);
    gate_[A] = 0;
  }

 protected:
  void step() override {
    for (int c = 0; c < COMMIT_WIDTH; c++) {
      if (env_commit_thread(c) == A) freed_row_[env_commit_rob(c)] = now();
    }
    if (flushed(A) && flush_port(A).kind == FLUSH_MISPREDICT && commits_of(A) > 0) {
      meets_++;
      meet_cycles_.insert(now());
    }
    for (auto &entry : issues()) {
      const Issue &iss = entry.second;
      if (iss.thread == A) {
        freed_row_.erase(iss.rob);
        continue;
      }
      auto found = freed_row_.find(iss.rob);
      if (found == freed_row_.end()) continue;
      if (meet_cycles_.count(found->second) || meet_cycles_.count(found->second + 1)) taken_++;
      freed_row_.erase(found);
    }

    bool idle = thread(A).live.empty();
    if (state_ == 0 && idle && ++wait_ > 4) {
      gate_[A] = SIZE * (round_ + 1);
      state_ = 1;
      wait_ = 0;
    } else if (state_ == 1) {
      const Uop *head = live_op(A, SIZE * round_), *unit = live_op(A, SIZE * round_ + 1);
      if (head && unit && unit_holds(head->id) && unit_holds(unit->id)) {
        uint64_t at = now() + 8;
        release(head->id, at);
        release(unit->id, at + (round_ % 8) - 4);
        state_ = 2;
      }
    } else if (state_ == 2 && idle && thread(A).next_commit >= SIZE * (round_ + 1)) {
      round_++;
      state_ = round_ == ROUNDS ? 3 : 0;
      if (round_ == ROUNDS) {
        limit_[B] = thread(B).cursor;
        limit_[2] = thread(2).cursor;
      }
    }
  }

  void last_checks() override {
    std::printf("late restore: %d restores with commits of the thread, %d rows freed then taken by others\n", meets_,
                taken_);
    need(round_ == ROUNDS, "every round");
    need(meets_ >= 1, "a late restore in a cycle with commits of the same thread");
    need(taken_ >= 1, "a row freed by those commits taken by another thread");
  }

 private:
  int env_commit_thread(int c) const { return commit_valid(c) ? commit(c).thread : -1; }
  int env_commit_rob(int c) const { return commit(c).rob; }

  std::map<int, uint64_t> freed_row_;
  std::set<uint64_t> meet_cycles_;
  int round_ = 0;
  int state_ = 0;
  int wait_ = 0;
  int meets_ = 0;
  int taken_ = 0;
};

// park requests of the target thread that meet a trap, commits or a queue without reorder buffer entries
class ParkCases : public Directed {
 public:
  enum Kind { TRAP_PARK, PARK_COMMIT, QUEUE_ONLY };
  static constexpr int ROUNDS = 12;

  ParkCases(const Config &cfg, Kind kind, int target = 0)
      : Directed(cfg), kind_(kind), target_(target), idle_((target + 3) % NUM_THREADS),
        name_("t" + std::to_string(target)), idle_name_("t" + std::to_string(idle_)),
        streams_{(target + 1) % NUM_THREADS, (target + 2) % NUM_THREADS} {
    check_park_rename_ = kind == QUEUE_ONLY;
    for (int k = 0; k < ROUNDS; k++) {
      start_[k] = length(target_);
      if (kind == PARK_COMMIT) {
        append(target_, load(5, 1), held_miss());
        for (int i = 0; i < 12; i++) append(target_, alu(10 + i, 1, 2));
      } else if (kind == TRAP_PARK || k % 3 != 2) {
        append(target_, with_exc(div(5, 1, 2)), held_unit());
        for (int i = 0; i < 3; i++) append(target_, alu(6 + i, 1, 2));
      }
      for (int i = 0; i < 4; i++) append(target_, alu(12 + i, 1, 2));
    }
    start_[ROUNDS] = length(target_);
    for (int t : streams_) stream(t, 5000, MIX);
    gate_[target_] = 0;
    gate_[idle_] = 0;
  }

 protected:
  void step() override {
    if (flushed(target_)) on_flush();
    if (flushed(idle_)) {
      if (flush_port(idle_).kind != FLUSH_PARK || flush_port(idle_).redirect) {
        fail("the park of idle " + idle_name_ + " does not go out as a PARK flush with redirect clear");
      }
      idle_parks_++;
    }
    if (now() == 200 || now() == 1500) park_req_[idle_] = true;
    if (park_req_[idle_] && parked(idle_)) park_req_[idle_] = false;
    if (expect_handler_ >= 0 && commits_of(target_)) {
      const Uop *first = first_commit(target_);
      if (!first || first->wrong || first->op.index != expect_handler_) {
        fail("the first commit of " + name_ + " after the trap is " +
             (first ? describe(*first) : std::string("unknown")) + ", not its handler at index " +
             std::to_string(expect_handler_));
      }
      expect_handler_ = -1;
    }

    bool idle = thread(target_).live.empty() && !parked(target_) && !park_req_[target_];
    switch (state_) {
      case 0:
        if (idle && ++wait_ > 4) {
          wait_ = 0;
          gate_[target_] = start_[round_ + 1];
          if (kind_ == QUEUE_ONLY && round_ % 3 == 2) {
            // the group transfers in the cycle in which the park input rises
            park_req_[target_] = true;
            state_ = 3;
          } else {
            state_ = 1;
          }
        }
        break;
      case 1: {
        const Uop *head = thread(target_).live.empty() ? nullptr : thread(target_).live.front().get();
        bool ready = head && !head->wrong && head->op.index == start_[round_] && unit_holds(head->id);
        if (kind_ == PARK_COMMIT) {
          int done = 0;
          for (auto &uop : thread(target_).live) done += uop->complete_cycle != NO_CYCLE;
          ready = ready && done >= 12;
        }
        if (ready) {
          release(head->id, now() + 2);
          int offset = kind_ == PARK_COMMIT ? round_ % 6 : kind_ == TRAP_PARK ? round_ % 5 : 2 + round_ % 4;
          park_at_ = now() + 2 + offset;
          state_ = 2;
        }
        break;
      }
      case 2:
        if (now() == park_at_) {
          park_req_[target_] = true;
          state_ = 3;
        }
        break;
      case 3:
        if (parked(target_) && ++wait_ > 6) {
          park_req_[target_] = false;
          wait_ = 0;
          state_ = restart_round_ ? 0 : 4;
          restart_round_ = false;
        }
        break;
      case 4:
        if (thread(target_).live.empty() && thread(target_).next_commit >= start_[round_ + 1]) {
          round_++;
          state_ = 0;
          if (round_ == ROUNDS) {
            state_ = 5;
            for (int t : streams_) limit_[t] = thread(t).cursor;
          } else if (kind_ == TRAP_PARK && round_ % 4 == 0) {
            // a park of the target while it holds nothing and presents nothing
            park_req_[target_] = true;
            idle_park_ = true;
            restart_round_ = true;
            state_ = 3;
          }
        }
        break;
      default:
        break;
    }
    prev_renamed_ = false;
    for (auto &uop : thread(target_).live) prev_renamed_ = prev_renamed_ || renamed(*uop);
  }

  void last_checks() override {
    std::printf("park cases: %s, %d rounds, %d cases met, %d queue-only parks with a group transferred in the park "
                "cycle, %d idle parks\n", name_.c_str(), round_, met_, transfer_parks_, idle_parks_);
    need(round_ == ROUNDS, "every round");
    if (kind_ == TRAP_PARK) {
      need(met_ >= 1, "a trap and a park of one thread in one cycle");
      need(idle_parks_ >= 2, "parks of idle threads");
    } else if (kind_ == PARK_COMMIT) {
      need(met_ >= 1, "a park flush in a cycle with commits of the thread");
    } else {
      need(met_ >= 1, "a park with an empty reorder buffer and handler micro-ops in the rename queue");
      need(transfer_parks_ >= 1, "a park whose rise cycle transfers the micro-ops it restarts from");
    }
  }

 private:
  void on_flush() {
    const FlushPort &f = flush_port(target_);
    if (kind_ == TRAP_PARK && f.kind == FLUSH_TRAP && park_rise_[target_] + 1 == now()) {
      met_++;
      trap_cycle_ = now();
      UopPtr trapped_uop = uop_by_ftag(target_, trap_port(target_).ftag);
      if (trapped_uop) expect_handler_ = trapped_uop->op.index + 1;
    }
    if (f.kind != FLUSH_PARK) return;
    if (idle_park_) {
      if (f.redirect) fail("the park of " + name_ + " while it holds nothing goes out with redirect set");
      idle_parks_++;
      idle_park_ = false;
    }
    if (trap_cycle_ != NO_CYCLE) {
      if (now() != trap_cycle_ + 1 || f.redirect) {
        fail("the park that met a trap does not follow it in the next cycle with redirect clear");
      }
      trap_cycle_ = NO_CYCLE;
    }
    UopPtr boundary = f.redirect ? uop_by_ftag(target_, f.ftag) : nullptr;
    if (kind_ == PARK_COMMIT && commits_of(target_) > 0) {
      met_++;
      if (!boundary || boundary->wrong || boundary->op.index != last_commit_index_[target_] + 1) {
        fail("the park flush in a commit cycle does not name the oldest micro-op not committed");
      }
    }
    if (kind_ == QUEUE_ONLY && !prev_renamed_ && boundary && !renamed(*boundary)) {
      met_++;
      if (boundary->transfer_cycle + 1 == now()) transfer_parks_++;
      if (boundary->wrong) fail("the park flush restarts at a wrong-path micro-op");
    }
    if (kind_ == QUEUE_ONLY && !f.redirect && !prev_renamed_ && queued_at_flush() > 0) {
      fail("the park flush goes out with redirect clear while micro-ops of " + name_ + " sit in its rename queue");
    }
  }

  int queued_at_flush() const {
    int count = 0;
    for (auto &uop : thread(target_).live) count += uop->kill_cycle == now();
    return count;
  }

  Kind kind_;
  const int target_;
  const int idle_;
  const std::string name_;
  const std::string idle_name_;
  const int streams_[2];
  int64_t start_[ROUNDS + 1] = {};
  int round_ = 0;
  int state_ = 0;
  int wait_ = 0;
  uint64_t park_at_ = 0;
  uint64_t trap_cycle_ = NO_CYCLE;
  int64_t expect_handler_ = -1;
  int met_ = 0;
  int transfer_parks_ = 0;
  int idle_parks_ = 0;
  bool idle_park_ = false;
  bool restart_round_ = false;
  bool prev_renamed_ = false;
};

// DIV and FDIV of thread 0 complete within a bound while the others keep P2 and P5 busy
class DivBound : public Directed {
 public:
  static constexpr int ROUNDS = 8;
  // R1 to the select stage, at most 63 older entries bound to the port, the unit latency and one cycle of late-bus
  // arbitration between the two units
  static constexpr uint64_t BOUND = 4 + 63 + 12 + 1;

  explicit DivBound(const Config &cfg) : Directed(cfg) {
    Mark div_latency, fdiv_latency;
    div_latency.delay = 12;
    fdiv_latency.delay = 14;
    for (int k = 0; k < ROUNDS; k++) {
      append(0, div(5, 1, 2), div_latency);
      append(0, fdiv(5, 1, 2), fdiv_latency);
      append(0, alu(6, 5, 1));
      append(0, fpu(6, 5, 1));
    }
    for (int t = 1; t < NUM_THREADS; t++) stream(t, 6000, P2_P5);
    gate_[0] = 0;
  }

 protected:
  void step() override {
    int k = int((now() - 300) / 150);
    if (now() >= 300 && k < ROUNDS) gate_[0] = 4 * (k + 1);
    if (now() >= 300 && !finished_) {
      window_++;
      int t2 = -1, t5 = -1;
      p2_busy_ += issued_on(2, &t2);
      p5_busy_ += issued_on(5, &t5);
    }
    for (auto &uop : thread(0).live) {
      if (uop->wrong || (uop->op.cls != DIV && uop->op.cls != FDIV) || uop->complete_cycle != now() - 1) continue;
      uint64_t start = r1_cycle(*uop);
      uint64_t latency = uop->complete_cycle - start;
      worst_ = std::max(worst_, latency);
      checked_++;
      if (start == NO_CYCLE || latency > BOUND) {
        fail(describe(*uop) + " completes " + std::to_string(latency) + " cycles after R1, above the bound of " +
             std::to_string(BOUND));
      }
    }
    if (!finished_ && checked_ == 2 * ROUNDS) {
      finished_ = true;
      for (int t = 1; t < NUM_THREADS; t++) limit_[t] = thread(t).cursor;
    }
  }

  void last_checks() override {
    std::printf("div bound: %d DIV and FDIV checked, worst %llu cycles from R1 to the late report (bound %llu), "
                "P2 busy %llu and P5 busy %llu of %llu cycles\n", checked_, static_cast<unsigned long long>(worst_),
                static_cast<unsigned long long>(BOUND), static_cast<unsigned long long>(p2_busy_),
                static_cast<unsigned long long>(p5_busy_), static_cast<unsigned long long>(window_));
    need(checked_ == 2 * ROUNDS, "every DIV and FDIV of thread 0 completed");
    need(p2_busy_ * 100 >= window_ * 95 && p5_busy_ * 100 >= window_ * 95,
         "P2 and P5 issuing in 95% of the cycles of the window");
  }

 private:
  bool finished_ = false;
  int checked_ = 0;
  uint64_t worst_ = 0;
  uint64_t window_ = 0;
  uint64_t p2_busy_ = 0;
  uint64_t p5_busy_ = 0;
};

// the head-progress bound of the bound assertions, which counts only the cycles in which a head waits on the engine
constexpr uint64_t HEAD_WAIT_BOUND = 4 + 32 * SCHED_ENTRIES;

// a lone DIV of thread 0 becomes its thread's head behind the DIVs of every other thread, and the divider holds each
// of them DIV_LATENCY cycles
class HeadDivWait : public Directed {
 public:
  static constexpr int DIVS = 18;
  static constexpr int DIV_LATENCY = 40;
  static constexpr uint64_t OPEN = 30;

  explicit HeadDivWait(const Config &cfg) : Directed(cfg) {
    for (int t = 1; t < NUM_THREADS; t++) {
      for (int i = 0; i < DIVS; i++) append(t, div(3 + i % 4, 1, 2));
    }
    append(0, div(5, 1, 2));
    gate_[0] = 0;
  }

 protected:
  void step() override {
    if (since_reset() == OPEN) gate_[0] = 1;
    const Uop *head = live_op(0, 0);
    if (head && renamed(*head) && head->first_issue == NO_CYCLE) {
      for (auto &entry : issues()) older_ += entry.second.cls == DIV && entry.second.thread != 0;
    }
    if (head && head->first_issue != NO_CYCLE && issue_ == NO_CYCLE) {
      issue_ = head->first_issue;
      wait_ = issue_ - r1_cycle(*head);
    }

    for (int t = 0; t < NUM_THREADS; t++) {
      for (auto &uop : thread(t).live) {
        if (uop->wrong || uop->op.cls != DIV || uop->complete_cycle != now() - 1) continue;
        reported_++;
        if (uop->complete_cycle - uop->first_issue != uint64_t(DIV_LATENCY)) {
          fail(describe(*uop) + " reports " + std::to_string(uop->complete_cycle - uop->first_issue) +
               " cycles after its issue, not " + std::to_string(DIV_LATENCY));
        }
      }
    }
    if (commits_of(0) > 0) committed_ = true;
  }

  void last_checks() override {
    std::printf("head div wait: t0 DIV issued %llu cycles after R1 behind %d DIVs of other threads (bound %llu), "
                "%d DIVs reported %d cycles after issue\n", static_cast<unsigned long long>(wait_), older_,
                static_cast<unsigned long long>(HEAD_WAIT_BOUND), reported_, DIV_LATENCY);
    need(committed_, "the DIV of t0 committed");
    need(reported_ == (NUM_THREADS - 1) * DIVS + 1, "every DIV reported on late bus 1");
    need(older_ > 0, "DIVs of other threads issued while the DIV of t0 waited");
    need(issue_ != NO_CYCLE && wait_ > HEAD_WAIT_BOUND, "a wait at the head longer than the head-progress bound");
  }

 private:
  uint64_t issue_ = NO_CYCLE;
  uint64_t wait_ = 0;
  int older_ = 0;
  int reported_ = 0;
  bool committed_ = false;
};

// thread 1's only micro-op issues at once and its unit reports the completion late, while the loads of thread 0 miss
// and announce cancels that do not touch it
class HeadLateReport : public Directed {
 public:
  static constexpr int ALUS = 30;
  static constexpr uint64_t FILL = 30;
  static constexpr uint64_t DELAY = HEAD_WAIT_BOUND + 600;

  explicit HeadLateReport(const Config &cfg) : Directed(cfg) {
    Mark late;
    late.report_delay = DELAY;
    late.once = true;
    append(1, alu(5, 1, 2), late);
    Mark miss;
    miss.miss = true;
    miss.delay = FILL;
    for (int k = 0; k < 300; k++) {
      append(0, load(3, 1), miss);
      append(0, alu(4, 3, 1));
      for (int i = 1; i < ALUS; i++) append(0, alu(5 + i % 2, 1, 2));
    }
  }

 protected:
  void step() override {
    const Uop *head = live_op(1, 0);
    if (head && head->first_issue != NO_CYCLE && head->complete_cycle == NO_CYCLE && spec_cancel()) {
      if (first_cancel_ == NO_CYCLE) first_cancel_ = now();
      cancels_++;
    }
    if (head) {
      issue_ = head->first_issue;
      issues_ = head->issues;
      complete_ = head->complete_cycle;
    }
    if (commits_of(1) > 0 && !committed_) {
      committed_ = true;
      limit_[0] = thread(0).cursor;
    }
  }

  void last_checks() override {
    std::printf("head late report: t1 issued in cycle %llu, %d issues, reported in cycle %llu, %d cycles of "
                "o_spec_cancel from cycle %llu\n", static_cast<unsigned long long>(issue_), issues_,
                static_cast<unsigned long long>(complete_), cancels_, static_cast<unsigned long long>(first_cancel_));
    need(committed_, "the micro-op of t1 committed");
    need(issues_ == 1, "one issue of the micro-op of t1, never cancelled");
    need(complete_ != NO_CYCLE && complete_ >= issue_ + DELAY, "a completion report held back after the result");
    need(first_cancel_ != NO_CYCLE && complete_ > first_cancel_ + HEAD_WAIT_BOUND,
         "cancels of another thread for longer than the head-progress bound while the head waited");
  }

 private:
  uint64_t issue_ = NO_CYCLE;
  uint64_t complete_ = NO_CYCLE;
  uint64_t first_cancel_ = NO_CYCLE;
  int issues_ = 0;
  int cancels_ = 0;
  bool committed_ = false;
};

// per-thread mode with LOW and HIGH one step either side of LEVEL_INIT and a THRESHOLD above any epoch's count,
// so that every trial is refused and each thread is tried at HIGH and then at LOW
class ThreadBounds : public Directed {
 public:
  static constexpr uint32_t EPOCH = 256, EPOCHS = 30, INIT = 40, STEP = 8;
  static constexpr uint32_t LOW = INIT - STEP, HIGH = INIT + STEP;
  // a write here reads EPOCH 0 from the cycle after the end of epoch 25, the last thread trial
  static constexpr uint64_t PAUSE = 26 * EPOCH - 2;

  explicit ThreadBounds(const Config &cfg) : Directed(cfg) {
    for (int t = 0; t < NUM_THREADS; t++) {
      stream(t, 16000, MIX);
      last_[t] = INIT;
    }
  }

 protected:
  // SETTLE equal to EPOCH counts no cycle, so every trial is refused and each level returns to
  // INIT after its trial
  void step() override {
    if (!written_) {
      write_reg(GW_LEVEL_LOW, LOW);
      write_reg(GW_LEVEL_HIGH, HIGH);
      write_reg(GW_LEVEL_STEP, STEP);
      write_reg(GW_LEVEL_INIT, INIT);
      write_reg(GW_GRACE, 0);
      write_reg(GW_TRIAL, 1u << GW_TRIAL_PAIRS_SHIFT);
      write_reg(GW_SETTLE, EPOCH);
      write_reg(GW_EPOCH, EPOCH);
      written_ = true;
    }

    // EPOCH 0 drops the judgement of that trial, and the trial chosen after the pause is judged,
    // because a change seen in the first cycle after EPOCH 0 sets no settings record
    if (since_reset() == PAUSE) write_reg(GW_EPOCH, 0);
    if (since_reset() == PAUSE + 46) write_reg(GW_EPOCH, EPOCH);

    // o_level is compared with the cap model in every cycle, so a move seen here is the model's too.
    // A move of one thread alone is its own thread trial, while far and joint trials move all four.
    int moved = 0;
    uint32_t level[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) {
      level[t] = level_out(t);
      moved += level[t] != last_[t];
    }
    for (int t = 0; t < NUM_THREADS; t++) {
      if (level[t] == last_[t]) continue;
      high_[t] += level[t] == HIGH;
      low_[t] += level[t] == LOW;
      alone_high_[t] += moved == 1 && level[t] == HIGH;
      alone_low_[t] += moved == 1 && level[t] == LOW;
      last_[t] = level[t];
    }

    if (!stopped_ && since_reset() >= uint64_t(EPOCHS) * EPOCH) {
      for (int t = 0; t < NUM_THREADS; t++) limit_[t] = thread(t).cursor;
      stopped_ = true;
    }
  }

  void last_checks() override {
    std::printf("bounds:");
    for (int t = 0; t < NUM_THREADS; t++) {
      std::printf(" t%d %d at HIGH (%d alone) %d at LOW (%d alone),", t, high_[t], alone_high_[t], low_[t],
                  alone_low_[t]);
    }
    std::printf(" %u epochs of %u cycles\n", EPOCHS, EPOCH);
    for (int t = 0; t < NUM_THREADS; t++) {
      need(alone_high_[t] >= 1, "t" + std::to_string(t) + " moved onto HIGH in a thread trial");
      need(alone_low_[t] >= 1, "t" + std::to_string(t) + " moved onto LOW in a thread trial");
    }
  }

 private:
  bool written_ = false;
  bool stopped_ = false;
  uint32_t last_[NUM_THREADS] = {};
  int high_[NUM_THREADS] = {};
  int low_[NUM_THREADS] = {};
  int alone_high_[NUM_THREADS] = {};
  int alone_low_[NUM_THREADS] = {};
};

// test settings

namespace {

void directed_defaults(Config &cfg) {
  const int alu_only[8] = {1, 0, 0, 0, 0, 0, 0, 0};
  std::copy(alu_only, alu_only + 8, cfg.weight);
  cfg.p_mispredict = 0;
  cfg.p_dec_exc = 0;
  cfg.p_exec_exc = 0;
  cfg.p_junk_exc = 0;
  cfg.p_withhold = 0;
  cfg.p_short_group = 0;
  cfg.p_miss = 0;
  cfg.p_conflict = 0;
  cfg.p_pair_conflict = 0;
  cfg.p_unit_busy = 0;
  cfg.p_release = 1.0;
  cfg.release_delay = 1;
  cfg.apb_interval = 0;
  cfg.div_min = cfg.div_max = 12;
  cfg.watchdog = 4000;
  cfg.max_cycles = 100000;
}

}  // namespace

static const char *const directed_tests[] = {
    "corner-meet",    "corner-ckpt-full", "corner-cap-lower", "corner-replay-flush", "corner-park-release",
    "dr01-late-restore", "dr05-trap-park", "dr13-park-commit", "r2-2-park-queue",    "r2-4-div-bound",
    "branch4-1t",     "caps-thread-bounds", "head-div-wait", "head-late-report"};

// tests that also run on another thread, named with -t1 to -t3
static const char *const moved_tests[] = {"corner-cap-lower", "dr05-trap-park"};

namespace {

// the test without its -tN suffix, and the thread it names (0 without one)
int target_thread(const std::string &test, std::string &base) {
  base = test;
  if (test.size() < 4) return 0;
  size_t at = test.size() - 3;
  if (test.compare(at, 2, "-t") != 0) return 0;
  int thread = test[at + 2] - '0';
  std::string stem = test.substr(0, at);
  bool movable = false;
  for (const char *name : moved_tests) movable = movable || stem == name;
  if (!movable || thread < 1 || thread >= NUM_THREADS) return 0;
  base = stem;
  return thread;
}

}  // namespace

bool configure_directed(Config &cfg) {
  std::string base;
  target_thread(cfg.test, base);
  bool known = false;
  for (const char *name : directed_tests) known = known || base == name;
  if (!known) return false;
  directed_defaults(cfg);
  if (cfg.test == "branch4-1t") {
    const int branches[8] = {0, 1, 0, 0, 0, 0, 0, 0};
    std::copy(branches, branches + 8, cfg.weight);
    cfg.p_ckpt = 1.0;
    cfg.active_mask = 0x1;
    cfg.park_from_start = 0xE;
  }
  if (cfg.test == "head-div-wait") cfg.div_min = cfg.div_max = HeadDivWait::DIV_LATENCY;
  return true;
}

std::unique_ptr<Directed> make_directed(const Config &cfg) {
  std::string test;
  int target = target_thread(cfg.test, test);
  if (test == "branch4-1t") return std::make_unique<BranchGroups>(cfg);
  if (test == "corner-meet") return std::make_unique<Meet>(cfg);
  if (test == "corner-ckpt-full") return std::make_unique<CheckpointsFull>(cfg);
  if (test == "corner-cap-lower") return std::make_unique<CapLowered>(cfg, target);
  if (test == "corner-replay-flush") return std::make_unique<ReplayFlush>(cfg);
  if (test == "corner-park-release") return std::make_unique<ParkRelease>(cfg);
  if (test == "dr01-late-restore") return std::make_unique<LateRestore>(cfg);
  if (test == "dr05-trap-park") return std::make_unique<ParkCases>(cfg, ParkCases::TRAP_PARK, target);
  if (test == "dr13-park-commit") return std::make_unique<ParkCases>(cfg, ParkCases::PARK_COMMIT);
  if (test == "r2-2-park-queue") return std::make_unique<ParkCases>(cfg, ParkCases::QUEUE_ONLY);
  if (test == "r2-4-div-bound") return std::make_unique<DivBound>(cfg);
  if (test == "caps-thread-bounds") return std::make_unique<ThreadBounds>(cfg);
  if (test == "head-div-wait") return std::make_unique<HeadDivWait>(cfg);
  if (test == "head-late-report") return std::make_unique<HeadLateReport>(cfg);
  return nullptr;
}

}  // namespace gwtb
