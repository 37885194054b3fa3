#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <map>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "commit_log.h"
#include "rv_decode.h"

using gw::DecodedUop;
using gw::RegRef;
using gw::UopClass;

namespace {

struct Case {
  const char *assembly;
  UopClass uop_class;
  const char *sources;
  const char *dst;
  bool checkpoint;
  int cause;
};

constexpr UopClass ALU = UopClass::ALU, BRANCH = UopClass::BRANCH, MUL = UopClass::MUL, DIV = UopClass::DIV,
                   LOAD = UopClass::LOAD, STORE = UopClass::STORE, FPU = UopClass::FPU, FDIV = UopClass::FDIV;

// expected fields are written from the instruction set manual
const Case CASES[] = {
    {"add x5, x6, x7", ALU, "x6 x7", "x5", false, -1},
    {"sub x31, x1, x2", ALU, "x1 x2", "x31", false, -1},
    {"sraw x10, x11, x12", ALU, "x11 x12", "x10", false, -1},
    {"addi x1, x0, 10", ALU, "x0", "x1", false, -1},
    {"addi x0, x0, 0", ALU, "x0", "-", false, -1},
    {"srai x3, x4, 63", ALU, "x4", "x3", false, -1},
    {"slliw x3, x4, 31", ALU, "x4", "x3", false, -1},
    {"lui x7, 0x12345", ALU, "", "x7", false, -1},
    {"auipc x8, 0", ALU, "", "x8", false, -1},
    {"fence", ALU, "", "-", false, -1},
    {"fence.i", ALU, "", "-", false, -1},
    {"csrrw x5, mscratch, x6", ALU, "x6", "x5", false, -1},
    {"csrrsi x0, mstatus, 8", ALU, "", "-", false, -1},
    {"csrr x9, cycle", ALU, "x0", "x9", false, -1},
    {"mret", ALU, "", "-", false, -1},
    {"mul x1, x2, x3", MUL, "x2 x3", "x1", false, -1},
    {"mulhsu x1, x2, x3", MUL, "x2 x3", "x1", false, -1},
    {"mulw x1, x2, x3", MUL, "x2 x3", "x1", false, -1},
    {"div x4, x5, x6", DIV, "x5 x6", "x4", false, -1},
    {"remuw x4, x5, x6", DIV, "x5 x6", "x4", false, -1},
    {"beq x1, x2, .", BRANCH, "x1 x2", "-", true, -1},
    {"bgeu x3, x0, .", BRANCH, "x3 x0", "-", true, -1},
    {"jal x1, .", BRANCH, "", "x1", false, -1},
    {"jal x0, .", BRANCH, "", "-", false, -1},
    {"jalr x1, 8(x5)", BRANCH, "x5", "x1", true, -1},
    {"jalr x0, 0(x1)", BRANCH, "x1", "-", true, -1},
    {"lb x5, -1(x6)", LOAD, "x6", "x5", false, -1},
    {"lwu x5, 4(x6)", LOAD, "x6", "x5", false, -1},
    {"ld x0, 0(x2)", LOAD, "x2", "-", false, -1},
    {"flw f1, 0(x2)", LOAD, "x2", "f1", false, -1},
    {"fld f0, 8(x2)", LOAD, "x2", "f0", false, -1},
    {"sb x5, 0(x6)", STORE, "x6 x5", "-", false, -1},
    {"sd x0, 16(x2)", STORE, "x2 x0", "-", false, -1},
    {"fsw f3, 0(x4)", STORE, "x4 f3", "-", false, -1},
    {"fsd f31, 8(x4)", STORE, "x4 f31", "-", false, -1},
    {"fadd.s f1, f2, f3", FPU, "f2 f3", "f1", false, -1},
    {"fsub.d f1, f2, f3, rtz", FPU, "f2 f3", "f1", false, -1},
    {"fmul.d f4, f5, f6", FPU, "f5 f6", "f4", false, -1},
    {"fmadd.s f1, f2, f3, f4", FPU, "f2 f3 f4", "f1", false, -1},
    {"fnmsub.d f31, f30, f29, f28", FPU, "f30 f29 f28", "f31", false, -1},
    {"fdiv.s f1, f2, f3", FDIV, "f2 f3", "f1", false, -1},
    {"fsqrt.d f7, f8", FDIV, "f8", "f7", false, -1},
    {"fsgnjx.d f1, f2, f3", FPU, "f2 f3", "f1", false, -1},
    {"fmax.s f1, f2, f3", FPU, "f2 f3", "f1", false, -1},
    {"fcvt.s.d f1, f2", FPU, "f2", "f1", false, -1},
    {"fcvt.d.s f1, f2", FPU, "f2", "f1", false, -1},
    {"fcvt.w.d x5, f2, rtz", FPU, "f2", "x5", false, -1},
    {"fcvt.lu.s x5, f2", FPU, "f2", "x5", false, -1},
    {"fcvt.d.l f5, x6", FPU, "x6", "f5", false, -1},
    {"fcvt.s.wu f5, x6", FPU, "x6", "f5", false, -1},
    {"fmv.x.w x1, f1", FPU, "f1", "x1", false, -1},
    {"fmv.d.x f1, x1", FPU, "x1", "f1", false, -1},
    {"feq.d x1, f2, f3", FPU, "f2 f3", "x1", false, -1},
    {"flt.s x0, f2, f3", FPU, "f2 f3", "-", false, -1},
    {"fclass.d x9, f10", FPU, "f10", "x9", false, -1},
    {"ecall", ALU, "", "-", false, 11},
    {"ebreak", ALU, "", "-", false, 3},
    {"unimp", ALU, "", "-", false, 2},
    {"csrw cycle, x1", ALU, "", "-", false, 2},
    {".word 0x0000707f", ALU, "", "-", false, 2},
    {"lr.d x1, (x2)", ALU, "", "-", false, 2},
    {"amoadd.w x1, x2, (x3)", ALU, "", "-", false, 2},
    {".word 0x0000000b", ALU, "", "-", false, 2},
    {".word 0x0000301f", ALU, "", "-", false, 2},
    {"c.addi4spn x8, x2, 16", ALU, "x2", "x8", false, -1},
    {"c.fld f9, 8(x10)", LOAD, "x10", "f9", false, -1},
    {"c.ld x15, 0(x8)", LOAD, "x8", "x15", false, -1},
    {"c.sw x9, 4(x10)", STORE, "x10 x9", "-", false, -1},
    {"c.fsd f8, 8(x11)", STORE, "x11 f8", "-", false, -1},
    {"c.nop", ALU, "x0", "-", false, -1},
    {"c.addi x5, -3", ALU, "x5", "x5", false, -1},
    {"c.addiw x6, 1", ALU, "x6", "x6", false, -1},
    {"c.li x7, 5", ALU, "", "x7", false, -1},
    {"c.lui x9, 1", ALU, "", "x9", false, -1},
    {"c.addi16sp x2, 32", ALU, "x2", "x2", false, -1},
    {"c.srai x8, 3", ALU, "x8", "x8", false, -1},
    {"c.andi x9, 7", ALU, "x9", "x9", false, -1},
    {"c.sub x8, x9", ALU, "x8 x9", "x8", false, -1},
    {"c.addw x10, x11", ALU, "x10 x11", "x10", false, -1},
    {"c.j .", BRANCH, "", "-", false, -1},
    {"c.beqz x8, .", BRANCH, "x8", "-", true, -1},
    {"c.bnez x15, .", BRANCH, "x15", "-", true, -1},
    {"c.slli x5, 4", ALU, "x5", "x5", false, -1},
    {"c.fldsp f1, 8(x2)", LOAD, "x2", "f1", false, -1},
    {"c.lwsp x3, 4(x2)", LOAD, "x2", "x3", false, -1},
    {"c.ldsp x4, 8(x2)", LOAD, "x2", "x4", false, -1},
    {"c.jr x1", BRANCH, "x1", "-", true, -1},
    {"c.mv x5, x6", ALU, "x6", "x5", false, -1},
    {"c.ebreak", ALU, "", "-", false, 3},
    {"c.jalr x7", BRANCH, "x7", "x1", true, -1},
    {"c.add x5, x6", ALU, "x5 x6", "x5", false, -1},
    {"c.fsdsp f2, 8(x2)", STORE, "x2 f2", "-", false, -1},
    {"c.sdsp x3, 16(x2)", STORE, "x2 x3", "-", false, -1},
    {".insn 2, 0x0000", ALU, "", "-", false, 2},
    {".insn 2, 0x4002", ALU, "", "-", false, 2},
    {".insn 2, 0x9c41", ALU, "", "-", false, 2},
};

std::vector<RegRef> parse_regs(const std::string &text) {
  std::vector<RegRef> regs;
  std::istringstream stream(text);
  for (std::string token; stream >> token;)
    if (token != "-") regs.push_back(RegRef{true, token[0] == 'f', static_cast<uint8_t>(std::stoi(token.substr(1)))});
  return regs;
}

std::string show(const RegRef &reg) {
  return reg.valid ? std::string(reg.is_fp ? "f" : "x") + std::to_string(reg.areg) : "-";
}

bool same(const RegRef &a, const RegRef &b) {
  return a.valid == b.valid && (!a.valid || (a.is_fp == b.is_fp && a.areg == b.areg));
}

std::string run(const std::string &command) {
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) return "";
  std::string text;
  char buffer[4096];
  for (size_t count; (count = fread(buffer, 1, sizeof buffer, pipe)) > 0;) text.append(buffer, count);
  return pclose(pipe) == 0 ? text : "";
}

// assemble the table with the toolchain and read the encodings back
std::vector<uint32_t> assemble(const std::string &directory) {
  std::string source = directory + "/rv_decode_cases.S", object = directory + "/rv_decode_cases.o";
  std::ofstream file(source);
  for (const Case &row : CASES)
    file << (std::string(row.assembly).rfind("c.", 0) == 0 ? ".option rvc\n" : ".option norvc\n") << row.assembly
         << "\n";
  file.close();
  std::string listing = run("riscv64-unknown-elf-as -march=rv64gc -o " + object + " " + source +
                            " && riscv64-unknown-elf-objdump -d -z " + object);
  std::vector<uint32_t> words;
  std::regex pattern(R"(^\s*[0-9a-f]+:\s+([0-9a-f]{4}|[0-9a-f]{8})\s)");
  std::istringstream lines(listing);
  for (std::string line; std::getline(lines, line);) {
    std::smatch match;
    if (std::regex_search(line, match, pattern)) words.push_back(std::stoul(match[1], nullptr, 16));
  }
  return words;
}

int check_table(const std::string &directory, int &passed) {
  std::vector<uint32_t> words = assemble(directory);
  if (words.size() != std::size(CASES)) {
    std::cout << "assembler gave " << words.size() << " encodings for " << std::size(CASES) << " cases\n";
    return 1;
  }
  int failed = 0;
  for (size_t index = 0; index < words.size(); ++index) {
    const Case &row = CASES[index];
    DecodedUop uop = gw::rv_decode(words[index]);
    std::vector<RegRef> sources = parse_regs(row.sources);
    std::vector<RegRef> dst = parse_regs(row.dst);
    bool good = uop.exception.valid == (row.cause >= 0) && (row.cause < 0 || uop.exception.cause == row.cause);
    if (row.cause < 0) {
      good = good && uop.uop_class == row.uop_class && uop.checkpoint == row.checkpoint &&
             same(uop.dst, dst.empty() ? RegRef{} : dst[0]) && uop.length == ((words[index] & 3) == 3 ? 4u : 2u);
      for (size_t slot = 0; slot < 3; ++slot)
        good = good && same(uop.src[slot], slot < sources.size() ? sources[slot] : RegRef{});
    }
    if (good) {
      ++passed;
      continue;
    }
    ++failed;
    std::printf("FAIL %-28s 0x%08x: got %s src %s %s %s dst %s ckpt %d exc %d cause %d\n", row.assembly, words[index],
                gw::uop_class_name(uop.uop_class), show(uop.src[0]).c_str(), show(uop.src[1]).c_str(),
                show(uop.src[2]).c_str(), show(uop.dst).c_str(), uop.checkpoint, uop.exception.valid,
                uop.exception.cause);
  }
  return failed;
}

// every record of a log must agree with the decoder on destination, memory use and traps
int check_log(const std::string &path, int &passed) {
  std::vector<gw::CommitRecord> records = gw::parse_commit_log(path);
  std::map<UopClass, int> mix;
  int failed = 0;
  for (const gw::CommitRecord &record : records) {
    DecodedUop uop = gw::rv_decode(record.insn, record.trap.valid ? gw::PRIV_M : record.privilege);
    bool good;
    if (record.trap.valid) {
      good = uop.exception.valid && uop.exception.cause == record.trap.cause;
    } else {
      bool is_memory = uop.uop_class == LOAD || uop.uop_class == STORE;
      RegRef int_dst = uop.dst.valid && !uop.dst.is_fp ? uop.dst : RegRef{};
      RegRef fp_dst = uop.dst.valid && uop.dst.is_fp ? uop.dst : RegRef{};
      good = !uop.exception.valid && record.mem.valid == is_memory &&
             (!is_memory || record.mem.is_store == (uop.uop_class == STORE)) &&
             same(int_dst, RegRef{record.int_write.valid, false, record.int_write.reg}) &&
             same(fp_dst, RegRef{record.fp_write.valid, true, record.fp_write.reg});
      ++mix[uop.uop_class];
    }
    if (good) continue;
    ++failed;
    std::printf("FAIL %s: record at pc 0x%llx insn 0x%08x disagrees with the decoder\n", path.c_str(),
                static_cast<unsigned long long>(record.pc), record.insn);
  }
  int total = 0;
  for (auto &entry : mix) total += entry.second;
  std::printf("%-28s %6d retired", path.c_str(), total);
  for (auto &entry : mix) std::printf(" %s %.1f%%", gw::uop_class_name(entry.first), 100.0 * entry.second / total);
  std::printf("\n");
  passed += failed == 0;
  return failed ? 1 : 0;
}

int check_parser_rejects(int &passed) {
  const char *bad[] = {
      "core   0: 3 0x0000000080000000 (0x00a00093) x1  0x000000000000000a extra",
      "core   0: 3 0x0000000080000000 (0x0093) x1  0x000000000000000a",
      "core   0: 0x0000000080000000 (0x00a00093) addi ra, zero, 10",
      "core   0: exception trap_unknown, epc 0x0000000080000000",
      "core   0:           tval 0x0000000000000000",
      "   ",
  };
  int failed = 0;
  for (const char *line : bad) {
    std::istringstream input(line);
    try {
      gw::parse_commit_log(input, "bad");
      std::printf("FAIL parser accepted '%s'\n", line);
      ++failed;
    } catch (const gw::CommitLogError &) {
      ++passed;
    }
  }
  return failed;
}

}  // namespace

int main(int argc, char **argv) {
  std::string program = argv[0];
  std::string directory = program.find('/') == std::string::npos ? "." : program.substr(0, program.rfind('/'));
  int passed = 0, failed = 0;
  failed += check_table(directory, passed);
  failed += check_parser_rejects(passed);
  for (int index = 1; index < argc; ++index) {
    try {
      failed += check_log(argv[index], passed);
    } catch (const gw::CommitLogError &error) {
      std::printf("FAIL %s\n", error.what());
      ++failed;
    }
  }
  std::printf("rv_decode_test: %d passed, %d failed\n", passed, failed);
  return failed || passed == 0 ? EXIT_FAILURE : EXIT_SUCCESS;
}
