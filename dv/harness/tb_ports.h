#pragma once

#include <array>
#include <cstdint>
#include <type_traits>

#include "gw_cfg.h"

namespace gwtb {

constexpr int clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

// build sizes, from the build's gw_cfg.svh
constexpr int NUM_THREADS = GW_NUM_THREADS;
constexpr int ARCH_REGS = GW_ARCH_REGS;
constexpr int INT_PREGS = GW_INT_PREGS;
constexpr int FP_PREGS = GW_FP_PREGS;
constexpr int ROB_ENTRIES = GW_ROB_ENTRIES;
constexpr int SCHED_ENTRIES = GW_SCHED_ENTRIES;
constexpr int NUM_CHECKPOINTS = GW_NUM_CHECKPOINTS;
constexpr int LQ_ENTRIES = GW_LQ_ENTRIES;
constexpr int SQ_ENTRIES = GW_SQ_ENTRIES;
constexpr int SEQ_W = GW_SEQ_WIDTH;

// fixed by the pipeline
constexpr int RENAME_WIDTH = 4;
constexpr int COMMIT_WIDTH = 4;
constexpr int NUM_PORTS = 6;
constexpr int NUM_LOAD_PORTS = 2;
constexpr int NUM_RESOLVE = 2;
constexpr int NUM_LATE = 2;
constexpr int SHADOW_DEPTH = 5;
constexpr int NUM_SLOTS = NUM_LOAD_PORTS * SHADOW_DEPTH;
constexpr int ROB_BANKS = 4;
constexpr int ROB_ROWS = ROB_ENTRIES / ROB_BANKS;
constexpr int SEQ_MASK = (1 << SEQ_W) - 1;
constexpr int RQ_DEPTH = 8;
constexpr int PREG_MAX = INT_PREGS > FP_PREGS ? INT_PREGS : FP_PREGS;
constexpr int ALL_THREADS = (1 << NUM_THREADS) - 1;

// a packed port of 33 to 64 bits is a plain integer in the small build, a wider one a word array
template <class W>
uint32_t *words(W &wide) {
  if constexpr (std::is_integral_v<W>) {
    static_assert(sizeof(W) % sizeof(uint32_t) == 0);
    return reinterpret_cast<uint32_t *>(&wide);
  } else {
    return wide.data();
  }
}

template <class W>
const uint32_t *words(const W &wide) {
  if constexpr (std::is_integral_v<W>) {
    static_assert(sizeof(W) % sizeof(uint32_t) == 0);
    return reinterpret_cast<const uint32_t *>(&wide);
  } else {
    return wide.data();
  }
}

// one value for every thread, whatever the build's thread count
template <typename T>
constexpr std::array<T, NUM_THREADS> filled(T value) {
  std::array<T, NUM_THREADS> out{};
  for (auto &item : out) item = value;
  return out;
}
constexpr int ALL_LANES = (1 << (NUM_THREADS * RENAME_WIDTH)) - 1;

constexpr int PORT_LOAD0 = 3;
constexpr int PORT_LOAD1 = 4;
constexpr int PORT_MUL = 2;
constexpr int PORT_FP = 5;
constexpr int LATE_FILL = 0;
constexpr int LATE_LONG = 1;

// field widths, derived as in gw_pkg
constexpr int THREAD_W = NUM_THREADS > 1 ? clog2(NUM_THREADS) : 1;
constexpr int FTAG_W = 16;
constexpr int CLASS_W = 3;
constexpr int AREG_W = clog2(ARCH_REGS);
constexpr int AREF_W = AREG_W + 2;
constexpr int PREG_W = clog2(PREG_MAX);
constexpr int TAG_W = PREG_W + 1;
constexpr int ROB_W = clog2(ROB_ROWS) + clog2(ROB_BANKS);
constexpr int CKPT_W = clog2(NUM_CHECKPOINTS);
constexpr int CAUSE_W = 6;
constexpr int PAYLOAD_W = 32;
constexpr int TARGET_W = 64;

// packed struct widths
constexpr int DEC_UOP_W = FTAG_W + CLASS_W + 4 * AREF_W + 2 + CAUSE_W + PAYLOAD_W;
constexpr int ISSUE_W = THREAD_W + ROB_W + SEQ_W + CLASS_W + 3 + 4 * TAG_W + 1 + CKPT_W + NUM_SLOTS + PAYLOAD_W;
constexpr int COMPLETE_W = THREAD_W + ROB_W + SEQ_W + 1 + CAUSE_W;
constexpr int RESOLVE_W = THREAD_W + ROB_W + SEQ_W + CKPT_W + 1 + TARGET_W;
constexpr int LATE_W = THREAD_W + ROB_W + SEQ_W + 1 + CAUSE_W + 1 + TAG_W;
constexpr int COMMIT_PORT_W = THREAD_W + ROB_W + SEQ_W + FTAG_W + 2 + AREG_W + PREG_W + 2;
constexpr int FLUSH_PORT_W = 2 + SEQ_W + FTAG_W + 1 + TARGET_W;
constexpr int TRAP_PORT_W = FTAG_W + CAUSE_W;
constexpr int SLOT_IDX_W = clog2(RENAME_WIDTH);
constexpr int R1_SLOT_W = 1 + THREAD_W + 1 + SEQ_W + DEC_UOP_W + 6 + CKPT_W + PREG_W + SLOT_IDX_W + ROB_W;

// physical registers in the free pool of each file after reset, as RES_SIZE in gw_pkg
constexpr int INT_POOL = INT_PREGS - 1 - NUM_THREADS * (ARCH_REGS - 1);
constexpr int FP_POOL = FP_PREGS - NUM_THREADS * ARCH_REGS;

enum Cls : uint8_t { ALU = 0, BRANCH, MUL, DIV, LOAD, STORE, FPU, FDIV };
enum FlushKind : uint8_t { FLUSH_MISPREDICT = 0, FLUSH_TRAP = 1, FLUSH_PARK = 2 };
enum LsuStatus : uint8_t { LSU_HIT = 0, LSU_MISS = 1, LSU_CONFLICT = 2 };

const char *class_name(int cls);
uint8_t class_ports(int cls);

inline uint64_t get_bits(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((words[bit >> 5] >> (bit & 31)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

inline void set_bits(uint32_t *words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1) {
      words[bit >> 5] |= mask;
    } else {
      words[bit >> 5] &= ~mask;
    }
  }
}

// packed structs are read from the most significant field down
class Unpacker {
 public:
  Unpacker(const uint32_t *words, int element, int width) : words_(words), pos_((element + 1) * width) {}
  uint64_t take(int width) {
    pos_ -= width;
    return get_bits(words_, pos_, width);
  }

 private:
  const uint32_t *words_;
  int pos_;
};

class Packer {
 public:
  Packer(uint32_t *words, int element, int width) : words_(words), pos_((element + 1) * width) {}
  void put(int width, uint64_t value) {
    pos_ -= width;
    set_bits(words_, pos_, width, value);
  }

 private:
  uint32_t *words_;
  int pos_;
};

struct AReg {
  bool valid = false;
  bool fp = false;
  uint8_t areg = 0;
};

struct DecUop {
  uint16_t ftag = 0;
  uint8_t cls = 0;
  AReg src[3];
  AReg dst;
  bool ckpt = false;
  bool exc = false;
  uint8_t cause = 0;
  uint32_t payload = 0;
};

struct Tag {
  bool fp = false;
  uint16_t preg = 0;
  bool operator==(const Tag &other) const { return fp == other.fp && preg == other.preg; }
  bool operator!=(const Tag &other) const { return !(*this == other); }
};

struct Issue {
  int thread = 0;
  int rob = 0;
  int seq = 0;
  int cls = 0;
  bool src_valid[3] = {};
  Tag src_tag[3];
  bool dst_valid = false;
  Tag dst_tag;
  int ckpt = 0;
  uint16_t poison = 0;
  uint32_t payload = 0;
};

struct Complete {
  int thread = 0;
  int rob = 0;
  int seq = 0;
  bool exc = false;
  uint8_t cause = 0;
};

struct Resolve {
  int thread = 0;
  int rob = 0;
  int seq = 0;
  int ckpt = 0;
  bool mispredict = false;
  uint64_t target = 0;
};

struct Late {
  int thread = 0;
  int rob = 0;
  int seq = 0;
  bool exc = false;
  uint8_t cause = 0;
  bool tag_valid = false;
  Tag tag;
};

struct CommitPort {
  int thread = 0;
  int rob = 0;
  int seq = 0;
  uint16_t ftag = 0;
  bool dst_valid = false;
  bool dst_fp = false;
  int dst_areg = 0;
  int dst_preg = 0;
  bool is_load = false;
  bool is_store = false;
};

struct FlushPort {
  int kind = 0;
  int seq = 0;
  uint16_t ftag = 0;
  bool redirect = false;
  uint64_t target = 0;
};

struct TrapPort {
  uint16_t ftag = 0;
  uint8_t cause = 0;
};

struct R1Slot {
  bool valid = false;
  int thread = 0;
  bool second = false;
  int seq = 0;
  uint16_t ftag = 0;
  uint8_t cls = 0;
  bool ckpt_request = false;
  bool dec_exc = false;
  bool int_dst = false;
  bool fp_dst = false;
  bool is_load = false;
  bool is_store = false;
  bool needs_sched = false;
  bool takes_ckpt = false;
  int ckpt = 0;
  int preg = 0;
  int offer = 0;
  int rob = 0;
};

void pack_dec_uop(uint32_t *words, int element, const DecUop &uop);
void pack_complete(uint32_t *words, int element, const Complete &cmp);
void pack_resolve(uint32_t *words, int element, const Resolve &res);
void pack_late(uint32_t *words, int element, const Late &late);
Issue unpack_issue(const uint32_t *words, int element);
CommitPort unpack_commit(const uint32_t *words, int element);
FlushPort unpack_flush(const uint32_t *words, int element);
TrapPort unpack_trap(const uint32_t *words, int element);
R1Slot unpack_r1_slot(const uint32_t *words, int element);

}  // namespace gwtb
