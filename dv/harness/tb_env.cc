#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <sstream>
#include <type_traits>

#include "Vgw_tb_top.h"
#include "gw_regs.h"
#include "tb_directed.h"
#include "tb_caps.h"
#include "tb_program.h"
#include "verilated.h"

namespace gwtb {

namespace {

// the generated configuration must match the Verilated model
template <class P>
constexpr size_t port_words() {
  return sizeof(std::remove_reference_t<P>) / sizeof(uint32_t);
}
constexpr size_t words_of(int bits) { return size_t(bits + 31) / 32; }
static_assert(port_words<decltype(Vgw_tb_top::i_dec_uop)>() == words_of(NUM_THREADS * RENAME_WIDTH * DEC_UOP_W));
static_assert(port_words<decltype(Vgw_tb_top::o_iss)>() == words_of(NUM_PORTS * ISSUE_W));
static_assert(port_words<decltype(Vgw_tb_top::i_cmp)>() == words_of(NUM_PORTS * COMPLETE_W));
static_assert(port_words<decltype(Vgw_tb_top::i_resolve)>() == words_of(NUM_RESOLVE * RESOLVE_W));
static_assert(port_words<decltype(Vgw_tb_top::i_late)>() == words_of(NUM_LATE * LATE_W));
static_assert(port_words<decltype(Vgw_tb_top::o_cmt)>() == words_of(COMMIT_WIDTH * COMMIT_PORT_W));
static_assert(port_words<decltype(Vgw_tb_top::o_flush)>() == words_of(NUM_THREADS * FLUSH_PORT_W));
static_assert(port_words<decltype(Vgw_tb_top::o_r1_slot)>() == words_of(RENAME_WIDTH * R1_SLOT_W));

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string tag_text(const Tag &tag) { return (tag.fp ? "f" : "i") + std::to_string(tag.preg); }

}  // namespace

Env::Env(const Config &config, VerilatedContext *context, Vgw_tb_top *top, ProgramSource *source)
    : cfg_(config),
      context_(context),
      top_(top),
      source_(source),
      rng_decode_(mix64(config.seed * 3 + 1)),
      rng_exec_(mix64(config.seed * 5 + 2)),
      rng_test_(mix64(config.seed * 7 + 3)) {
  for (int t = 0; t < NUM_THREADS; t++) tcfg_[t] = thread_config(cfg_, t);
  if (cfg_.caps) caps_ = std::make_shared<CapsMonitor>(*this);
}

std::string Env::describe(const Uop &uop) const {
  std::ostringstream out;
  out << "t" << uop.thread << " uop#" << uop.id << (uop.wrong ? " wrong-path" : "") << " " << class_name(uop.op.cls);
  if (!uop.wrong) out << " index " << uop.op.index;
  out << " ftag " << hex(uop.ftag);
  if (uop.seq_seen >= 0) out << " seq " << uop.seq_seen;
  if (uop.rob >= 0) out << " rob " << uop.rob;
  return out.str();
}

void Env::fail(const std::string &message) {
  errors_++;
  if (cfg_.max_errors > 0 && errors_ >= uint64_t(cfg_.max_errors)) stop_ = true;
  std::printf("ERROR cycle %llu (%llu after reset): %s\n", static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(since_reset_), message.c_str());
}

void Env::note(const std::string &message) {
  std::printf("note cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
}

Tag Env::initial_tag(int thread, bool fp, int areg) const {
  Tag tag;
  tag.fp = fp;
  if (fp) {
    tag.preg = ARCH_REGS * thread + areg;
  } else {
    tag.preg = areg == 0 ? 0 : (ARCH_REGS - 1) * thread + areg;
  }
  return tag;
}

void Env::reset_models() {
  source_->reset();
  for (int t = 0; t < NUM_THREADS; t++) {
    th_[t] = ThreadState();
    commits_total_[t] = 0;
  }
  by_payload_.clear();
  dead_payloads_.clear();
  for (int f = 0; f < 2; f++) {
    for (int p = 0; p < PREG_MAX; p++) {
      PregState &reg = preg_[f][p];
      reg = PregState();
      reg.value = 0xBAD0000000000000ull | (uint64_t(f) << 16) | uint64_t(p);
    }
  }
  preg_[0][0].value = 0;
  preg_[0][0].state = 1;
  for (int t = 0; t < NUM_THREADS; t++) {
    for (int f = 0; f < 2; f++) {
      for (int a = 0; a < ARCH_REGS; a++) {
        if (!f && a == 0) continue;
        Tag tag = initial_tag(t, f, a);
        preg_[f][tag.preg].value = source_->initial_reg(t, f, a);
        preg_[f][tag.preg].state = 1;
      }
    }
  }
  std::fill(std::begin(rob_owner_), std::end(rob_owner_), nullptr);
  inflight_.clear();
  fills_.clear();
  div_unit_.reset();
  fdiv_unit_.reset();
  std::fill(std::begin(div_busy_in_), std::end(div_busy_in_), false);
  std::fill(std::begin(fdiv_busy_in_), std::end(fdiv_busy_in_), false);
  div_issue_[0] = div_issue_[1] = NO_CYCLE;
  fdiv_issue_[0] = fdiv_issue_[1] = NO_CYCLE;
  statuses_.clear();
  announce_.clear();
  std::fill(std::begin(slot_issue_), std::end(slot_issue_), NO_CYCLE);
  for (auto &reserved : bus_due_) reserved.clear();
  apb_queue_.clear();
  apb_phase_ = 0;
  probes_.clear();
  last_progress_ = cycle_;
  final_checks_queued_ = false;
  final_checks_done_ = false;
}

// reference model: transfers, commits and recovery

int Env::expected_seq(const Uop &uop) const {
  const ThreadState &th = th_[uop.thread];
  return int((uint64_t(th.seq_base) + uop.pos) & SEQ_MASK);
}

void Env::observe_seq(Uop &uop, int seq, const char *where) {
  ThreadState &th = th_[uop.thread];
  if (!th.seq_known) {
    th.seq_known = true;
    th.seq_base = int((uint64_t(seq) - uop.pos) & SEQ_MASK);
    if (th.seq_base != 0) note("thread " + std::to_string(uop.thread) + " sequence numbers start at " +
                               std::to_string(th.seq_base) + " after reset");
  }
  int expected = expected_seq(uop);
  if (seq != expected) {
    fail(std::string(where) + ": " + describe(uop) + " carries seq " + std::to_string(seq) + ", expected " +
         std::to_string(expected) + " (sequence numbers must be dense in program order)");
  }
  uop.seq_seen = seq;
}

void Env::record_transfer(int thread, const UopPtr &uop) {
  ThreadState &th = th_[thread];
  uop->transfer_cycle = cycle_;
  stat_transfers_++;
  if (cfg_.measure_rename && cycle_ >= cfg_.measure_from && (cfg_.measure_to == 0 || cycle_ < cfg_.measure_to)) {
    meas_transfers_++;
  }
  if (flush_valid_[thread]) {
    // the flush empties the rename queue, including this cycle's slots
    uop->kill_cycle = cycle_;
    by_payload_[uop->payload] = uop;
    dead_payloads_.emplace_back(cycle_, uop->payload);
    return;
  }
  uop->pos = th.next_pos++;
  uop->order = th.next_order++;
  th.live.push_back(uop);
  auto found = th.by_ftag.find(uop->ftag);
  if (found != th.by_ftag.end() && found->second->alive()) {
    fail("harness: fetch tag " + hex(uop->ftag) + " reused while live");
  }
  th.by_ftag[uop->ftag] = uop;
  by_payload_[uop->payload] = uop;
  for (int s = 0; s < 3; s++) {
    const AReg &src = uop->op.src[s];
    if (!src.valid || (!src.fp && src.areg == 0)) continue;
    uop->producer[s] = th.smap[src.fp][src.areg];
  }
  bool exc = uop->op.dec_exc;
  if (!exc && has_dst(uop->op.dst)) th.smap[uop->op.dst.fp][uop->op.dst.areg] = uop;
  if (!exc && uop->op.cls == STORE) th.sq.push_back(uop);
}

void Env::rebuild_smap(int thread) {
  ThreadState &th = th_[thread];
  for (int f = 0; f < 2; f++) {
    for (int a = 0; a < ARCH_REGS; a++) th.smap[f][a] = th.cmap[f][a];
  }
  for (auto &uop : th.live) {
    if (!uop->op.dec_exc && has_dst(uop->op.dst)) th.smap[uop->op.dst.fp][uop->op.dst.areg] = uop;
  }
}

void Env::note_dst(const UopPtr &uop, const Tag &tag) {
  if (uop->dst_known) {
    if (uop->dst_tag != tag) {
      fail(describe(*uop) + " issued again with destination " + tag_text(tag) + ", first issued with " +
           tag_text(uop->dst_tag));
    }
    return;
  }
  int limit = tag.fp ? FP_PREGS : INT_PREGS;
  if (tag.preg >= limit || (!tag.fp && tag.preg == 0)) {
    fail(describe(*uop) + " has destination " + tag_text(tag) + ", which is not an allocatable register");
    return;
  }
  PregState &reg = preg_[tag.fp][tag.preg];
  if (reg.state == 1) {
    fail("register " + tag_text(tag) + " handed to " + describe(*uop) + " while it is architecturally mapped");
  } else if (reg.state == 2 && reg.owner != uop.get()) {
    fail("register " + tag_text(tag) + " handed to " + describe(*uop) + " while it is the destination of live " +
         describe(*reg.owner));
  }
  reg.state = 2;
  reg.owner = uop.get();
  uop->dst_known = true;
  uop->dst_tag = tag;
}

void Env::kill_uop(const UopPtr &uop) {
  ThreadState &th = th_[uop->thread];
  uop->kill_cycle = cycle_;
  auto found = th.by_ftag.find(uop->ftag);
  if (found != th.by_ftag.end() && found->second == uop) th.by_ftag.erase(found);
  if (uop->dst_known) {
    PregState &reg = preg_[uop->dst_tag.fp][uop->dst_tag.preg];
    if (reg.state == 2 && reg.owner == uop.get()) {
      reg.state = 0;
      reg.owner = nullptr;
    }
  }
  if (uop->rob >= 0 && rob_owner_[uop->rob] == uop.get()) rob_owner_[uop->rob] = nullptr;
  if (uop->first_issue != NO_CYCLE) {
    th.held_rob--;
    if (has_dst(uop->op.dst)) (uop->op.dst.fp ? th.held_fp : th.held_int)--;
    if (uop->op.cls == LOAD) th.held_lq--;
    if (uop->op.ckpt && !uop->resolved) th.held_ckpt--;
  }
  if (uop->op.cls == STORE) {
    auto it = std::find(th.sq.begin(), th.sq.end(), uop);
    if (it != th.sq.end()) th.sq.erase(it);
  }
  for (auto &producer : uop->producer) producer.reset();
  dead_payloads_.emplace_back(cycle_, uop->payload);
}

void Env::retire(const UopPtr &uop) {
  ThreadState &th = th_[uop->thread];
  uop->commit_cycle = cycle_;
  th.live.pop_front();
  th.by_ftag.erase(uop->ftag);
  th.next_commit = uop->op.index + 1;
  th.commits++;
  commits_total_[uop->thread]++;
  if (cfg_.measure_isolation) {
    uint64_t window = cfg_.isolation_window;
    uint64_t first = cfg_.park_release - window;
    uint64_t second = cfg_.park_release + window / 4;
    if (since_reset_ >= first && since_reset_ < cfg_.park_release) window_commits_[0][uop->thread]++;
    if (since_reset_ >= second && since_reset_ < second + window) window_commits_[1][uop->thread]++;
  }
  last_progress_ = cycle_;
  if (has_dst(uop->op.dst)) {
    bool fp = uop->op.dst.fp;
    int areg = uop->op.dst.areg;
    UopPtr old = th.cmap[fp][areg];
    Tag old_tag = old ? old->dst_tag : initial_tag(uop->thread, fp, areg);
    PregState &old_reg = preg_[fp][old_tag.preg];
    old_reg.state = 0;
    old_reg.owner = nullptr;
    PregState &reg = preg_[fp][uop->dst_tag.preg];
    reg.state = 1;
    reg.owner = nullptr;
    th.cmap[fp][areg] = uop;
  }
  if (uop->rob >= 0 && rob_owner_[uop->rob] == uop.get()) rob_owner_[uop->rob] = nullptr;
  if (uop->first_issue != NO_CYCLE) {
    th.held_rob--;
    if (has_dst(uop->op.dst)) (uop->op.dst.fp ? th.held_fp : th.held_int)--;
    if (uop->op.cls == LOAD) th.held_lq--;
    if (uop->op.ckpt && !uop->resolved) th.held_ckpt--;
  }
  if (uop->op.cls == STORE) th.unreleased.push_back(uop);
  for (auto &producer : uop->producer) producer.reset();
  dead_payloads_.emplace_back(cycle_, uop->payload);
}

void Env::observe_commits() {
  int threads[2] = {-1, -1};
  for (int c = 0; c < COMMIT_WIDTH; c++) {
    if (!cmt_valid_[c]) continue;
    const CommitPort &cp = cmt_[c];
    if (cp.thread != threads[0] && cp.thread != threads[1]) {
      if (threads[0] < 0) {
        threads[0] = cp.thread;
      } else if (threads[1] < 0) {
        threads[1] = cp.thread;
      } else {
        fail("commits from more than two threads in one cycle");
      }
    }
    ThreadState &th = th_[cp.thread];
    auto found = th.by_ftag.find(cp.ftag);
    if (found == th.by_ftag.end()) {
      fail("commit slot " + std::to_string(c) + " of t" + std::to_string(cp.thread) + " names ftag " + hex(cp.ftag) +
           ", which is no live micro-op");
      continue;
    }
    UopPtr uop = found->second;
    std::string who = describe(*uop);
    if (uop->wrong) {
      fail("commit of " + who + ", which is on a mispredicted path");
    } else if (uop->op.index != th.next_commit) {
      fail("commit of " + who + " out of program order, expected index " + std::to_string(th.next_commit));
    }
    if (th.live.empty() || th.live.front() != uop) {
      fail("commit of " + who + " while an older micro-op of the thread is uncommitted");
      continue;
    }
    observe_seq(*uop, cp.seq, "commit port");
    if (uop->rob >= 0 && uop->rob != cp.rob) {
      fail("commit of " + who + " reports rob " + std::to_string(cp.rob));
    }
    if (uop->op.dec_exc) fail("commit of " + who + ", which carries a decode exception");
    if (uop->complete_cycle == NO_CYCLE || uop->complete_cycle >= cycle_) {
      fail("commit of " + who + " before its completion");
    } else if (uop->complete_exc) {
      fail("commit of " + who + ", which completed with an exception");
    }
    bool dst = has_dst(uop->op.dst);
    if (cp.dst_valid != dst || (dst && (cp.dst_fp != uop->op.dst.fp || cp.dst_areg != uop->op.dst.areg))) {
      fail("commit of " + who + " reports destination valid " + std::to_string(cp.dst_valid) + " fp " +
           std::to_string(cp.dst_fp) + " areg " + std::to_string(cp.dst_areg));
    }
    if (cp.is_load != (uop->op.cls == LOAD) || cp.is_store != (uop->op.cls == STORE)) {
      fail("commit of " + who + " reports load " + std::to_string(cp.is_load) + " store " + std::to_string(cp.is_store));
    }
    if (dst) {
      Tag tag;
      tag.fp = uop->op.dst.fp;
      tag.preg = cp.dst_preg;
      if (!uop->dst_known) {
        fail("commit of " + who + " that never issued");
        note_dst(uop, tag);
      } else if (uop->dst_tag != tag) {
        fail("commit of " + who + " reports dst_preg " + tag_text(tag) + ", issued with " + tag_text(uop->dst_tag));
      }
      PregState &reg = preg_[tag.fp][tag.preg];
      uint64_t value = reg.pending_from != NO_CYCLE ? reg.pending : reg.value;
      if (uop->op.check_result && value != uop->op.exp_result) {
        fail("commit of " + who + ": " + tag_text(tag) + " holds " + hex(value) + ", reference " +
             hex(uop->op.exp_result));
      }
    }
    retire(uop);
  }
}

void Env::observe_flushes() {
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    if (trap_valid_[t] && !(flush_valid_[t] && flush_[t].kind == FLUSH_TRAP)) {
      fail("trap of t" + std::to_string(t) + " without a TRAP flush");
    }
    if (!flush_valid_[t]) {
      if (th.mispredict_cycle + 1 == cycle_ && !th.mispredicts.empty()) {
        fail("mispredict of " + describe(*th.mispredicts.front()) + " resolved in the previous cycle gave no flush");
        th.mispredicts.clear();
      }
      if (th.park_due == cycle_) {
        fail("park of t" + std::to_string(t) + " seen high in the previous cycle gave no flush");
        th.park_due = NO_CYCLE;
      }
      continue;
    }

    const FlushPort &f = flush_[t];
    th.flush_cycle = cycle_;
    UopPtr boundary;
    bool need_boundary = f.kind != FLUSH_PARK || f.redirect;
    if (need_boundary) {
      auto found = th.by_ftag.find(f.ftag);
      if (found == th.by_ftag.end()) {
        fail("flush of t" + std::to_string(t) + " kind " + std::to_string(f.kind) + " names ftag " + hex(f.ftag) +
             ", which is no live micro-op");
        th.mispredicts.clear();
        continue;
      }
      boundary = found->second;
      observe_seq(*boundary, f.seq, "flush");
    }

    int64_t restart = th.cursor;
    bool restart_junk = th.junk;
    if (f.kind == FLUSH_MISPREDICT) {
      stat_mispredicts_++;
      if (th.park_due == cycle_) fail("mispredict flush of t" + std::to_string(t) + " where a park was due");
      bool known = th.mispredict_cycle + 1 == cycle_ &&
                   std::find(th.mispredicts.begin(), th.mispredicts.end(), boundary) != th.mispredicts.end();
      if (!known) {
        fail("MISPREDICT flush of " + describe(*boundary) + " that was not resolved mispredicted in the previous cycle");
      } else {
        for (auto &other : th.mispredicts) {
          if (other->order < boundary->order) {
            fail("MISPREDICT flush of " + describe(*boundary) + " while older " + describe(*other) +
                 " was resolved mispredicted in the same cycle");
          }
        }
      }
      if (!f.redirect || f.target != boundary->target) {
        fail("MISPREDICT flush of " + describe(*boundary) + " with redirect " + std::to_string(f.redirect) +
             " target " + hex(f.target) + ", expected target " + hex(boundary->target));
      }
      while (!th.live.empty() && th.live.back() != boundary) {
        kill_uop(th.live.back());
        th.live.pop_back();
      }
      th.next_pos = boundary->pos + 1;
      if (!boundary->wrong) {
        restart = boundary->op.index + 1;
        restart_junk = false;
      } else {
        restart_junk = true;
      }
      if (cfg_.measure_mispredict && known) probes_.push_back({t, th.mispredict_cycle, cycle_});
    } else if (f.kind == FLUSH_TRAP) {
      stat_traps_++;
      th.traps++;
      last_progress_ = cycle_;
      if (th.park_due == cycle_) th.park_due = cycle_ + 1;
      std::string who = describe(*boundary);
      if (!trap_valid_[t] || trap_[t].ftag != f.ftag) fail("TRAP flush of " + who + " without a matching trap port");
      if (boundary->wrong) fail("trap of " + who + ", which is on a mispredicted path");
      if (th.live.empty() || th.live.front() != boundary) {
        fail("trap of " + who + ", which is not the oldest uncommitted micro-op");
      }
      bool exc = boundary->op.dec_exc || (boundary->complete_exc && boundary->complete_cycle < cycle_);
      if (!exc) fail("trap of " + who + ", which has no exception");
      if (trap_valid_[t] && trap_[t].cause != boundary->op.cause) {
        fail("trap of " + who + " with cause " + std::to_string(trap_[t].cause) + ", expected " +
             std::to_string(boundary->op.cause));
      }
      if (!f.redirect || f.target != 0) fail("TRAP flush of " + who + " with redirect clear or a target");
      while (!th.live.empty()) {
        kill_uop(th.live.back());
        th.live.pop_back();
      }
      th.next_pos = boundary->pos;
      if (!boundary->wrong) {
        th.next_commit = boundary->op.index + 1;
        restart = boundary->op.index + 1;
        restart_junk = false;
      }
    } else if (f.kind == FLUSH_PARK) {
      stat_parks_++;
      last_progress_ = cycle_;
      if (th.park_due != cycle_) fail("PARK flush of t" + std::to_string(t) + " that was not requested");
      th.park_due = NO_CYCLE;
      th.park_flushed = true;
      if (f.redirect) {
        if (f.target != 0) fail("PARK flush of t" + std::to_string(t) + " with a target");
        if (th.live.empty() || th.live.front() != boundary) {
          fail("PARK flush names " + describe(*boundary) + ", which is not the oldest uncommitted micro-op");
        }
        if (boundary->wrong) fail("PARK flush restarts at " + describe(*boundary) + " on a mispredicted path");
        while (!th.live.empty()) {
          kill_uop(th.live.back());
          th.live.pop_back();
        }
        th.next_pos = boundary->pos;
        restart = boundary->op.index;
        restart_junk = false;
      } else {
        if (!th.live.empty()) {
          fail("PARK flush of t" + std::to_string(t) + " with redirect clear while " + describe(*th.live.front()) +
               " is uncommitted");
          while (!th.live.empty()) {
            kill_uop(th.live.back());
            th.live.pop_back();
          }
        }
        if (!th.pending.empty() && !th.pending.front()->wrong) restart = th.pending.front()->op.index;
        restart_junk = false;
      }
    } else {
      fail("flush of t" + std::to_string(t) + " with undefined kind " + std::to_string(f.kind));
    }
    th.mispredicts.clear();
    restart_[t] = true;
    restart_cursor_[t] = restart;
    restart_junk_[t] = restart_junk;
    rebuild_smap(t);
    for (auto &probe : probes_) {
      if (probe.thread == t && probe.flush_cycle != cycle_) probe.flush_cycle = NO_CYCLE;
    }
  }
}

// issue and execution

namespace {

int result_latency(int cls) {
  switch (cls) {
    case ALU:
    case BRANCH:
      return 1;
    case MUL:
      return 3;
    case FPU:
    case LOAD:
    case STORE:
      return 4;
    default:
      return 0;
  }
}

}  // namespace

uint64_t Env::read_preg(const Tag &tag, uint64_t cycle, Uop **writer) {
  PregState &reg = preg_[tag.fp][tag.preg];
  if (reg.pending_from != NO_CYCLE && reg.pending_from <= cycle) {
    reg.value = reg.pending;
    reg.writer = reg.pending_writer;
    reg.pending_from = NO_CYCLE;
  }
  if (writer) *writer = reg.writer;
  if (!tag.fp && tag.preg == 0) return 0;
  return reg.value;
}

void Env::write_preg(const Tag &tag, uint64_t value, uint64_t visible, Uop *writer) {
  if (!tag.fp && tag.preg == 0) return;
  PregState &reg = preg_[tag.fp][tag.preg];
  if (reg.pending_from != NO_CYCLE) {
    reg.value = reg.pending;
    reg.writer = reg.pending_writer;
  }
  reg.pending = value;
  reg.pending_from = visible;
  reg.pending_writer = writer;
}

uint64_t Env::compute(const Uop &uop, const uint64_t src[3]) const {
  if (!uop.wrong && uop.op.from_log) return uop.op.exp_result;
  return op_result(uop.thread, uop.key, uop.op.cls, uop.op.src, src);
}

// the address comes from the base register, or from the log where the program has one
uint64_t Env::mem_offset(const Uop &uop, uint64_t base) const {
  if (uop.op.fixed_addr && !uop.wrong) return uop.op.addr;
  return op_offset(base, uop.op.imm, uop.op.size);
}

uint8_t Env::mem_byte(int thread, uint64_t addr) {
  auto found = th_[thread].mem.find(addr);
  return found != th_[thread].mem.end() ? found->second : source_->initial_mem(thread, addr);
}

uint64_t Env::load_value(const Uop &uop, uint64_t offset) {
  ThreadState &th = th_[uop.thread];
  uint64_t value = 0;
  for (unsigned b = 0; b < uop.op.size; b++) {
    uint64_t at = offset + b;
    uint8_t byte = mem_byte(uop.thread, at);
    for (auto &store : th.sq) {
      if (store->order >= uop.order) break;
      if (!store->st_issued) continue;
      if (at >= store->st_addr && at < store->st_addr + store->op.size) {
        byte = uint8_t(store->st_data >> (8 * (at - store->st_addr)));
      }
    }
    value |= uint64_t(byte) << (8 * b);
  }
  if (uop.op.sign_extend && uop.op.size < 8) {
    unsigned shift = 64 - 8 * uop.op.size;
    value = uint64_t(int64_t(value << shift) >> shift);
  }
  if (uop.op.nan_box && uop.op.size == 4) value |= 0xFFFFFFFF00000000ull;
  return value;
}

void Env::issue_to_unit(int port, const Issue &iss, const UopPtr &uop) {
  uint64_t src[3] = {};
  for (int s = 0; s < 3; s++) {
    if (iss.src_valid[s]) src[s] = read_preg(iss.src_tag[s], cycle_, nullptr);
  }
  auto exec = std::make_shared<Exec>();
  exec->uop = uop;
  exec->port = port;
  exec->issue = cycle_;
  exec->poison = iss.poison;
  exec->ckpt = iss.ckpt;
  exec->stale_ok = rng_exec_.chance(cfg_.p_stale_report);
  switch (uop->op.cls) {
    case ALU:
      exec->due = cycle_;
      exec->result = compute(*uop, src);
      break;
    case BRANCH:
      exec->kind = EX_BRANCH;
      exec->due = cycle_;
      exec->result = compute(*uop, src);
      break;
    case MUL:
      exec->due = cycle_ + 2;
      exec->result = compute(*uop, src);
      break;
    case FPU:
      exec->due = cycle_ + 3;
      exec->result = compute(*uop, src);
      break;
    case DIV:
    case FDIV: {
      bool div = uop->op.cls == DIV;
      exec->kind = div ? EX_DIV : EX_FDIV;
      exec->due = cycle_ + rng_exec_.range(cfg_.div_min, cfg_.div_max);
      exec->result = compute(*uop, src);
      ExecPtr &unit = div ? div_unit_ : fdiv_unit_;
      if (unit && !unit->dropped) {
        fail(std::string(div ? "DIV" : "FDIV") + " " + describe(*uop) + " issued while the unit holds " +
             describe(*unit->uop));
      }
      unit = exec;
      break;
    }
    case LOAD: {
      exec->kind = EX_LOAD;
      exec->due = cycle_ + 3;
      exec->result = load_value(*uop, mem_offset(*uop, src[0]));
      break;
    }
    case STORE:
      exec->kind = EX_STORE;
      exec->due = cycle_ + 3;
      uop->st_addr = mem_offset(*uop, src[0]);
      uop->st_data = src[1];
      break;
  }
  uop->in_unit = true;
  inflight_.push_back(exec);
  if (directed_) directed_->scheduled(*exec);
}

void Env::observe_issues() {
  bool load_this_cycle[NUM_LOAD_PORTS] = {};
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!iss_valid_[p]) continue;
    stat_issues_++;
    const Issue &iss = iss_[p];
    if (!(class_ports(iss.cls) & (1u << p))) {
      fail("issue port P" + std::to_string(p) + " carries class " + class_name(iss.cls));
    }
    auto found = by_payload_.find(iss.payload);
    if (found == by_payload_.end()) {
      fail("issue port P" + std::to_string(p) + " carries payload " + hex(iss.payload) + " of no presented micro-op");
      continue;
    }
    UopPtr uop = found->second;
    std::string who = describe(*uop);
    ThreadState &th = th_[uop->thread];

    // a load issue always gets a status, even when the load is dropped
    int lport = -1;
    int slot = -1;
    if (iss.cls == LOAD && (p == PORT_LOAD0 || p == PORT_LOAD1)) {
      lport = p - PORT_LOAD0;
      slot = SHADOW_DEPTH * lport + int((since_reset_ + SHADOW_DEPTH - 1) % SHADOW_DEPTH);
      load_this_cycle[lport] = true;
    }

    if (iss.thread != uop->thread || iss.cls != uop->op.cls) {
      fail("issue on P" + std::to_string(p) + " of " + who + " reports thread " + std::to_string(iss.thread) +
           " class " + class_name(iss.cls));
    }
    if (uop->commit_cycle != NO_CYCLE) fail("issue of " + who + ", which has committed");
    if (uop->kill_cycle != NO_CYCLE && uop->kill_cycle < cycle_) {
      fail("issue of " + who + ", which was killed in cycle " + std::to_string(uop->kill_cycle));
    }
    bool dead = !uop->alive();
    if (iss.cls == DIV || iss.cls == FDIV) {
      bool div = iss.cls == DIV;
      bool busy = div ? div_busy_in_[1] : fdiv_busy_in_[1];
      uint64_t *last = div ? div_issue_ : fdiv_issue_;
      if (busy) fail("issue of " + who + " two cycles after the unit was busy");
      if (last[0] + 1 == cycle_ || last[0] + 2 == cycle_ || last[1] + 2 == cycle_) {
        fail("issue of " + who + " within two cycles of the previous one");
      }
      last[1] = last[0];
      last[0] = cycle_;
    }
    if (uop->op.dec_exc) fail("issue of " + who + ", which carries a decode exception");
    if (uop->in_unit) fail("issue of " + who + " while it is still in an execution unit");
    if (uop->complete_cycle != NO_CYCLE && !dead) fail("issue of " + who + " after its completion");

    if (dead) {
      if (lport >= 0) {
        auto exec = std::make_shared<Exec>();
        exec->uop = uop;
        exec->port = p;
        exec->kind = EX_LOAD;
        exec->issue = cycle_;
        exec->dropped = true;
        exec->slot = slot;
        exec->status = rng_exec_.range(0, 2);
        slot_issue_[slot] = cycle_;
        statuses_.push_back({cycle_ + 3, lport, exec->status, exec});
      }
      continue;
    }

    observe_seq(*uop, iss.seq, "issue");
    if ((iss.rob % ROB_BANKS) != (iss.seq % ROB_BANKS) || (iss.rob / ROB_BANKS) >= ROB_ROWS) {
      fail("issue of " + who + " with rob " + std::to_string(iss.rob) + ", not in bank seq mod " +
           std::to_string(ROB_BANKS) + " or past row " + std::to_string(ROB_ROWS - 1));
    }
    if (uop->rob < 0) {
      uop->rob = iss.rob;
      Uop *owner = rob_owner_[iss.rob];
      if (owner && owner != uop.get()) {
        fail("reorder buffer entry " + std::to_string(iss.rob) + " given to " + who + " while live " +
             describe(*owner) + " holds it");
      }
      rob_owner_[iss.rob] = uop.get();
    } else if (uop->rob != iss.rob) {
      fail("issue of " + who + " with rob " + std::to_string(iss.rob));
    }

    std::string value_error;
    for (int s = 0; s < 3; s++) {
      const AReg &src = uop->op.src[s];
      if (iss.src_valid[s] != src.valid) {
        fail("issue of " + who + ": src_valid[" + std::to_string(s) + "] is " + std::to_string(iss.src_valid[s]));
        continue;
      }
      if (!src.valid) continue;
      Tag expected;
      if (!src.fp && src.areg == 0) {
        expected = Tag();
      } else if (uop->producer[s]) {
        if (!uop->producer[s]->dst_known) {
          fail("issue of " + who + " before its producer " + describe(*uop->producer[s]) + " issued");
          continue;
        }
        expected = uop->producer[s]->dst_tag;
      } else {
        expected = initial_tag(uop->thread, src.fp, src.areg);
      }
      if (iss.src_tag[s] != expected) {
        fail("issue of " + who + ": src " + std::to_string(s) + " (" + (src.fp ? "f" : "x") +
             std::to_string(src.areg) + ") tag " + tag_text(iss.src_tag[s]) + ", expected " + tag_text(expected));
        continue;
      }
      Uop *writer = nullptr;
      uint64_t value = read_preg(iss.src_tag[s], cycle_, &writer);
      if (!uop->wrong && uop->op.check_src && value != uop->op.exp_src[s]) {
        PregState &reg = preg_[expected.fp][expected.preg];
        std::string detail = reg.pending_from != NO_CYCLE
                                 ? " (a result is written for cycle " + std::to_string(reg.pending_from) + ")"
                                 : "";
        if (writer) detail += ", last written by " + describe(*writer);
        if (uop->producer[s]) {
          const Uop &producer = *uop->producer[s];
          detail += ", producer " + describe(producer) + " issued " + std::to_string(producer.issues) +
                    " times, first in cycle " + std::to_string(producer.first_issue) +
                    (producer.complete_cycle != NO_CYCLE ? ", completed in cycle " + std::to_string(producer.complete_cycle)
                                                         : ", not completed");
        }
        value_error = "issue of " + who + ": src " + std::to_string(s) + " reads " + hex(value) + " from " +
                      tag_text(expected) + ", reference " + hex(uop->op.exp_src[s]) + detail;
      }
    }

    bool dst = has_dst(uop->op.dst);
    if (iss.dst_valid != dst) {
      fail("issue of " + who + " with dst_valid " + std::to_string(iss.dst_valid));
    } else if (dst) {
      if (iss.dst_tag.fp != uop->op.dst.fp) fail("issue of " + who + " with destination in the wrong file");
      note_dst(uop, iss.dst_tag);
    }

    if (slot >= 0 && ((iss.poison >> slot) & 1)) {
      fail("load " + who + " carries its own shadow slot bit " + std::to_string(slot));
    }
    for (int b = 0; b < NUM_SLOTS; b++) {
      if (!((iss.poison >> b) & 1) || b == slot) continue;
      if (slot_issue_[b] == NO_CYCLE || slot_issue_[b] + 4 < cycle_ || slot_issue_[b] >= cycle_) {
        fail("issue of " + who + " with poison bit " + std::to_string(b) +
             ", whose load outcome has already been announced");
      }
    }

    if (uop->op.cls == LOAD) {
      for (auto &store : th.sq) {
        if (store->order >= uop->order) break;
        if (!store->st_issued || store->st_issue_cycle >= cycle_) {
          fail("load " + who + " issued before older store " + describe(*store));
          break;
        }
        if (store->st_poison) {
          fail("load " + who + " issued while older store " + describe(*store) + " can still be cancelled");
          break;
        }
      }
    }

    if (uop->first_issue == NO_CYCLE) {
      uop->first_issue = cycle_;
      th.held_rob++;
      if (dst) (uop->op.dst.fp ? th.held_fp : th.held_int)++;
      if (uop->op.cls == LOAD) th.held_lq++;
      if (uop->op.ckpt) th.held_ckpt++;
    } else {
      stat_replays_++;
    }
    uop->issues++;
    if (uop->op.ckpt) uop->ckpt_index = iss.ckpt;
    issue_to_unit(p, iss, uop);
    inflight_.back()->src_error = value_error;

    // Compare only with issues that are still live in this cycle. The engine may reuse the result cycle of a
    // micro-op that is killed or cancelled first, because the units drop it.
    int latency = result_latency(iss.cls);
    if (latency > 0 && !(iss.poison & spec_cancel_)) {
      auto &reserved = bus_due_[p];
      while (!reserved.empty() && reserved.begin()->first < cycle_) reserved.erase(reserved.begin());
      auto taken = reserved.find(cycle_ + latency);
      if (taken != reserved.end()) {
        const Exec &other = *taken->second;
        bool gone = other.cancelled || (other.poison & spec_cancel_) || other.uop->kill_cycle <= cycle_;
        if (!gone) {
          fail("issue of " + who + " on P" + std::to_string(p) + " falls due in cycle " +
               std::to_string(cycle_ + latency) + " like " + describe(*other.uop) + ", issued in cycle " +
               std::to_string(other.issue));
        }
      }
      reserved[cycle_ + latency] = inflight_.back();
    }

    if (lport >= 0) {
      ExecPtr exec = inflight_.back();
      exec->slot = slot;
      slot_issue_[slot] = cycle_;
      int status = LSU_HIT;
      const Config &local = tcfg_[uop->thread];
      if (uop->op.chain) {
        status = LSU_MISS;
      } else if (rng_exec_.chance(local.p_miss)) {
        status = LSU_MISS;
      } else if (rng_exec_.chance(local.p_conflict) ||
                 (lport == 1 && load_this_cycle[0] && rng_exec_.chance(local.p_pair_conflict))) {
        status = LSU_CONFLICT;
      }
      if (directed_) status = directed_->load_status(*uop, status);
      exec->status = status;
      statuses_.push_back({cycle_ + 3, lport, status, exec});
    }
  }
}

void Env::apply_spec_masks() {
  auto apply = [&](const ExecPtr &exec) {
    if (!exec || exec->dropped) return;
    exec->poison &= uint16_t(~spec_clear_);
    if (exec->poison & spec_cancel_) {
      exec->dropped = true;
      exec->cancelled = true;
      exec->drop_cycle = cycle_;
      exec->uop->in_unit = false;
      stat_cancels_++;
    }
  };
  for (auto &exec : inflight_) apply(exec);
  for (auto &exec : fills_) apply(exec);
  if (div_unit_ && div_unit_->dropped) div_unit_.reset();
  if (fdiv_unit_ && fdiv_unit_->dropped) fdiv_unit_.reset();

  for (auto &th : th_) {
    for (auto &store : th.sq) {
      if (!store->st_issued) continue;
      store->st_poison &= uint16_t(~spec_clear_);
      if (store->st_poison & spec_cancel_) {
        store->st_issued = false;
        store->st_poison = 0;
      }
    }
  }
  for (auto &exec : inflight_) {
    if (exec->kind == EX_STORE && exec->issue == cycle_ && !exec->dropped) {
      Uop &store = *exec->uop;
      store.st_issued = true;
      store.st_issue_cycle = cycle_;
      store.st_poison = exec->poison;
    }
  }
}

// a speculative issue that is cancelled in its issue cycle may read anything
void Env::check_issue_values() {
  for (auto &exec : inflight_) {
    if (exec->issue == cycle_ && !exec->dropped && !exec->src_error.empty()) fail(exec->src_error);
  }
}

void Env::slot_announce_check() {
  auto found = announce_.find(cycle_);
  for (int b = 0; b < NUM_SLOTS; b++) {
    Announce expect;
    if (found != announce_.end()) expect = found->second[b];
    if (expect.unchecked) continue;
    bool clear = (spec_clear_ >> b) & 1;
    bool cancel = (spec_cancel_ >> b) & 1;
    if (clear != expect.expect_clear || cancel != expect.expect_cancel) {
      fail("shadow slot " + std::to_string(b) + ": o_spec_clear " + std::to_string(clear) + " o_spec_cancel " +
           std::to_string(cancel) + ", expected " + std::to_string(expect.expect_clear) + " and " +
           std::to_string(expect.expect_cancel));
    }
  }
  if (found != announce_.end()) announce_.erase(found);
}

void Env::drive_results() {
  uint32_t *cmp = words(top_->i_cmp);
  uint32_t *res = words(top_->i_resolve);
  uint32_t *late = words(top_->i_late);
  std::memset(cmp, 0, sizeof top_->i_cmp);
  std::memset(res, 0, sizeof top_->i_resolve);
  std::memset(late, 0, sizeof top_->i_late);
  uint32_t cmp_valid = 0;
  uint32_t res_valid = 0;
  uint32_t late_valid = 0;
  uint32_t lsu_valid = 0;
  uint32_t lsu_status = 0;

  // load statuses in I+3
  while (!statuses_.empty() && statuses_.front().cycle <= cycle_) {
    StatusEvent event = statuses_.front();
    statuses_.pop_front();
    if (event.cycle < cycle_) continue;
    lsu_valid |= 1u << event.lport;
    lsu_status |= uint32_t(event.status) << (2 * event.lport);
    Exec &exec = *event.exec;
    Uop &uop = *exec.uop;
    Announce &expect = announce_[cycle_ + 1][exec.slot];
    bool killed = uop.kill_cycle != NO_CYCLE && uop.kill_cycle <= cycle_;
    if (exec.dropped || killed) {
      // no announcement for a load that was cancelled or killed
    } else if (th_[uop.thread].flush_cycle == cycle_) {
      expect.unchecked = true;
    } else if (event.status == LSU_HIT) {
      expect.expect_clear = true;
    } else {
      expect.expect_cancel = true;
    }
    if (exec.dropped || killed) continue;
    if (event.status == LSU_MISS) {
      stat_misses_++;
      uop.miss_cycle = since_reset_;
      exec.due = cycle_ + rng_exec_.range(tcfg_[uop.thread].miss_min, tcfg_[uop.thread].miss_max);
      if (directed_) directed_->scheduled(exec);
      auto it = std::find_if(inflight_.begin(), inflight_.end(), [&](const ExecPtr &e) { return e.get() == &exec; });
      if (it != inflight_.end()) {
        fills_.push_back(*it);
        inflight_.erase(it);
      }
    } else if (event.status == LSU_CONFLICT) {
      stat_conflicts_++;
      exec.dropped = true;
      exec.drop_cycle = cycle_;
      uop.in_unit = false;
    }
  }

  auto complete = [&](Exec &exec, bool killed) {
    Uop &uop = *exec.uop;
    if (killed) {
      stat_stale_++;
    } else {
      uop.complete_cycle = cycle_;
      uop.complete_exc = uop.op.exec_exc;
    }
    uop.in_unit = false;
  };

  // fixed-latency results on each port's completion bus
  auto report = [&](Exec &exec) {
    Uop &uop = *exec.uop;
    bool killed = uop.kill_cycle != NO_CYCLE;
    cmp_valid |= 1u << exec.port;
    if (cfg_.verbose) std::printf("  complete P%d %s%s\n", exec.port, describe(uop).c_str(), killed ? " killed" : "");
    Complete c;
    c.thread = uop.thread;
    c.rob = uop.rob;
    c.seq = uop.seq_seen;
    c.exc = uop.op.exec_exc;
    c.cause = uop.op.exec_exc ? uop.op.cause : 0;
    pack_complete(cmp, exec.port, c);
    if (exec.kind == EX_BRANCH && uop.op.ckpt) {
      Resolve r;
      r.thread = uop.thread;
      r.rob = uop.rob;
      r.seq = uop.seq_seen;
      r.ckpt = exec.ckpt;
      r.mispredict = uop.mispredict;
      r.target = uop.target;
      pack_resolve(res, exec.port, r);
      res_valid |= 1u << exec.port;
      if (!killed) {
        uop.resolved = true;
        th_[uop.thread].held_ckpt--;
        if (uop.mispredict) {
          ThreadState &th = th_[uop.thread];
          if (th.mispredict_cycle != cycle_) th.mispredicts.clear();
          th.mispredicts.push_back(exec.uop);
          th.mispredict_cycle = cycle_;
        }
      }
    }
    complete(exec, killed);
  };
  for (auto &exec_ptr : inflight_) {
    Exec &exec = *exec_ptr;
    if (exec.dropped || exec.kind == EX_DIV || exec.kind == EX_FDIV || exec.report != NO_CYCLE || exec.due != cycle_) {
      continue;
    }
    Uop &uop = *exec.uop;
    bool killed = uop.kill_cycle != NO_CYCLE;
    bool held = exec.report_delay && !killed;
    exec.dropped = !held;
    if (killed && !(uop.kill_cycle == cycle_ && exec.stale_ok)) continue;
    if (!held && ((cmp_valid >> exec.port) & 1)) {
      fail("two completions on P" + std::to_string(exec.port) + " in one cycle, the second for " + describe(uop));
      continue;
    }
    if (has_dst(uop.op.dst) && !uop.op.exec_exc && !killed) {
      write_preg(uop.dst_tag, exec.result, cycle_ + 1, &uop);
    }
    if (held) {
      exec.report = cycle_ + exec.report_delay;
    } else {
      report(exec);
    }
  }

  // a held-back report goes out once its bus is free of the reports due in the cycle
  for (auto &exec_ptr : inflight_) {
    Exec &exec = *exec_ptr;
    if (exec.dropped || exec.report > cycle_ || ((cmp_valid >> exec.port) & 1)) continue;
    Uop &uop = *exec.uop;
    exec.dropped = true;
    if (uop.kill_cycle != NO_CYCLE && !(uop.kill_cycle == cycle_ && exec.stale_ok)) continue;
    report(exec);
  }

  // fills of missed loads on late bus 0
  ExecPtr fill;
  for (auto &exec : fills_) {
    if (exec->dropped || exec->due > cycle_) continue;
    Uop &uop = *exec->uop;
    bool killed = uop.kill_cycle != NO_CYCLE;
    if (killed && !(uop.kill_cycle == cycle_ && exec->stale_ok)) {
      exec->dropped = true;
      continue;
    }
    if (!fill || exec->due < fill->due) fill = exec;
  }
  auto send_late = [&](int bus, Exec &exec) {
    Uop &uop = *exec.uop;
    bool killed = uop.kill_cycle != NO_CYCLE;
    Late l;
    l.thread = uop.thread;
    l.rob = uop.rob;
    l.seq = uop.seq_seen;
    l.exc = uop.op.exec_exc;
    l.cause = uop.op.exec_exc ? uop.op.cause : 0;
    l.tag_valid = has_dst(uop.op.dst);
    l.tag = uop.dst_tag;
    pack_late(late, bus, l);
    late_valid |= 1u << bus;
    if (l.tag_valid && !uop.op.exec_exc && !killed) write_preg(uop.dst_tag, exec.result, cycle_ + 2, &uop);
    exec.dropped = true;
    complete(exec, killed);
  };
  if (fill) send_late(LATE_FILL, *fill);

  // DIV and FDIV share late bus 1
  ExecPtr *units[2] = {&div_unit_, &fdiv_unit_};
  ExecPtr *winner = nullptr;
  for (auto unit : units) {
    ExecPtr &exec = *unit;
    if (!exec) continue;
    Uop &uop = *exec->uop;
    bool killed = uop.kill_cycle != NO_CYCLE;
    if (exec->dropped || (killed && !(uop.kill_cycle == cycle_ && exec->stale_ok && exec->due <= cycle_))) {
      exec->dropped = true;
      uop.in_unit = false;
      exec.reset();
      continue;
    }
    if (exec->due > cycle_) continue;
    if (!winner || (*winner)->due > exec->due || ((*winner)->due == exec->due && rng_exec_.chance(0.5))) {
      winner = unit;
    }
  }
  if (winner) {
    send_late(LATE_LONG, **winner);
    winner->reset();
  }

  inflight_.erase(std::remove_if(inflight_.begin(), inflight_.end(),
                                 [](const ExecPtr &e) { return e->dropped && e->kind != EX_DIV && e->kind != EX_FDIV; }),
                  inflight_.end());
  inflight_.erase(std::remove_if(inflight_.begin(), inflight_.end(),
                                 [&](const ExecPtr &e) {
                                   return (e->kind == EX_DIV || e->kind == EX_FDIV) && e != div_unit_ && e != fdiv_unit_;
                                 }),
                  inflight_.end());
  fills_.erase(std::remove_if(fills_.begin(), fills_.end(), [](const ExecPtr &e) { return e->dropped; }), fills_.end());

  top_->i_cmp_valid = cmp_valid;
  top_->i_resolve_valid = res_valid;
  top_->i_late_valid = late_valid;
  top_->i_lsu_valid = lsu_valid;
  top_->i_lsu_status = lsu_status;

  // unit busy, registered by the engine
  div_busy_in_[1] = div_busy_in_[0];
  fdiv_busy_in_[1] = fdiv_busy_in_[0];
  div_busy_in_[0] = div_unit_ != nullptr || rng_exec_.chance(cfg_.p_unit_busy);
  fdiv_busy_in_[0] = fdiv_unit_ != nullptr || rng_exec_.chance(cfg_.p_unit_busy);
  top_->i_div_busy = div_busy_in_[0];
  top_->i_fdiv_busy = fdiv_busy_in_[0];
  if (cfg_.verbose && (div_busy_in_[0] || fdiv_busy_in_[0])) {
    std::printf("  busy div %d fdiv %d\n", div_busy_in_[0], fdiv_busy_in_[0]);
  }
}

void Env::drive_release() {
  top_->i_st_release_valid = 0;
  top_->i_st_release_thread = 0;
  top_->i_st_release_count = 0;
  if (!rng_exec_.chance(cfg_.p_release)) return;
  int start = rng_exec_.range(0, NUM_THREADS - 1);
  for (int i = 0; i < NUM_THREADS; i++) {
    int t = (start + i) % NUM_THREADS;
    ThreadState &th = th_[t];
    int ready = 0;
    for (auto &store : th.unreleased) {
      if (ready == 4 || store->commit_cycle + cfg_.release_delay > cycle_) break;
      ready++;
    }
    if (!ready) continue;
    int count = rng_exec_.range(1, ready);
    for (int k = 0; k < count; k++) {
      UopPtr store = th.unreleased.front();
      th.unreleased.pop_front();
      for (unsigned b = 0; b < store->op.size; b++) {
        th.mem[store->st_addr + b] = uint8_t(store->st_data >> (8 * b));
      }
      if (th.sq.empty() || th.sq.front() != store) {
        fail("harness: released store " + describe(*store) + " is not the oldest in the store queue");
      } else {
        th.sq.pop_front();
      }
    }
    top_->i_st_release_valid = 1;
    top_->i_st_release_thread = t;
    top_->i_st_release_count = count;
    return;
  }
}

// decode model

UopPtr Env::make_correct(int thread, int64_t index) {
  ThreadState &th = th_[thread];
  auto uop = std::make_shared<Uop>();
  uop->id = next_id_++;
  uop->payload = uint32_t(uop->id);
  uop->thread = thread;
  uop->ftag = th.next_ftag++;
  source_->fetch(thread, index, uop->op);
  uop->key = uint64_t(index);
  uop->mispredict = uop->op.ckpt && !uop->op.dec_exc && rng_decode_.chance(tcfg_[thread].p_mispredict);
  uop->target = mix64(uop->id ^ 0x7A7A000000000000ull);
  if (directed_) directed_->made(*uop);
  return uop;
}

UopPtr Env::make_junk(int thread) {
  ThreadState &th = th_[thread];
  auto uop = std::make_shared<Uop>();
  uop->id = next_id_++;
  uop->payload = uint32_t(uop->id);
  uop->thread = thread;
  uop->wrong = true;
  uop->ftag = th.next_ftag++;
  random_op(rng_decode_, tcfg_[thread], uop->op, true);
  uop->op.index = -1;
  uop->op.check_src = false;
  uop->key = uop->id | (uint64_t(1) << 63);
  uop->mispredict = uop->op.ckpt && !uop->op.dec_exc && rng_decode_.chance(tcfg_[thread].p_mispredict);
  uop->target = mix64(uop->id ^ 0x7A7A000000000000ull);
  if (directed_) directed_->made(*uop);
  return uop;
}

void Env::fill_pending(int thread) {
  ThreadState &th = th_[thread];
  while (th.pending.size() < size_t(RENAME_WIDTH)) {
    UopPtr uop;
    if (th.junk) {
      uop = make_junk(thread);
    } else {
      ProgOp probe;
      if (!source_->fetch(thread, th.cursor, probe)) break;
      uop = make_correct(thread, th.cursor);
      th.cursor++;
      if (uop->mispredict || uop->op.dec_exc || uop->op.exec_exc) th.junk = true;
    }
    th.pending.push_back(uop);
  }
}

void Env::drive_decode() {
  uint32_t *uops = words(top_->i_dec_uop);
  std::memset(uops, 0, sizeof top_->i_dec_uop);
  uint32_t valid = 0;
  for (int t = 0; t < NUM_THREADS; t++) {
    presented_[t] = 0;
    if (!((cfg_.active_mask >> t) & 1)) continue;
    ThreadState &th = th_[t];
    fill_pending(t);
    const Config &local = tcfg_[t];
    int count = std::min(int(th.pending.size()), local.max_group);
    if (force_present_) {
      // every lane presents in the first cycle after reset
    } else if (rng_decode_.chance(local.p_withhold)) {
      count = 0;
    } else if (count > 1 && rng_decode_.chance(local.p_short_group)) {
      count = rng_decode_.range(1, count);
    }
    if (directed_) count = directed_->present(t, count);
    for (int s = 0; s < count; s++) {
      const Uop &uop = *th.pending[s];
      DecUop dec;
      dec.ftag = uop.ftag;
      dec.cls = uop.op.cls;
      for (int k = 0; k < 3; k++) dec.src[k] = uop.op.src[k];
      dec.dst = uop.op.dst;
      dec.ckpt = uop.op.ckpt;
      dec.exc = uop.op.dec_exc;
      dec.cause = uop.op.dec_exc ? uop.op.cause : 0;
      dec.payload = uop.payload;
      pack_dec_uop(uops, t * RENAME_WIDTH + s, dec);
      valid |= 1u << (t * RENAME_WIDTH + s);
    }
    presented_[t] = count;
  }
  top_->i_dec_valid = valid;
}

void Env::drive_park() {
  uint32_t park = 0;
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    bool want = th.park;
    if ((cfg_.park_from_start >> t) & 1) {
      want = cfg_.park_release == 0 || since_reset_ < cfg_.park_release;
    } else if (cfg_.park_interval > 0 && ((cfg_.active_mask >> t) & 1)) {
      uint64_t held = cycle_ - th.park_change;
      if (!th.park && rng_test_.chance(1.0 / cfg_.park_interval)) {
        want = true;
      } else if (th.park && th.parked_prev && held >= uint64_t(cfg_.park_hold_min) &&
                 rng_test_.chance(1.0 / std::max(1, cfg_.park_hold_max - cfg_.park_hold_min))) {
        want = false;
      }
    }
    if (directed_) want = directed_->park(t, want);
    if (want != th.park) th.park_change = cycle_;
    if (want && !th.park) th.park_due = cycle_ + 1;
    if (!want) th.park_flushed = false;
    th.park = want;
    if (want) park |= 1u << t;
  }
  top_->i_park = park;
}

void Env::observe_parked() {
  for (int t = 0; t < NUM_THREADS; t++) {
    ThreadState &th = th_[t];
    bool parked = (parked_ >> t) & 1;
    bool empty = th.live.empty() && th.sq.empty();
    if (parked && !th.park_prev) fail("t" + std::to_string(t) + " reports parked although i_park was low");
    if (parked && !th.parked_prev) {
      if (!th.park_flushed) fail("t" + std::to_string(t) + " reports parked before its park flush");
      if (!empty) {
        fail("t" + std::to_string(t) + " reports parked while holding " + std::to_string(th.live.size()) +
             " micro-ops and " + std::to_string(th.sq.size()) + " stores");
      }
    }
    if (parked && !((fetch_gate_ >> t) & 1)) fail("t" + std::to_string(t) + " is parked with its fetch gate low");
    if (th.park_prev && th.park_flushed && empty && !parked) {
      if (th.empty_since == NO_CYCLE) th.empty_since = cycle_;
      if (cycle_ - th.empty_since > 64) {
        fail("t" + std::to_string(t) + " holds nothing but has not reported parked for 64 cycles");
        th.empty_since = NO_CYCLE;
      }
    } else {
      th.empty_since = NO_CYCLE;
    }
    th.parked_prev = parked;
  }
}

// register block

void Env::drive_apb() {
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->i_paddr = 0;
  top_->i_pwdata = 0;
  top_->i_pstrb = 0;
  top_->i_pprot = 0;
  if (apb_phase_ == 0) {
    if (apb_queue_.empty()) return;
    apb_op_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
  } else {
    apb_phase_ = 2;
  }
  top_->i_psel = 1;
  top_->i_penable = apb_phase_ == 2;
  top_->i_pwrite = apb_op_.write;
  top_->i_paddr = apb_op_.addr;
  top_->i_pwdata = apb_op_.write ? apb_op_.data : 0;
  top_->i_pstrb = apb_op_.write ? apb_op_.strb : 0;
  top_->i_pprot = rng_test_.range(0, 7);
}

}  // namespace gwtb
