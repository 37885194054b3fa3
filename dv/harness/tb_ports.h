#pragma once

#include <cstdint>

namespace gwtb {

constexpr int NUM_THREADS = 4;
constexpr int RENAME_WIDTH = 4;
constexpr int COMMIT_WIDTH = 4;
constexpr int NUM_PORTS = 6;
constexpr int NUM_LOAD_PORTS = 2;
constexpr int NUM_RESOLVE = 2;
constexpr int NUM_LATE = 2;
constexpr int SHADOW_DEPTH = 5;
constexpr int NUM_SLOTS = NUM_LOAD_PORTS * SHADOW_DEPTH;
constexpr int ARCH_REGS = 32;
constexpr int INT_PREGS = 256;
constexpr int FP_PREGS = 192;
constexpr int ROB_ENTRIES = 192;
constexpr int ROB_BANKS = 4;
constexpr int ROB_ROWS = ROB_ENTRIES / ROB_BANKS;
constexpr int SEQ_W = 9;
constexpr int SEQ_MASK = (1 << SEQ_W) - 1;
constexpr int RQ_DEPTH = 8;

constexpr int PORT_LOAD0 = 3;
constexpr int PORT_LOAD1 = 4;
constexpr int PORT_MUL = 2;
constexpr int PORT_FP = 5;
constexpr int LATE_FILL = 0;
constexpr int LATE_LONG = 1;

// field widths of the full build
constexpr int THREAD_W = 2;
constexpr int FTAG_W = 16;
constexpr int CLASS_W = 3;
constexpr int AREF_W = 7;
constexpr int TAG_W = 9;
constexpr int PREG_W = 8;
constexpr int ROB_W = 8;
constexpr int CKPT_W = 4;
constexpr int CAUSE_W = 6;
constexpr int PAYLOAD_W = 32;
constexpr int TARGET_W = 64;

constexpr int DEC_UOP_W = 87;
constexpr int ISSUE_W = 108;
constexpr int COMPLETE_W = 26;
constexpr int RESOLVE_W = 88;
constexpr int LATE_W = 36;
constexpr int COMMIT_PORT_W = 52;
constexpr int FLUSH_PORT_W = 92;
constexpr int TRAP_PORT_W = 22;
constexpr int R1_SLOT_W = 126;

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
