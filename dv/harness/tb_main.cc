#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vgw_tb_top.h"
#include "tb_caps.h"
#include "tb_directed.h"
#include "tb_env.h"
#include "tb_iss.h"
#include "tb_length.h"
#include "tb_program.h"
#include "verilated.h"

using namespace gwtb;

// integer mix for the rename targets: ALU and branch 65%, loads, stores, a few MUL and FPU
void gwtb::rate_mix(Config &cfg) {
  const int weights[8] = {55, 10, 3, 0, 18, 8, 6, 0};
  std::memcpy(cfg.weight, weights, sizeof weights);
  cfg.p_mispredict = 0;
  cfg.p_dec_exc = 0;
  cfg.p_exec_exc = 0;
  cfg.p_miss = 0;
  cfg.p_conflict = 0;
  cfg.p_pair_conflict = 0;
  cfg.p_withhold = 0;
  cfg.p_short_group = 0;
  cfg.p_unit_busy = 0;
  cfg.p_release = 1.0;
  cfg.release_delay = 1;
  cfg.apb_interval = 0;
}

namespace {

// thread 0 alone at full rate, the others parked, measured over 100,000 cycles after warm-up
void lone_thread_rate(Config &cfg, const int (&weights)[8], const char *name, double branch_groups = 0) {
  rate_mix(cfg);
  std::memcpy(cfg.weight, weights, sizeof weights);
  cfg.p_branch_group = branch_groups;
  cfg.active_mask = 0x1;
  cfg.park_from_start = ALL_THREADS & ~1;
  cfg.measure_rename = true;
  cfg.measure_name = name;
  cfg.rename_target = 4.0;
  cfg.measure_from = 2000;
  cfg.measure_to = 102000;
  cfg.run_cycles = cfg.measure_to;
  cfg.max_cycles = cfg.run_cycles + 20000;
}

bool configure(Config &cfg) {
  const std::string &test = cfg.test;
  if (test == "idle") {
    cfg.active_mask = 0;
    cfg.max_errors = 50;
    cfg.max_cycles = 400;
  } else if (test == "smoke") {
    cfg.program_length = 1500;
    cfg.max_cycles = 60000;
  } else if (test == "single") {
    cfg.active_mask = 0x1;
    cfg.program_length = 4000;
    cfg.max_cycles = 80000;
    cfg.p_mispredict = 0.15;
    cfg.p_dec_exc = 0.004;
    cfg.p_exec_exc = 0.004;
    cfg.park_interval = 600;
  } else if (test == "stress") {
    cfg.program_length = 3000;
    cfg.max_cycles = 200000;
    cfg.p_mispredict = 0.15;
    cfg.p_miss = 0.1;
    cfg.p_conflict = 0.1;
    cfg.p_pair_conflict = 0.5;
    cfg.park_interval = 1500;
    cfg.reg_window = std::min(12, ARCH_REGS - 1);
    cfg.watchdog = 4000;
  } else if (test == "park") {
    cfg.program_length = 2500;
    cfg.max_cycles = 100000;
    cfg.park_interval = 250;
    cfg.park_hold_max = 120;
    cfg.p_miss = 0.1;
    cfg.watchdog = 4000;
  } else if (test == "parks") {
    cfg.program_length = 2500;
    cfg.max_cycles = 120000;
    cfg.p_mispredict = 0.1;
    cfg.park_interval = 300;
    cfg.park_hold_min = 5;
    cfg.park_hold_max = 120;
    cfg.watchdog = 4000;
  } else if (test == "reset") {
    cfg.program_length = 2000;
    cfg.max_cycles = 80000;
    cfg.reset_at = 1500 + cfg.seed % 997;
    cfg.reset_cycles = 3;
  } else if (test == "caps") {
    cfg.program_length = 2500;
    cfg.max_cycles = 60000;
    cfg.check_caps = true;
    cfg.p_miss = 0.1;
    cfg.miss_min = 100;
    cfg.miss_max = 300;
    cfg.watchdog = 4000;
  } else if (test == "caps-low") {
    // every thread held at a low fixed level, so that the caps are below the structure sizes
    cfg.program_length = 2500;
    cfg.max_cycles = 60000;
    cfg.fixed_level = 8;
    cfg.p_miss = 0.1;
    cfg.miss_min = 20;
    cfg.miss_max = 60;
    cfg.watchdog = 4000;
  } else if (test == "measure-1t") {
    // two thirds of every port's issue rate, and 1% of the quads are three or four branches
    const int weights[8] = {33, 16, 2, 0, 28, 4, 17, 0};
    lone_thread_rate(cfg, weights, "rename_1t", 0.01);
  } else if (test == "measure-1t-free") {
    // 1% stores, so that a store waiting on its operands seldom holds younger loads in the scheduler
    const int weights[8] = {48, 10, 2, 0, 24, 1, 12, 0};
    lone_thread_rate(cfg, weights, "rename_1t_free");
    cfg.check_room = true;
  } else if (test == "measure-1t-35") {
    // 35% branches saturate P0, P1 and the checkpoints
    const int weights[8] = {30, 35, 3, 0, 18, 8, 6, 0};
    lone_thread_rate(cfg, weights, "rename_1t_35");
  } else if (test == "measure-1t-20") {
    // 20% branches and 45% ALU saturate P0 to P2
    const int weights[8] = {45, 20, 3, 0, 18, 8, 6, 0};
    lone_thread_rate(cfg, weights, "rename_1t_20");
  } else if (test == "measure-4t") {
    rate_mix(cfg);
    cfg.measure_rename = true;
    cfg.measure_name = "rename_4t";
    cfg.rename_target = 3.6;
    cfg.measure_from = 2000;
    cfg.measure_to = 102000;
    cfg.run_cycles = cfg.measure_to;
    cfg.max_cycles = cfg.run_cycles + 20000;
  } else if (test == "measure-mispredict") {
    rate_mix(cfg);
    cfg.program_length = 3000;
    cfg.max_cycles = 60000;
    cfg.p_mispredict = 0.2;
    cfg.measure_mispredict = true;
  } else if (test == "measure-mispredict-2t") {
    // with one neighbor the group often has free slots, so a slot lost to the recovery can be seen
    rate_mix(cfg);
    cfg.active_mask = 0x3;
    cfg.program_length = 3000;
    cfg.max_cycles = 60000;
    cfg.p_mispredict = 0.2;
    cfg.measure_mispredict = true;
  } else if (test == "measure-isolation") {
    rate_mix(cfg);
    cfg.chain_mask = 0x1;
    cfg.park_from_start = 0x1;
    cfg.isolation_window = 4000;
    cfg.park_release = 5000;
    cfg.program_length = 40000;
    cfg.max_cycles = 12000;
    cfg.stop_at = 10100;
    cfg.miss_min = 300;
    cfg.miss_max = 300;
    cfg.watchdog = 4000;
    cfg.measure_isolation = true;
  } else if (test == "iss") {
    cfg.iss = true;
    cfg.max_cycles = 400000;
    cfg.p_mispredict = 0.15;
    cfg.p_miss = 0.05;
    cfg.p_conflict = 0.05;
    cfg.watchdog = 4000;
  } else if (!configure_directed(cfg)) {
    return false;
  }
  return true;
}

// each seed runs a different set of programs, one per thread
void choose_programs(Config &cfg, const std::string &dir) {
  static const char *programs[] = {"int_mix", "fp_mix", "branchy", "load_heavy", "trap", "alu_mix", "fp_check"};
  const int count = sizeof programs / sizeof programs[0];
  for (int t = 0; t < NUM_THREADS; t++) {
    cfg.iss_logs[t] = dir + "/" + programs[(cfg.seed * 3 + t) % count] + ".log";
  }
}

}  // namespace

int main(int argc, char **argv) {
  Config cfg;
  std::string iss_dir = "build/iss";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&](const char *name) -> const char * {
      size_t len = std::strlen(name);
      return arg.compare(0, len, name) == 0 ? argv[i] + len : nullptr;
    };
    if (const char *v = value("--test=")) cfg.test = v;
  }
  std::string caps_error;
  if (!configure(cfg) && !configure_caps(cfg, argc, argv, caps_error)) {
    std::fprintf(stderr, "%s\n", caps_error.empty() ? ("unknown test " + cfg.test).c_str() : caps_error.c_str());
    return 2;
  }
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&](const char *name) -> const char * {
      size_t len = std::strlen(name);
      return arg.compare(0, len, name) == 0 ? argv[i] + len : nullptr;
    };
    if (const char *v = value("--seed=")) cfg.seed = std::strtoull(v, nullptr, 0);
    if (const char *v = value("--run-cycles=")) {
      cfg.run_cycles = std::strtoull(v, nullptr, 0);
      cfg.max_cycles = cfg.run_cycles + 20000;
    }
    if (const char *v = value("--cycles=")) cfg.max_cycles = std::strtoull(v, nullptr, 0);
    if (const char *v = value("--length=")) cfg.program_length = std::strtoull(v, nullptr, 0);
    if (const char *v = value("--max-errors=")) cfg.max_errors = std::atoi(v);
    if (const char *v = value("--iss-dir=")) iss_dir = v;
    if (const char *v = value("--max-group=")) cfg.max_group = std::atoi(v);
    if (const char *v = value("--unit-busy=")) cfg.p_unit_busy = std::atof(v);
    if (const char *v = value("--weights=")) {
      char *next = const_cast<char *>(v);
      for (int k = 0; k < 8 && *next; k++) {
        cfg.weight[k] = int(std::strtol(next, &next, 10));
        if (*next == ',') next++;
      }
    }
    if (const char *v = value("--withhold=")) cfg.p_withhold = std::atof(v);
    if (const char *v = value("--branch-groups=")) cfg.p_branch_group = std::atof(v);
    if (const char *v = value("--threads=")) cfg.active_mask = uint8_t(std::strtoul(v, nullptr, 0));
    if (arg == "--verbose") cfg.verbose = true;
    if (const char *v = value("--known-check=")) cfg.known_checks += std::string(v) + " ";
    if (const char *v = value("--skip-check=")) cfg.skipped_checks += std::string(v) + " ";
    if (const char *v = value("--block-cycles=")) {
      if (!cfg.caps) {
        std::fprintf(stderr, "--block-cycles needs a caps test\n");
        return 2;
      }
      cfg.caps->block_cycles = std::strtoull(v, nullptr, 0);
    }
    if (const char *v = value("--reg-write=")) {
      char *next = nullptr;
      unsigned long addr = std::strtoul(v, &next, 0);
      unsigned long long cycle = 0;
      if (!cfg.caps || *next != '=') {
        std::fprintf(stderr, "--reg-write needs a caps test and ADDR=DATA or ADDR=DATA@CYCLE\n");
        return 2;
      }
      unsigned long data = std::strtoul(next + 1, &next, 0);
      if (*next == '@') cycle = std::strtoull(next + 1, &next, 0);
      if (*next != '\0') {
        std::fprintf(stderr, "cannot read --reg-write=%s\n", v);
        return 2;
      }

      // after the plan's own writes of the same cycle, so that this one wins
      auto &writes = cfg.caps->writes;
      auto later =
          std::find_if(writes.begin(), writes.end(), [&](const TimedWrite &write) { return write.cycle > cycle; });
      writes.insert(later, TimedWrite{cycle, uint32_t(addr), uint32_t(data)});
    }
    if (const char *v = value("--window-cycles=")) {
      if (!cfg.caps || !cfg.caps->count_to) {
        std::fprintf(stderr, "--window-cycles needs a caps test with a counting window\n");
        return 2;
      }
      uint64_t end = cfg.caps->count_from + std::strtoull(v, nullptr, 0);
      cfg.stop_at = cfg.stop_at + end - cfg.caps->count_to;
      cfg.max_cycles = cfg.max_cycles + end - cfg.caps->count_to;
      cfg.caps->count_to = end;
    }
  }
  if (cfg.iss) choose_programs(cfg, iss_dir);
  if (!cfg.skipped_checks.empty()) std::printf("skipped checks: %s\n", cfg.skipped_checks.c_str());
  if (cfg.run_cycles) cfg.program_length = uint64_t(1) << 40;
  if (cfg.test == "reset") cfg.reset_at = 1500 + cfg.seed % 997;

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  auto top = std::make_unique<Vgw_tb_top>(context.get());
  std::unique_ptr<ProgramSource> program;
  std::unique_ptr<Directed> scenario = make_directed(cfg);
  try {
    if (scenario) {
      // the scenario writes its own programs
    } else if (cfg.iss) {
      program = std::make_unique<IssProgram>(cfg);
      for (int t = 0; t < NUM_THREADS; t++) std::printf("t%d runs %s\n", t, cfg.iss_logs[t].c_str());
    } else {
      program = std::make_unique<RandomProgram>(cfg);
    }
  } catch (const std::exception &error) {
    std::printf("ERROR setup: %s\nFAIL test=%s seed=%llu\n", error.what(), cfg.test.c_str(),
                static_cast<unsigned long long>(cfg.seed));
    return 1;
  }
  std::unique_ptr<LimitedProgram> limited;
  if (cfg.run_cycles) limited = std::make_unique<LimitedProgram>(program.get());
  ProgramSource *source = limited ? static_cast<ProgramSource *>(limited.get()) : program.get();
  Env env(cfg, context.get(), top.get(), scenario ? scenario.get() : source);
  if (scenario) {
    scenario->bind(&env);
    env.attach(scenario.get());
  }
  int status = env.run();
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  if (status == 0 && env.target_missed()) status = 3;
  std::printf("%s test=%s seed=%llu\n", status == 0 ? "PASS" : (status == 3 ? "MISSED" : "FAIL"), cfg.test.c_str(),
              static_cast<unsigned long long>(cfg.seed));
  return status;
}
