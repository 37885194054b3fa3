#include "tb_program.h"

#include <algorithm>
#include <iterator>

#include "tb_caps.h"

namespace gwtb {

uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

int Rng::pick(const int *weights, int count) {
  int total = 0;
  for (int i = 0; i < count; i++) total += weights[i];
  int roll = range(0, total - 1);
  for (int i = 0; i < count; i++) {
    if (roll < weights[i]) return i;
    roll -= weights[i];
  }
  return count - 1;
}

bool has_dst(const AReg &dst) { return dst.valid && (dst.fp || dst.areg != 0); }

uint64_t op_result(int thread, uint64_t key, int cls, const AReg src_reg[3], const uint64_t src[3]) {
  uint64_t h = mix64(key ^ (uint64_t(thread) << 56) ^ (uint64_t(cls) << 48));
  for (int s = 0; s < 3; s++) {
    if (src_reg[s].valid) h = mix64(h ^ src[s] ^ uint64_t(s));
  }
  return h;
}

uint64_t op_offset(uint64_t base, uint64_t imm, unsigned size) {
  return ((base + imm) & (MEM_BYTES - 1)) & ~uint64_t(size - 1);
}

uint64_t initial_reg_value(int thread, bool fp, int areg) {
  if (!fp && areg == 0) return 0;
  return mix64(0x5EED000000000000ull ^ (uint64_t(thread) << 8) ^ (uint64_t(fp) << 5) ^ uint64_t(areg));
}

uint8_t initial_mem_byte(int thread, uint64_t offset) {
  return uint8_t(mix64(0x3E3000000000000ull ^ (uint64_t(thread) << 16) ^ offset));
}

static AReg int_reg(Rng &rng, const Config &cfg) {
  AReg reg;
  reg.valid = true;
  reg.areg = rng.range(0, cfg.reg_window);
  return reg;
}

static AReg fp_reg(Rng &rng) {
  AReg reg;
  reg.valid = true;
  reg.fp = true;
  reg.areg = rng.range(0, ARCH_REGS - 1);
  return reg;
}

void random_op(Rng &rng, const Config &cfg, ProgOp &op, bool junk, int cls) {
  op.cls = cls >= 0 ? cls : rng.pick(cfg.weight, 8);
  for (auto &src : op.src) src = AReg();
  op.dst = AReg();
  op.ckpt = false;
  op.size = 8;
  op.imm = rng.next();
  switch (op.cls) {
    case ALU:
      op.src[0] = int_reg(rng, cfg);
      if (rng.chance(0.8)) op.src[1] = int_reg(rng, cfg);
      op.dst = int_reg(rng, cfg);
      break;
    case BRANCH:
      op.src[0] = int_reg(rng, cfg);
      op.src[1] = int_reg(rng, cfg);
      op.ckpt = rng.chance(cfg.p_ckpt);
      if (rng.chance(0.2)) op.dst = int_reg(rng, cfg);
      break;
    case MUL:
    case DIV:
      op.src[0] = int_reg(rng, cfg);
      op.src[1] = int_reg(rng, cfg);
      op.dst = int_reg(rng, cfg);
      break;
    case LOAD:
      op.src[0] = int_reg(rng, cfg);
      op.dst = rng.chance(0.2) ? fp_reg(rng) : int_reg(rng, cfg);
      op.size = 1u << rng.range(0, 3);
      break;
    case STORE:
      op.src[0] = int_reg(rng, cfg);
      op.src[1] = rng.chance(0.2) ? fp_reg(rng) : int_reg(rng, cfg);
      op.size = 1u << rng.range(0, 3);
      break;
    case FPU:
      op.src[0] = rng.chance(0.1) ? int_reg(rng, cfg) : fp_reg(rng);
      if (rng.chance(0.8)) op.src[1] = fp_reg(rng);
      if (rng.chance(0.2)) op.src[2] = fp_reg(rng);
      op.dst = rng.chance(cfg.p_fp_dst_int) ? int_reg(rng, cfg) : fp_reg(rng);
      break;
    default:
      op.src[0] = fp_reg(rng);
      op.src[1] = fp_reg(rng);
      op.dst = fp_reg(rng);
      break;
  }
  double p_exc = junk ? cfg.p_junk_exc : cfg.p_dec_exc;
  op.dec_exc = rng.chance(p_exc);
  op.exec_exc = !op.dec_exc && op.cls != BRANCH && rng.chance(junk ? cfg.p_junk_exc : cfg.p_exec_exc);
  op.cause = (op.dec_exc || op.exec_exc) ? rng.range(1, 15) : 0;
}

void ProgramState::reset(int thread) {
  for (int f = 0; f < 2; f++) {
    for (int a = 0; a < ARCH_REGS; a++) reg[f][a] = initial_reg_value(thread, f, a);
  }
  mem.assign(MEM_BYTES, 0);
  for (int b = 0; b < MEM_BYTES; b++) mem[b] = initial_mem_byte(thread, b);
}

void ProgramState::evaluate(int thread, ProgOp &op) {
  for (int s = 0; s < 3; s++) op.exp_src[s] = op.src[s].valid ? reg[op.src[s].fp][op.src[s].areg] : 0;
  if (op.dec_exc || op.exec_exc) return;

  uint64_t offset = op_offset(op.exp_src[0], op.imm, op.size);
  if (op.cls == LOAD) {
    uint64_t value = 0;
    for (unsigned b = 0; b < op.size; b++) value |= uint64_t(mem[offset + b]) << (8 * b);
    op.exp_result = value;
  } else if (op.cls == STORE) {
    for (unsigned b = 0; b < op.size; b++) mem[offset + b] = uint8_t(op.exp_src[1] >> (8 * b));
  } else {
    op.exp_result = op_result(thread, uint64_t(op.index), op.cls, op.src, op.exp_src);
  }
  if (has_dst(op.dst)) reg[op.dst.fp][op.dst.areg] = op.exp_result;
}

RandomProgram::RandomProgram(const Config &cfg) : cfg_(cfg) {
  for (int t = 0; t < NUM_THREADS; t++) tcfg_[t] = thread_config(cfg, t);
  reset();
}

void RandomProgram::reset() {
  generation_++;
  for (int t = 0; t < NUM_THREADS; t++) {
    rng_[t] = Rng(mix64(cfg_.seed * 131 + t * 7 + generation_ * 1000003));
    ops_[t].clear();
    state_[t].reset(t);
  }
}

void RandomProgram::generate(int thread) {
  ProgOp op;
  op.index = int64_t(ops_[thread].size());
  Rng &rng = rng_[thread];
  const Config &cfg = tcfg_[thread];

  // branch quads: four branches, or three and one other micro-op in a random place
  if (op.index % RENAME_WIDTH == 0) {
    branch_quad_[thread] = 0;
    if (rng.chance(cfg.p_branch_group)) {
      branch_quad_[thread] = 0xF;
      if (rng.chance(0.5)) branch_quad_[thread] &= uint8_t(~(1u << rng.range(0, RENAME_WIDTH - 1)));
    }
  }
  int place = int(op.index % RENAME_WIDTH);
  if ((branch_quad_[thread] >> place) & 1) {
    random_op(rng, cfg, op, false, BRANCH);
    op.ckpt = true;
  } else if (branch_quad_[thread]) {
    int others[8];
    std::copy(std::begin(cfg.weight), std::end(cfg.weight), others);
    others[BRANCH] = 0;
    random_op(rng, cfg, op, false, rng.pick(others, 8));
  } else {
    random_op(rng, cfg, op, false);
  }
  if (((cfg_.chain_mask >> thread) & 1) && op.index % tcfg_[thread].chain_every == 0) {
    // each load's address comes from the previous load
    op = ProgOp();
    op.index = int64_t(ops_[thread].size());
    op.cls = LOAD;
    op.src[0] = {true, false, 5};
    op.dst = {true, false, 5};
    op.imm = rng_[thread].next();
    op.chain = true;
  }

  state_[thread].evaluate(thread, op);
  ops_[thread].push_back(op);
}

bool RandomProgram::fetch(int thread, int64_t index, ProgOp &op) {
  if (index < 0 || uint64_t(index) >= cfg_.program_length) return false;
  while (int64_t(ops_[thread].size()) <= index) generate(thread);
  op = ops_[thread][index];
  return true;
}

}  // namespace gwtb
