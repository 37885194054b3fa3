#include "tb_iss.h"

#include <cstring>
#include <fstream>
#include <iterator>
#include <stdexcept>

#include "commit_log.h"
#include "rv_decode.h"

namespace gwtb {

bool memory_shape(uint32_t insn, unsigned &size, bool &sign_extend, bool &nan_box) {
  sign_extend = false;
  nan_box = false;
  if ((insn & 3) != 3) {
    unsigned quadrant = insn & 3;
    unsigned funct3 = (insn >> 13) & 7;
    if (quadrant != 0 && quadrant != 2) return false;
    switch (funct3) {
      case 1:
      case 3:
      case 5:
      case 7:
        size = 8;
        return true;
      case 2:
        size = 4;
        sign_extend = true;
        return true;
      case 6:
        size = 4;
        return true;
      default:
        return false;
    }
  }
  unsigned opcode = insn & 0x7F;
  unsigned funct3 = (insn >> 12) & 7;
  switch (opcode) {
    case 0x03:
      size = 1u << (funct3 & 3);
      sign_extend = !(funct3 & 4);
      return true;
    case 0x07:
      size = funct3 == 2 ? 4 : 8;
      nan_box = funct3 == 2;
      return true;
    case 0x23:
    case 0x27:
      size = 1u << (funct3 & 3);
      return true;
    default:
      return false;
  }
}

IssProgram::IssProgram(const Config &cfg) {
  if (ARCH_REGS < 32) throw std::runtime_error("the ISS programs need 32 architectural registers per file");
  for (int t = 0; t < NUM_THREADS; t++) {
    if (!cfg.iss_logs[t].empty()) load(t, cfg.iss_logs[t]);
  }
}

static AReg aref(const gw::RegRef &ref) {
  AReg reg;
  reg.valid = ref.valid;
  reg.fp = ref.is_fp;
  reg.areg = ref.areg;
  return reg;
}

void IssProgram::load(int thread, const std::string &log_path) {
  std::vector<gw::CommitRecord> records = gw::parse_commit_log(log_path);
  std::string elf = log_path;
  if (elf.size() > 4 && elf.compare(elf.size() - 4, 4, ".log") == 0) elf.replace(elf.size() - 4, 4, ".elf");
  load_elf(thread, elf);

  uint64_t arch[2][ARCH_REGS] = {};
  unsigned privilege = gw::PRIV_M;
  for (size_t i = 0; i < records.size(); i++) {
    const gw::CommitRecord &rec = records[i];
    std::string where = log_path + " record " + std::to_string(i);

    // a trap record carries no privilege of its own, so it takes the mode of the last retired instruction
    if (!rec.trap.valid) privilege = rec.privilege;
    gw::DecodedUop dec = gw::rv_decode(rec.insn, privilege);
    ProgOp op;
    op.index = int64_t(i);
    op.pc = rec.pc;
    op.from_log = true;
    op.cls = uint8_t(dec.uop_class);
    for (int s = 0; s < 3; s++) op.src[s] = aref(dec.src[s]);
    op.dst = aref(dec.dst);
    op.ckpt = dec.checkpoint;
    for (int s = 0; s < 3; s++) {
      const AReg &src = op.src[s];
      op.exp_src[s] = src.valid ? arch[src.fp][src.areg] : 0;
    }

    if (rec.trap.valid) {
      op.cause = rec.trap.cause;
      if (dec.exception.valid) {
        if (dec.exception.cause != rec.trap.cause) {
          throw std::runtime_error(where + ": decoder gives cause " + std::to_string(dec.exception.cause) +
                                   ", the log " + std::to_string(rec.trap.cause));
        }
        op.dec_exc = true;
      } else {
        op.exec_exc = true;
      }
    } else if (dec.exception.valid) {
      throw std::runtime_error(where + ": decoder raises an exception for a retired instruction");
    }

    unsigned size = 8;
    bool sign_extend = false;
    bool nan_box = false;
    if (rec.mem.valid && memory_shape(rec.insn, size, sign_extend, nan_box)) {
      op.fixed_addr = true;
      op.addr = rec.mem.addr;
      op.size = rec.mem.is_store ? rec.mem.store_bytes : size;
      op.sign_extend = sign_extend;
      op.nan_box = nan_box;
      if ((op.cls == LOAD) == rec.mem.is_store || (op.cls != LOAD && op.cls != STORE)) {
        throw std::runtime_error(where + ": memory access does not match class " + class_name(op.cls));
      }
    }

    if (!rec.trap.valid) {
      const gw::RegWrite *write = rec.int_write.valid ? &rec.int_write : rec.fp_write.valid ? &rec.fp_write : nullptr;
      bool fp = !rec.int_write.valid && rec.fp_write.valid;
      if (write) {
        arch[fp][write->reg] = write->value;
        op.exp_result = write->value;
        if (!has_dst(op.dst) || op.dst.fp != fp || op.dst.areg != write->reg) {
          throw std::runtime_error(where + ": log writes " + (fp ? "f" : "x") + std::to_string(write->reg) +
                                   ", decoder destination differs");
        }
      } else if (has_dst(op.dst)) {
        // the log prints every register write, so a destination without one is a decoder error
        throw std::runtime_error(where + ": decoder gives a destination the log does not write");
      }
    }
    ops_[thread].push_back(op);
  }
}

void IssProgram::load_elf(int thread, const std::string &path) {
  std::ifstream file(path, std::ios::binary);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < 64 || std::memcmp(data.data(), "\x7f" "ELF", 4) != 0 || data[4] != 2) {
    throw std::runtime_error(path + " is not a 64-bit ELF file");
  }
  auto read = [&](size_t offset, int bytes) {
    uint64_t value = 0;
    for (int b = 0; b < bytes; b++) value |= uint64_t(data.at(offset + b)) << (8 * b);
    return value;
  };
  uint64_t phoff = read(0x20, 8);
  unsigned phentsize = unsigned(read(0x36, 2));
  unsigned phnum = unsigned(read(0x38, 2));
  for (unsigned i = 0; i < phnum; i++) {
    size_t header = phoff + size_t(i) * phentsize;
    if (read(header, 4) != 1) continue;
    uint64_t offset = read(header + 8, 8);
    uint64_t addr = read(header + 24, 8);
    uint64_t filesz = read(header + 32, 8);
    uint64_t memsz = read(header + 40, 8);
    std::vector<uint8_t> bytes(memsz, 0);
    for (uint64_t b = 0; b < filesz; b++) bytes[b] = data.at(offset + b);
    image_[thread][addr] = std::move(bytes);
  }
}

uint8_t IssProgram::initial_mem(int thread, uint64_t addr) {
  auto &image = image_[thread];
  auto found = image.upper_bound(addr);
  if (found == image.begin()) return 0;
  --found;
  uint64_t offset = addr - found->first;
  return offset < found->second.size() ? found->second[offset] : 0;
}

bool IssProgram::fetch(int thread, int64_t index, ProgOp &op) {
  if (index < 0 || size_t(index) >= ops_[thread].size()) return false;
  op = ops_[thread][index];
  return true;
}

}  // namespace gwtb
