#include "commit_log.h"

#include <fstream>
#include <map>
#include <sstream>

namespace gw {

namespace {

const std::map<std::string, uint8_t> &trap_causes() {
  static const std::map<std::string, uint8_t> causes = {
      {"trap_instruction_address_misaligned", 0},
      {"trap_instruction_access_fault", 1},
      {"trap_illegal_instruction", 2},
      {"trap_breakpoint", 3},
      {"trap_load_address_misaligned", 4},
      {"trap_load_access_fault", 5},
      {"trap_store_address_misaligned", 6},
      {"trap_store_access_fault", 7},
      {"trap_user_ecall", 8},
      {"trap_supervisor_ecall", 9},
      {"trap_virtual_supervisor_ecall", 10},
      {"trap_machine_ecall", 11},
      {"trap_instruction_page_fault", 12},
      {"trap_load_page_fault", 13},
      {"trap_store_page_fault", 15},
  };
  return causes;
}

class LineParser {
 public:
  LineParser(const std::string &line, const std::string &where) : where_(where) {
    std::istringstream stream(line);
    for (std::string token; stream >> token;) tokens_.push_back(token);
  }

  [[noreturn]] void fail(const std::string &why) const { throw CommitLogError(where_ + ": " + why); }

  size_t size() const { return tokens_.size(); }
  const std::string &at(size_t index) const {
    if (index >= tokens_.size()) fail("line ends early");
    return tokens_[index];
  }

  uint64_t hex(size_t index, unsigned *digits = nullptr) const {
    const std::string &token = at(index);
    if (token.size() < 3 || token.size() > 18 || token.compare(0, 2, "0x") != 0) fail("bad number '" + token + "'");
    uint64_t value = 0;
    for (size_t position = 2; position < token.size(); ++position) {
      char c = token[position];
      unsigned nibble;
      if (c >= '0' && c <= '9')
        nibble = c - '0';
      else if (c >= 'a' && c <= 'f')
        nibble = c - 'a' + 10;
      else
        fail("bad number '" + token + "'");
      value = value << 4 | nibble;
    }
    if (digits) *digits = token.size() - 2;
    return value;
  }

  unsigned reg(const std::string &token) const {
    if (token.size() < 2 || token.size() > 3) fail("bad register '" + token + "'");
    unsigned number = 0;
    for (size_t position = 1; position < token.size(); ++position) {
      if (token[position] < '0' || token[position] > '9') fail("bad register '" + token + "'");
      number = number * 10 + (token[position] - '0');
    }
    if (number > 31) fail("bad register '" + token + "'");
    return number;
  }

 private:
  std::string where_;
  std::vector<std::string> tokens_;
};

uint32_t trap_insn(const TrapInfo &trap) {
  switch (trap.cause) {
    case 2:
      return static_cast<uint32_t>(trap.tval);
    case 3:
      return 0x00100073;
    case 8:
    case 9:
    case 11:
      return 0x00000073;
  }
  return 0;
}

void parse_retire(const LineParser &line, CommitRecord &record) {
  const std::string &privilege = line.at(2);
  if (privilege.size() != 1 || privilege[0] < '0' || privilege[0] > '3') line.fail("bad privilege '" + privilege + "'");
  record.privilege = privilege[0] - '0';
  record.pc = line.hex(3);

  const std::string &word = line.at(4);
  if (word.size() < 4 || word.front() != '(' || word.back() != ')') line.fail("bad instruction '" + word + "'");
  unsigned digits = 0;
  LineParser inner(word.substr(1, word.size() - 2), "");
  record.insn = static_cast<uint32_t>(inner.hex(0, &digits));
  if (digits != (((record.insn & 3) == 3) ? 8 : 4)) line.fail("instruction width does not match '" + word + "'");

  for (size_t index = 5; index < line.size();) {
    const std::string &token = line.at(index);
    if (token == "mem") {
      if (record.mem.valid) line.fail("second memory access");
      record.mem.valid = true;
      record.mem.addr = line.hex(index + 1);
      index += 2;
      if (index < line.size() && line.at(index).compare(0, 2, "0x") == 0) {
        unsigned data_digits = 0;
        record.mem.is_store = true;
        record.mem.store_data = line.hex(index, &data_digits);
        if (data_digits != 2 && data_digits != 4 && data_digits != 8 && data_digits != 16)
          line.fail("bad store data width");
        record.mem.store_bytes = data_digits / 2;
        ++index;
      }
    } else if (token[0] == 'x' || token[0] == 'f') {
      RegWrite &write = token[0] == 'x' ? record.int_write : record.fp_write;
      if (write.valid) line.fail("second register write of one file");
      write.valid = true;
      write.reg = static_cast<uint8_t>(line.reg(token));
      write.value = line.hex(index + 1);
      index += 2;
    } else if (token[0] == 'c' && token.find('_') != std::string::npos) {
      CsrWrite write;
      size_t underscore = token.find('_');
      std::string number = token.substr(1, underscore - 1);
      if (number.empty() || number.size() > 4 || number.find_first_not_of("0123456789") != std::string::npos)
        line.fail("bad csr '" + token + "'");
      write.csr = static_cast<uint16_t>(std::stoul(number));
      write.value = line.hex(index + 1);
      record.csr_writes.push_back(write);
      index += 2;
    } else {
      line.fail("unknown field '" + token + "'");
    }
  }
}

}  // namespace

std::vector<CommitRecord> parse_commit_log(std::istream &input, const std::string &name) {
  std::vector<CommitRecord> records;
  std::string text;
  for (unsigned number = 1; std::getline(input, text); ++number) {
    LineParser line(text, name + ":" + std::to_string(number));
    if (line.at(0) != "core" || line.at(1).empty() || line.at(1).back() != ':')
      line.fail("not a commit log line");

    if (line.at(2) == "exception") {
      const std::string &trap_name = line.at(3);
      auto cause = trap_causes().find(trap_name.substr(0, trap_name.size() - 1));
      if (trap_name.back() != ',' || cause == trap_causes().end()) line.fail("unknown trap '" + trap_name + "'");
      if (line.at(4) != "epc" || line.size() != 6) line.fail("bad exception line");
      CommitRecord record;
      record.trap.valid = true;
      record.trap.cause = cause->second;
      record.trap.epc = line.hex(5);
      record.pc = record.trap.epc;
      record.insn = trap_insn(record.trap);
      records.push_back(record);
    } else if (line.at(2) == "tval") {
      if (line.size() != 4) line.fail("bad tval line");
      if (records.empty() || !records.back().trap.valid || records.back().trap.has_tval)
        line.fail("tval without an exception");
      TrapInfo &trap = records.back().trap;
      trap.has_tval = true;
      trap.tval = line.hex(3);
      records.back().insn = trap_insn(trap);
      if (trap.cause == 2 && (trap.tval & 3) != 3) records.back().insn &= 0xffff;
    } else {
      CommitRecord record;
      parse_retire(line, record);
      records.push_back(record);
    }
  }
  return records;
}

std::vector<CommitRecord> parse_commit_log(const std::string &path) {
  std::ifstream input(path);
  if (!input) throw CommitLogError(path + ": cannot open");
  return parse_commit_log(input, path);
}

}  // namespace gw
