#pragma once

#include <cstdint>

namespace gw {

enum class UopClass : uint8_t {
  ALU = 0,
  BRANCH = 1,
  MUL = 2,
  DIV = 3,
  LOAD = 4,
  STORE = 5,
  FPU = 6,
  FDIV = 7,
};

enum Privilege : unsigned { PRIV_U = 0, PRIV_S = 1, PRIV_M = 3 };

enum ExceptionCause : uint8_t {
  CAUSE_ILLEGAL_INSTRUCTION = 2,
  CAUSE_BREAKPOINT = 3,
  CAUSE_USER_ECALL = 8,
  CAUSE_MACHINE_ECALL = 11,
};

struct RegRef {
  bool valid = false;
  bool is_fp = false;
  uint8_t areg = 0;
};

struct DecodeException {
  bool valid = false;
  uint8_t cause = 0;
};

// sources in rs1, rs2, rs3 order, a store has its base before its data
struct DecodedUop {
  UopClass uop_class = UopClass::ALU;
  RegRef src[3];
  RegRef dst;
  bool checkpoint = false;
  DecodeException exception;
  unsigned length = 4;
};

// insn holds a compressed instruction in its low 16 bits
DecodedUop rv_decode(uint32_t insn, unsigned privilege = PRIV_M);

const char *uop_class_name(UopClass uop_class);

}  // namespace gw
