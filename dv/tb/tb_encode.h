// Encode jobs in the top-level testbench
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestOutcome;

class EncodeSupport {
 public:
  using Args = std::map<std::string, std::string>;
  using LineRunner = std::function<void(const std::string&)>;

  EncodeSupport(Env& env, LineRunner run_line);

  // Hooks of the submit command, in the order it calls them
  void adjust_job(const Args& args, mct::Job& job);
  void adjust_images(const Args& args, const mct::Job& job, uint64_t seed, mct::JobImages& images);
  void note_submit(const Args& args, const PendingJob& pending, const mct::JobImages& images);

  // Around the Q_CMD write of an abort or a flush
  void before_stop(unsigned q, unsigned head_before);
  void after_stop(unsigned q, bool flush, bool refused);

  // The "enc" command
  void command(const std::vector<std::string>& words, const Args& args, TestOutcome& outcome);

 private:
  // How an encode job accepted before an abort or a flush must complete
  enum class Stop { kNormal, kAborted };

  struct EncodeRecord {
    mct::Job job;
    std::vector<uint8_t> info;
    std::vector<uint8_t> written;  // output bytes committed so far
    bool done = false;
    unsigned status = 0;
    uint64_t submit_cycle = 0;
    uint64_t done_cycle = 0;
    bool accepted_at_stop = false;  // SQ_HEAD read before the last abort or flush showed it accepted
    bool complete_at_stop = false;  // every output byte had its B response by then
  };

  // One write burst as its B response committed it
  struct Burst {
    uint64_t address = 0;
    uint64_t bytes = 0;
  };

  // Where the aborts of a sweep landed
  struct SweepTally {
    unsigned cases = 0;
    unsigned aborted_early = 0;   // ABORTED before any output byte was written
    unsigned aborted_output = 0;  // ABORTED with part of the output written
    unsigned ok_tail = 0;         // OK, every output burst sent and some B response still owed
    unsigned ok_other = 0;        // OK in the race at the last bursts, or done before the abort
  };

  struct LoopBack {
    unsigned source_tag = 0;
    std::vector<uint8_t> info_bytes;
  };

  struct PerfSnapshot {
    uint32_t cycles = 0;
    uint32_t busy = 0;
    uint32_t blocks = 0;
    uint32_t idle_ready = 0;
    uint32_t idle_not_ready = 0;
    uint32_t idle_max = 0;
  };

  void on_write(uint64_t address, const std::vector<uint64_t>& strobes, int resp);
  void on_completion(unsigned q, const PendingJob& job, const uint32_t record[4]);
  EncodeRecord* find_tag(unsigned tag);
  void wait_done(const std::vector<EncodeRecord*>& records);
  void wait_output(const EncodeRecord& record, size_t bytes);
  void wait_queue(unsigned q, size_t left);
  PerfSnapshot read_perf();
  void perf(const Args& args, TestOutcome& outcome);
  void cycles(const Args& args, TestOutcome& outcome);
  void every_k(const Args& args);
  void every_n(const Args& args);
  void abort_sweep(const Args& args, TestOutcome& outcome);
  void sweep_case(const std::string& job_line, const std::string& next_line, unsigned q, unsigned& tag,
                  uint64_t offset, SweepTally& tally);

  Env& env_;
  LineRunner run_line_;
  std::map<uint64_t, EncodeRecord> records_;  // by serial
  std::map<uint64_t, Stop> stops_;            // by serial
  std::set<unsigned> abort_tags_;             // tags that the next abort must stop
  std::map<uint64_t, Stop> planned_;          // by serial, until the Q_CMD write is accepted
  std::map<std::string, PerfSnapshot> saved_;
  LoopBack pending_loop_back_;
  bool have_loop_back_ = false;
  bool encode_in_queue_ = false;
  bool log_writes_ = false;
  std::vector<Burst> write_log_;
};

}  // namespace tb
