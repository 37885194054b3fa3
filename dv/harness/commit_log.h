#pragma once

#include <cstdint>
#include <istream>
#include <stdexcept>
#include <string>
#include <vector>

namespace gw {

struct RegWrite {
  bool valid = false;
  uint8_t reg = 0;
  uint64_t value = 0;
};

struct CsrWrite {
  uint16_t csr = 0;
  uint64_t value = 0;
};

struct MemAccess {
  bool valid = false;
  uint64_t addr = 0;
  bool is_store = false;
  uint64_t store_data = 0;
  unsigned store_bytes = 0;
};

struct TrapInfo {
  bool valid = false;
  uint8_t cause = 0;
  uint64_t epc = 0;
  bool has_tval = false;
  uint64_t tval = 0;
};

// A trap record stands for the faulting instruction, which does not retire.
// Its pc is the epc. Its insn is rebuilt from the cause: the tval of an
// illegal instruction, ecall for an ecall, and the 32-bit ebreak for a
// breakpoint, because the log does not say which ebreak it was.
struct CommitRecord {
  uint64_t pc = 0;
  uint32_t insn = 0;
  unsigned privilege = 0;
  RegWrite int_write;
  RegWrite fp_write;
  std::vector<CsrWrite> csr_writes;
  MemAccess mem;
  TrapInfo trap;
};

class CommitLogError : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

std::vector<CommitRecord> parse_commit_log(std::istream &input, const std::string &name);
std::vector<CommitRecord> parse_commit_log(const std::string &path);

}  // namespace gw
