#include "tb_ports.h"

namespace gwtb {

const char *class_name(int cls) {
  static const char *names[8] = {"ALU", "BRANCH", "MUL", "DIV", "LOAD", "STORE", "FPU", "FDIV"};
  return names[cls & 7];
}

uint8_t class_ports(int cls) {
  switch (cls) {
    case ALU: return 0x07;
    case BRANCH: return 0x03;
    case MUL: return 0x04;
    case DIV: return 0x04;
    case LOAD: return 0x18;
    case STORE: return 0x10;
    default: return 0x20;
  }
}

static uint64_t aref_bits(const AReg &reg) {
  return (uint64_t(reg.valid) << (AREG_W + 1)) | (uint64_t(reg.fp) << AREG_W) | (reg.areg & (ARCH_REGS - 1));
}

void pack_dec_uop(uint32_t *words, int element, const DecUop &uop) {
  Packer p(words, element, DEC_UOP_W);
  p.put(FTAG_W, uop.ftag);
  p.put(CLASS_W, uop.cls);
  for (int s = 2; s >= 0; s--) p.put(AREF_W, aref_bits(uop.src[s]));
  p.put(AREF_W, aref_bits(uop.dst));
  p.put(1, uop.ckpt);
  p.put(1, uop.exc);
  p.put(CAUSE_W, uop.cause);
  p.put(PAYLOAD_W, uop.payload);
}

void pack_complete(uint32_t *words, int element, const Complete &cmp) {
  Packer p(words, element, COMPLETE_W);
  p.put(THREAD_W, cmp.thread);
  p.put(ROB_W, cmp.rob);
  p.put(SEQ_W, cmp.seq);
  p.put(1, cmp.exc);
  p.put(CAUSE_W, cmp.cause);
}

void pack_resolve(uint32_t *words, int element, const Resolve &res) {
  Packer p(words, element, RESOLVE_W);
  p.put(THREAD_W, res.thread);
  p.put(ROB_W, res.rob);
  p.put(SEQ_W, res.seq);
  p.put(CKPT_W, res.ckpt);
  p.put(1, res.mispredict);
  p.put(TARGET_W, res.target);
}

static uint64_t tag_bits(const Tag &tag) { return (uint64_t(tag.fp) << PREG_W) | tag.preg; }

static Tag tag_from(uint64_t bits) {
  Tag tag;
  tag.fp = (bits >> PREG_W) & 1;
  tag.preg = bits & ((1u << PREG_W) - 1);
  return tag;
}

void pack_late(uint32_t *words, int element, const Late &late) {
  Packer p(words, element, LATE_W);
  p.put(THREAD_W, late.thread);
  p.put(ROB_W, late.rob);
  p.put(SEQ_W, late.seq);
  p.put(1, late.exc);
  p.put(CAUSE_W, late.cause);
  p.put(1, late.tag_valid);
  p.put(TAG_W, tag_bits(late.tag));
}

Issue unpack_issue(const uint32_t *words, int element) {
  Unpacker u(words, element, ISSUE_W);
  Issue iss;
  iss.thread = u.take(THREAD_W);
  iss.rob = u.take(ROB_W);
  iss.seq = u.take(SEQ_W);
  iss.cls = u.take(CLASS_W);
  uint64_t valid = u.take(3);
  for (int s = 0; s < 3; s++) iss.src_valid[s] = (valid >> s) & 1;
  for (int s = 2; s >= 0; s--) iss.src_tag[s] = tag_from(u.take(TAG_W));
  iss.dst_valid = u.take(1);
  iss.dst_tag = tag_from(u.take(TAG_W));
  iss.ckpt = u.take(CKPT_W);
  iss.poison = u.take(NUM_SLOTS);
  iss.payload = u.take(PAYLOAD_W);
  return iss;
}

CommitPort unpack_commit(const uint32_t *words, int element) {
  Unpacker u(words, element, COMMIT_PORT_W);
  CommitPort cmt;
  cmt.thread = u.take(THREAD_W);
  cmt.rob = u.take(ROB_W);
  cmt.seq = u.take(SEQ_W);
  cmt.ftag = u.take(FTAG_W);
  cmt.dst_valid = u.take(1);
  cmt.dst_fp = u.take(1);
  cmt.dst_areg = u.take(AREG_W);
  cmt.dst_preg = u.take(PREG_W);
  cmt.is_load = u.take(1);
  cmt.is_store = u.take(1);
  return cmt;
}

FlushPort unpack_flush(const uint32_t *words, int element) {
  Unpacker u(words, element, FLUSH_PORT_W);
  FlushPort flush;
  flush.kind = u.take(2);
  flush.seq = u.take(SEQ_W);
  flush.ftag = u.take(FTAG_W);
  flush.redirect = u.take(1);
  flush.target = u.take(TARGET_W);
  return flush;
}

TrapPort unpack_trap(const uint32_t *words, int element) {
  Unpacker u(words, element, TRAP_PORT_W);
  TrapPort trap;
  trap.ftag = u.take(FTAG_W);
  trap.cause = u.take(CAUSE_W);
  return trap;
}

R1Slot unpack_r1_slot(const uint32_t *words, int element) {
  Unpacker u(words, element, R1_SLOT_W);
  R1Slot slot;
  slot.valid = u.take(1);
  slot.thread = u.take(THREAD_W);
  slot.second = u.take(1);
  slot.seq = u.take(SEQ_W);
  slot.ftag = u.take(FTAG_W);
  slot.cls = uint8_t(u.take(CLASS_W));
  u.take(4 * AREF_W);
  slot.ckpt_request = u.take(1);
  slot.dec_exc = u.take(1);
  u.take(CAUSE_W + PAYLOAD_W);
  slot.int_dst = u.take(1);
  slot.fp_dst = u.take(1);
  slot.is_load = u.take(1);
  slot.is_store = u.take(1);
  slot.needs_sched = u.take(1);
  slot.takes_ckpt = u.take(1);
  slot.ckpt = int(u.take(CKPT_W));
  slot.preg = int(u.take(PREG_W));
  slot.offer = int(u.take(SLOT_IDX_W));
  slot.rob = int(u.take(ROB_W));
  return slot;
}

}  // namespace gwtb
