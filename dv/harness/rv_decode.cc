#include "rv_decode.h"

namespace gw {

namespace {

uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}

RegRef xreg(uint32_t areg) { return RegRef{true, false, static_cast<uint8_t>(areg)}; }
RegRef freg(uint32_t areg) { return RegRef{true, true, static_cast<uint8_t>(areg)}; }
RegRef xdst(uint32_t areg) { return areg ? xreg(areg) : RegRef{}; }

DecodedUop make(UopClass uop_class, RegRef dst, RegRef src0 = {}, RegRef src1 = {}, RegRef src2 = {}) {
  DecodedUop uop;
  uop.uop_class = uop_class;
  uop.dst = dst;
  uop.src[0] = src0;
  uop.src[1] = src1;
  uop.src[2] = src2;
  return uop;
}

DecodedUop fault(uint8_t cause, unsigned length) {
  DecodedUop uop;
  uop.exception = DecodeException{true, cause};
  uop.length = length;
  return uop;
}

DecodedUop illegal(unsigned length) { return fault(CAUSE_ILLEGAL_INSTRUCTION, length); }

DecodedUop branch(RegRef dst, RegRef src0, RegRef src1, bool checkpoint) {
  DecodedUop uop = make(UopClass::BRANCH, dst, src0, src1);
  uop.checkpoint = checkpoint;
  return uop;
}

bool valid_rm(uint32_t rm) { return rm <= 4 || rm == 7; }

DecodedUop decode_system(uint32_t insn, unsigned privilege) {
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t rs1 = bits(insn, 19, 15);
  uint32_t csr = bits(insn, 31, 20);
  if (funct3 == 0) {
    switch (insn) {
      case 0x00000073:
        return fault(static_cast<uint8_t>(CAUSE_USER_ECALL + privilege), 4);
      case 0x00100073:
        return fault(CAUSE_BREAKPOINT, 4);
      case 0x30200073:
        return privilege == PRIV_M ? make(UopClass::ALU, {}) : illegal(4);
      case 0x10200073:
        return privilege >= PRIV_S ? make(UopClass::ALU, {}) : illegal(4);
      case 0x10500073:
        return make(UopClass::ALU, {});
    }
    if (bits(insn, 31, 25) == 0x09 && rd == 0 && privilege >= PRIV_S)
      return make(UopClass::ALU, {}, xreg(rs1), xreg(bits(insn, 24, 20)));
    return illegal(4);
  }
  if (funct3 == 4) return illegal(4);

  // read-only and privilege checks of the csr address
  bool writes = (funct3 & 3) == 1 || rs1 != 0;
  if ((writes && bits(csr, 11, 10) == 3) || bits(csr, 9, 8) > privilege) return illegal(4);
  return make(UopClass::ALU, xdst(rd), funct3 < 4 ? xreg(rs1) : RegRef{});
}

DecodedUop decode_fp(uint32_t insn) {
  uint32_t funct7 = bits(insn, 31, 25);
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t rs1 = bits(insn, 19, 15);
  uint32_t rs2 = bits(insn, 24, 20);
  if (bits(funct7, 1, 0) > 1) return illegal(4);
  bool rm_ok = valid_rm(funct3);
  switch (funct7 >> 2) {
    case 0x00:
    case 0x01:
    case 0x02:
      if (!rm_ok) break;
      return make(UopClass::FPU, freg(rd), freg(rs1), freg(rs2));
    case 0x03:
      if (!rm_ok) break;
      return make(UopClass::FDIV, freg(rd), freg(rs1), freg(rs2));
    case 0x0b:
      if (!rm_ok || rs2) break;
      return make(UopClass::FDIV, freg(rd), freg(rs1));
    case 0x04:
      if (funct3 > 2) break;
      return make(UopClass::FPU, freg(rd), freg(rs1), freg(rs2));
    case 0x05:
      if (funct3 > 1) break;
      return make(UopClass::FPU, freg(rd), freg(rs1), freg(rs2));
    case 0x08:
      if (!rm_ok || rs2 > 1 || rs2 == (funct7 & 1)) break;
      return make(UopClass::FPU, freg(rd), freg(rs1));
    case 0x14:
      if (funct3 > 2) break;
      return make(UopClass::FPU, xdst(rd), freg(rs1), freg(rs2));
    case 0x18:
      if (!rm_ok || rs2 > 3) break;
      return make(UopClass::FPU, xdst(rd), freg(rs1));
    case 0x1a:
      if (!rm_ok || rs2 > 3) break;
      return make(UopClass::FPU, freg(rd), xreg(rs1));
    case 0x1c:
      if (funct3 > 1 || rs2) break;
      return make(UopClass::FPU, xdst(rd), freg(rs1));
    case 0x1e:
      if (funct3 || rs2) break;
      return make(UopClass::FPU, freg(rd), xreg(rs1));
  }
  return illegal(4);
}

DecodedUop decode32(uint32_t insn, unsigned privilege) {
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t funct7 = bits(insn, 31, 25);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t rs1 = bits(insn, 19, 15);
  uint32_t rs2 = bits(insn, 24, 20);
  switch (bits(insn, 6, 0)) {
    case 0x03:
      if (funct3 == 7) break;
      return make(UopClass::LOAD, xdst(rd), xreg(rs1));
    case 0x07:
      if (funct3 != 2 && funct3 != 3) break;
      return make(UopClass::LOAD, freg(rd), xreg(rs1));
    case 0x0f:
      if (funct3 > 1) break;
      return make(UopClass::ALU, {});
    case 0x13:
      if (funct3 == 1 && bits(insn, 31, 26) != 0) break;
      if (funct3 == 5 && (bits(insn, 31, 26) & 0x2f) != 0) break;
      return make(UopClass::ALU, xdst(rd), xreg(rs1));
    case 0x17:
    case 0x37:
      return make(UopClass::ALU, xdst(rd));
    case 0x1b:
      if (funct3 == 0) return make(UopClass::ALU, xdst(rd), xreg(rs1));
      if ((funct3 == 1 && funct7 == 0) || (funct3 == 5 && (funct7 & 0x5f) == 0))
        return make(UopClass::ALU, xdst(rd), xreg(rs1));
      break;
    case 0x23:
      if (funct3 > 3) break;
      return make(UopClass::STORE, {}, xreg(rs1), xreg(rs2));
    case 0x27:
      if (funct3 != 2 && funct3 != 3) break;
      return make(UopClass::STORE, {}, xreg(rs1), freg(rs2));
    case 0x33:
      if (funct7 == 1)
        return make(funct3 < 4 ? UopClass::MUL : UopClass::DIV, xdst(rd), xreg(rs1), xreg(rs2));
      if (funct7 == 0 || (funct7 == 0x20 && (funct3 == 0 || funct3 == 5)))
        return make(UopClass::ALU, xdst(rd), xreg(rs1), xreg(rs2));
      break;
    case 0x3b:
      if (funct7 == 1 && (funct3 == 0 || funct3 >= 4))
        return make(funct3 == 0 ? UopClass::MUL : UopClass::DIV, xdst(rd), xreg(rs1), xreg(rs2));
      if ((funct7 == 0 && (funct3 == 0 || funct3 == 1 || funct3 == 5)) ||
          (funct7 == 0x20 && (funct3 == 0 || funct3 == 5)))
        return make(UopClass::ALU, xdst(rd), xreg(rs1), xreg(rs2));
      break;
    case 0x43:
    case 0x47:
    case 0x4b:
    case 0x4f:
      if (bits(insn, 26, 25) > 1 || !valid_rm(funct3)) break;
      return make(UopClass::FPU, freg(rd), freg(rs1), freg(rs2), freg(bits(insn, 31, 27)));
    case 0x53:
      return decode_fp(insn);
    case 0x63:
      if (funct3 == 2 || funct3 == 3) break;
      return branch({}, xreg(rs1), xreg(rs2), true);
    case 0x67:
      if (funct3 != 0) break;
      return branch(xdst(rd), xreg(rs1), {}, true);
    case 0x6f:
      return branch(xdst(rd), {}, {}, false);
    case 0x73:
      return decode_system(insn, privilege);
  }
  return illegal(4);
}

DecodedUop decode16(uint32_t insn) {
  uint32_t funct3 = bits(insn, 15, 13);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t rs2 = bits(insn, 6, 2);
  uint32_t rd_short = 8 + bits(insn, 4, 2);
  uint32_t rs1_short = 8 + bits(insn, 9, 7);
  bool bit12 = bits(insn, 12, 12);
  DecodedUop uop = illegal(2);
  switch (bits(insn, 1, 0) << 3 | funct3) {
    // quadrant 0
    case 000:
      if (bits(insn, 12, 5) != 0) uop = make(UopClass::ALU, xreg(rd_short), xreg(2));
      break;
    case 001:
      uop = make(UopClass::LOAD, freg(rd_short), xreg(rs1_short));
      break;
    case 002:
    case 003:
      uop = make(UopClass::LOAD, xreg(rd_short), xreg(rs1_short));
      break;
    case 005:
      uop = make(UopClass::STORE, {}, xreg(rs1_short), freg(rd_short));
      break;
    case 006:
    case 007:
      uop = make(UopClass::STORE, {}, xreg(rs1_short), xreg(rd_short));
      break;

    // quadrant 1
    case 010:
      uop = make(UopClass::ALU, xdst(rd), xreg(rd));
      break;
    case 011:
      if (rd) uop = make(UopClass::ALU, xdst(rd), xreg(rd));
      break;
    case 012:
      uop = make(UopClass::ALU, xdst(rd));
      break;
    case 013:
      if (bit12 || rs2) uop = rd == 2 ? make(UopClass::ALU, xreg(2), xreg(2)) : make(UopClass::ALU, xdst(rd));
      break;
    case 014:
      if (bits(insn, 11, 10) != 3)
        uop = make(UopClass::ALU, xreg(rs1_short), xreg(rs1_short));
      else if (!bit12 || bits(insn, 6, 5) < 2)
        uop = make(UopClass::ALU, xreg(rs1_short), xreg(rs1_short), xreg(rd_short));
      break;
    case 015:
      uop = branch({}, {}, {}, false);
      break;
    case 016:
    case 017:
      uop = branch({}, xreg(rs1_short), {}, true);
      break;

    // quadrant 2
    case 020:
      uop = make(UopClass::ALU, xdst(rd), xreg(rd));
      break;
    case 021:
      uop = make(UopClass::LOAD, freg(rd), xreg(2));
      break;
    case 022:
    case 023:
      if (rd) uop = make(UopClass::LOAD, xreg(rd), xreg(2));
      break;
    case 024:
      if (!bit12 && rs2 == 0) {
        if (rd) uop = branch({}, xreg(rd), {}, true);
      } else if (!bit12) {
        uop = make(UopClass::ALU, xdst(rd), xreg(rs2));
      } else if (rd == 0 && rs2 == 0) {
        uop = fault(CAUSE_BREAKPOINT, 2);
      } else if (rs2 == 0) {
        uop = branch(xreg(1), xreg(rd), {}, true);
      } else {
        uop = make(UopClass::ALU, xdst(rd), xreg(rd), xreg(rs2));
      }
      break;
    case 025:
      uop = make(UopClass::STORE, {}, xreg(2), freg(rs2));
      break;
    case 026:
    case 027:
      uop = make(UopClass::STORE, {}, xreg(2), xreg(rs2));
      break;
  }
  uop.length = 2;
  return uop;
}

}  // namespace

DecodedUop rv_decode(uint32_t insn, unsigned privilege) {
  if ((insn & 3) != 3) return decode16(insn & 0xffff);
  if (bits(insn, 4, 2) == 7) return illegal(4);
  return decode32(insn, privilege);
}

const char *uop_class_name(UopClass uop_class) {
  static const char *const names[] = {"ALU", "BRANCH", "MUL", "DIV", "LOAD", "STORE", "FPU", "FDIV"};
  return names[static_cast<unsigned>(uop_class)];
}

}  // namespace gw
