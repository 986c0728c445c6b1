// Top-level testbench, each command file run in its own process from power-on
#include <sys/wait.h>
#include <unistd.h>

#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vmct_top.h"
#include "tb_commands.h"
#include "tb_coverage.h"
#include "tb_env.h"
#include "verilated.h"

namespace {

constexpr int kDefaultLatency = 30;
constexpr int kDefaultStall = 25;
constexpr unsigned kResetCycles = 8;
constexpr uint64_t kTestCycleLimit = 50000000;

enum Exit { kPassed = 0, kFailed = 1, kKnownFailed = 2, kKnownPassed = 3 };

uint64_t name_seed(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) hash = (hash ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  return hash;
}

int run_test(int argc, char** argv, const std::string& cases, const std::string& name) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1 << 30);
  auto top = std::make_unique<Vmct_top>(context.get(), "top");
  tb::Env env(context.get(), top.get());
  tb::CommandRunner runner(env);
  tb::TestOutcome outcome;
  tb::cover_register(context.get());

  env.memory.latency_mean = kDefaultLatency;
  env.memory.stall_percent = kDefaultStall;
  env.memory.seed(name_seed(name));
  env.watchdog_limit = 100000;
  try {
    env.reset(kResetCycles);
    runner.run_file(cases + "/" + name + ".cmd", outcome);
    env.wait_idle(kTestCycleLimit);
    env.finish_checks();
  } catch (const tb::TestAbort& abort) {
    tb::checks.fail(abort.what());
  }
  tb::checks.check_expected();
  if (context->gotFinish()) tb::checks.fail("simulation finished early ($finish or $fatal)");
  top->final();
#if VM_COVERAGE
  // Each test runs in its own process, so each writes its own coverage file
  std::string coverage_dir = context->commandArgsPlusMatch("coverage_dir=");
  coverage_dir = coverage_dir.empty() ? "." : coverage_dir.substr(std::strlen("+coverage_dir="));
  context->coveragep()->write((coverage_dir + "/" + name + ".dat").c_str());
#endif

  unsigned long long cycles = tb::cycle_count;
  if (tb::checks.failures() == 0) {
    std::printf("PASS %s (%llu cycles)%s\n", name.c_str(), cycles,
                outcome.known_issue ? ", known issue no longer fails" : "");
    return outcome.known_issue ? kKnownPassed : kPassed;
  }
  std::string known = outcome.known_issue ? " [known issue:" + outcome.known_reason + "]" : "";
  std::printf("FAIL %s: %s%s\n", name.c_str(), tb::checks.first().c_str(), known.c_str());
  return outcome.known_issue ? kKnownFailed : kFailed;
}

}  // namespace

int main(int argc, char** argv) {
  std::string cases = "dv/tests/cases";
  std::vector<std::string> tests;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--cases") && i + 1 < argc) {
      cases = argv[++i];
    } else if (!std::strcmp(argv[i], "-v")) {
      tb::checks.verbose = true;
    } else if (argv[i][0] != '+') {
      tests.push_back(argv[i]);
    }
  }
  tb::BuildConfig build;
  std::printf("build %s: NumSiso %u, NumQueues %u, AxiDataW %u\n", build.name, build.num_siso,
              build.num_queues, build.axi_bits);
  std::fflush(stdout);

  // One process per test, so a crash or a broken checker state stays with its test
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned known = 0;
  for (const std::string& name : tests) {
    pid_t child = fork();
    if (child == 0) {
      int code = run_test(argc, argv, cases, name);
      std::fflush(stdout);
      _exit(code);
    }
    int status = 0;
    waitpid(child, &status, 0);
    int code = WIFEXITED(status) ? WEXITSTATUS(status) : -1;
    if (code == kPassed || code == kKnownPassed) {
      passed++;
    } else if (code == kKnownFailed) {
      known++;
    } else {
      if (code < 0) std::printf("FAIL %s: testbench process died\n", name.c_str());
      failed++;
    }
    std::fflush(stdout);
  }

  std::printf("%u passed, %u failed\n", passed, failed + known);
  if (known) std::printf("%u of the failures are known issues and do not fail the run\n", known);
  return failed ? 1 : 0;
}
