// Text command front end of the top-level testbench
#pragma once

#include <map>
#include <string>
#include <vector>

#include "tb_encode.h"
#include "tb_env.h"
#include "tb_header.h"

namespace tb {

struct TestOutcome {
  bool known_issue = false;
  std::string known_reason;
  std::vector<std::string> notes;
};

class CommandRunner {
 public:
  explicit CommandRunner(Env& env)
      : env_(env), encode_(env, [this](const std::string& line) {
          TestOutcome unused;
          run_line(line, unused);
        }) {}
  void run_file(const std::string& path, TestOutcome& outcome);
  void run_line(const std::string& line, TestOutcome& outcome);

 private:
  using Args = std::map<std::string, std::string>;
  struct Injection {
    std::string buffer;
    ErrorRule rule;
  };

  void submit(const std::vector<std::string>& words, const Args& args);
  void queue_command(const std::vector<std::string>& words, const Args& args);
  void fence(bool set, const Args& args, bool expect_error);
  void register_access(const std::vector<std::string>& words, const Args& args);
  void poll(const std::vector<std::string>& words, const Args& args);
  void memory_config(const Args& args);
  void inject(const std::vector<std::string>& words, const Args& args);
  void perf(const std::vector<std::string>& words, const Args& args, TestOutcome& outcome);
  void random_qpp(const Args& args);
  void check_share(const Args& args);
  void check_grant_order(const Args& args);
  void stress(const Args& args, TestOutcome& outcome);
  void mix(const Args& args, TestOutcome& outcome);
  void reset(const Args& args);
  void sweep_map();
  uint32_t register_address(const std::string& name);

  Env& env_;
  EncodeSupport encode_;
  HeaderCheck header_;
  std::vector<Injection> injections_;
  uint64_t last_harq_out_ = 0;
  unsigned submit_count_ = 0;
  std::map<unsigned, unsigned> queue_jobs_;
  struct BusyPerBlock {
    double cycles = 0;
    unsigned iterations = 0;
    uint32_t total = 0;
    uint32_t blocks = 0;
  };
  std::map<std::string, BusyPerBlock> saved_busy_;
  struct Snapshot {
    uint32_t cycles = 0;
    uint32_t busy = 0;
    uint32_t blocks = 0;
    uint32_t idle_ready = 0;
    uint32_t idle_not_ready = 0;
  };
};

}  // namespace tb
