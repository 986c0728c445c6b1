// Clock, reset, APB master, rings and scoreboard of the top-level testbench
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "mct_model.h"
#include "tb_util.h"

class Vmct_top;
class VerilatedContext;

namespace tb {

// Register offsets
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kBuild = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kError = 0x010;
constexpr uint32_t kIrqStatus = 0x014;
constexpr uint32_t kIrqEnable = 0x018;
constexpr uint32_t kCrcPoly1 = 0x020;
constexpr uint32_t kCrcPoly2 = 0x024;
constexpr uint32_t kApply = 0x028;
constexpr uint32_t kColPerm = 0x040;
constexpr uint32_t kLiveCrcPoly1 = 0x060;
constexpr uint32_t kLiveCrcPoly2 = 0x064;
constexpr uint32_t kLiveColPerm = 0x080;
constexpr uint32_t kFenceSet = 0x0A0;
constexpr uint32_t kFenceClear = 0x0A4;
constexpr uint32_t kFenceMask = 0x0A8;
constexpr uint32_t kFenceAck = 0x0AC;
constexpr uint32_t kPerfCtrl = 0x0C0;
constexpr uint32_t kPerfCycles = 0x0C4;
constexpr uint32_t kPerfBusy = 0x0C8;
constexpr uint32_t kPerfBlocks = 0x0CC;
constexpr uint32_t kPerfIdleReady = 0x0D0;
constexpr uint32_t kPerfIdleNotReady = 0x0D4;
constexpr uint32_t kPerfIdleMax = 0x0D8;
constexpr uint32_t kPerfEngineBusy = 0x0DC;
constexpr uint32_t kPerfRunningMax = 0x0E0;
constexpr uint32_t kPerfDrainWait = 0x0E4;
constexpr uint32_t kQueueBase = 0x100;
constexpr uint32_t kQueueStride = 0x40;
constexpr uint32_t kQCtrl = 0x00;
constexpr uint32_t kQCmd = 0x04;
constexpr uint32_t kQStatus = 0x08;
constexpr uint32_t kSqBaseLo = 0x0C;
constexpr uint32_t kSqBaseHi = 0x10;
constexpr uint32_t kSqSize = 0x14;
constexpr uint32_t kSqTail = 0x18;
constexpr uint32_t kSqHead = 0x1C;
constexpr uint32_t kCqBaseLo = 0x20;
constexpr uint32_t kCqBaseHi = 0x24;
constexpr uint32_t kCqSize = 0x28;
constexpr uint32_t kCqTail = 0x2C;
constexpr uint32_t kCqHead = 0x30;
constexpr uint32_t kIrqCoalesce = 0x34;
constexpr uint32_t kStatDone = 0x38;
constexpr uint32_t kStatError = 0x3C;
constexpr uint32_t kQStatBase = 0x400;
constexpr uint32_t kQStatCtrl = 0x00;
constexpr uint32_t kQStatOk = 0x04;
constexpr uint32_t kQStatBitsLo = 0x20;
constexpr uint32_t kQStatBitsHi = 0x24;
constexpr uint32_t kQStatEarlyStop = 0x2C;
inline uint32_t queue(unsigned q, uint32_t offset) { return kQueueBase + kQueueStride * q + offset; }
inline uint32_t qstat(unsigned q, uint32_t offset) { return kQStatBase + kQueueStride * q + offset; }
}  // namespace reg

struct BuildConfig {
  unsigned num_siso = NUM_SISO;
  unsigned num_queues = NUM_QUEUES;
  unsigned axi_bits = AXI_DATA_W;
  const char* name = BUILD_NAME;
};

// Raised to end the running test early, for a hang or a broken command
struct TestAbort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// What a completion may look like
enum class Expect { kModel, kDmaError, kFetchError, kFlushed, kAborted, kLost };

// Where an abort or flush left a descriptor, as far as the testbench can tell
enum class Stopped {
  kNo,
  kAccepted,   // accepted before the command: ABORTED, or its normal result while retiring
  kRace,       // accepted around an abort: ABORTED or its normal result
  kFlushRace,  // at SQ_HEAD when a flush was written: ABORTED or FLUSHED
  kFlushed     // not accepted when a flush was written, or rung in during one: FLUSHED
};

struct PendingJob {
  uint64_t serial = 0;
  unsigned queue = 0;
  unsigned slot = 0;
  mct::Job job;
  mct::DescriptorWords words{};
  unsigned reason = 0;
  mct::Expected expected;
  Expect kind = Expect::kModel;
  unsigned expect_reason = 0;
  Stopped stopped = Stopped::kNo;
  uint64_t abort_cycle = 0;
  uint64_t stop_command = 0;
  std::vector<uint8_t> harq_old;  // HARQ-out buffer before this job, for harq_partial
  int expect_partial = -1;        // harq_partial of an expected ABORTED record, -1 for either
  bool must_finish = false;       // retiring when aborted, so never ABORTED
  std::vector<bool> harq_out_written;  // HARQ-out bytes committed with OKAY
  unsigned harq_out_bursts = 0;        // write bursts into the HARQ-out buffer, any response
  bool harq_out_shared = false;        // a burst also fell in another outstanding job's HARQ-out buffer
  uint64_t submit_cycle = 0;
};

// Per-queue statistics as the QSTAT registers count them
struct QueueStats {
  uint32_t ok = 0;
  uint32_t crc_fail = 0;
  uint32_t invalid = 0;
  uint32_t fetch_error = 0;
  uint32_t dma_error = 0;
  uint32_t aborted = 0;
  uint32_t flushed = 0;
  uint64_t bits = 0;
  uint32_t iterations = 0;
  uint32_t early_stop = 0;
  bool operator==(const QueueStats& other) const;
  QueueStats operator-(const QueueStats& base) const;
  std::string text() const;
};

struct QueueState {
  bool configured = false;
  uint64_t sq_base = 0;
  unsigned sq_log2 = 0;
  uint64_t cq_base = 0;
  unsigned cq_log2 = 0;
  unsigned sq_tail = 0;
  unsigned cq_written = 0;   // completion index the block wrote last, with wrap
  unsigned cq_released = 0;  // CQ_HEAD as written by us
  unsigned sq_tail_base = 0;
  unsigned completed = 0;
  unsigned submitted = 0;
  bool paused = false;
  bool enabled = false;
  bool flushing = false;
  bool resume_pending = false;
  bool hold_cq = false;  // CQ_HEAD not written, so the completion ring fills
  QueueStats stats;
  std::deque<std::pair<uint64_t, QueueStats>> stats_history;
  std::deque<PendingJob> pending;
  std::deque<std::pair<unsigned, uint64_t>> retired;  // completion index and job serial, not yet consumed
  unsigned cq_consumed = 0;                           // CQ_HEAD as last accepted
  size_t cq_region = 0;
  unsigned sq_entries() const { return 1u << sq_log2; }
  unsigned first_index() const { return (sq_tail_base + completed) % (2u << sq_log2); }
  unsigned cq_entries() const { return 1u << cq_log2; }
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
};

class Env {
 public:
  Env(VerilatedContext* context, Vmct_top* top);

  BuildConfig build;
  AxiMemory memory;

  // Clock and reset
  void tick();
  void ticks(uint64_t count);
  void assert_reset();
  void release_reset();
  void reset(unsigned cycles);
  bool block_in_reset() const { return reset_edges_left_ > 0; }
  bool irq() const;

  // APB master
  ApbResult apb_read(uint32_t address);
  ApbResult apb_write(uint32_t address, uint32_t data, unsigned strobe = 0xF);
  uint32_t read_ok(uint32_t address);
  void write_ok(uint32_t address, uint32_t data);

  // Rings and jobs
  void setup_queue(unsigned q, unsigned sq_log2, unsigned cq_log2, bool enable, uint64_t sq_base = 0,
                   uint64_t cq_base = 0);
  uint64_t allocate(uint64_t bytes, uint64_t align = 64);
  void place_buffers(uint64_t address) { next_free_ = address; }
  void submit(PendingJob job, const mct::JobImages& images, bool chained_harq);
  void wait_idle(uint64_t limit);
  void wait_cycles(uint64_t count);
  // Ticks and services until done() holds, or returns false once limit cycles have passed
  bool wait_until(const std::function<bool()>& done, uint64_t limit);
  void service();
  void begin_stop(unsigned q, bool flush, unsigned head_before);
  void end_stop(unsigned q, bool flush, unsigned head_after, bool refused);
  unsigned pending_offset(unsigned q, unsigned head) const;
  void settle_flush(unsigned q, bool wait);
  void settle_flushes();
  void check_idle();
  std::string describe_queue(unsigned q);
  std::string describe_busy();
  uint64_t retire_bound(const PendingJob& job) const;
  bool ring_has_room(unsigned q) const;
  void check_qstat(unsigned q, bool clear);
  void clear_qstat_after_record(unsigned q, unsigned delay);
  void clear_qstat_only(unsigned q);
  unsigned qstat_races = 0;        // clears within a few cycles of a record of their queue
  unsigned qstat_races_after = 0;  // of those, clears that the record beat into the new count
  void release_consumed(unsigned q, unsigned head);
  void release_queue(unsigned q);
  void free_job(unsigned q, unsigned tag);
  void finish_checks();
  // Bytes committed inside the HARQ-out (0) and output (1) buffers of the last submitted job
  uint64_t watch_low[2] = {};
  uint64_t watch_high[2] = {};
  uint64_t watch_bytes[2] = {};
  bool all_idle() const;
  unsigned completions_total() const { return completions_total_; }
  std::vector<unsigned> completion_order;
  std::function<void(unsigned q, const PendingJob& job, const uint32_t record[4])> on_completion;

  // Tables as the block should hold them
  mct::Tables live_tables;
  mct::Tables staged_tables;
  std::map<uint64_t, std::vector<uint8_t>> harq_images;

  QueueState queues[8];
  unsigned stat_done[8] = {};
  unsigned stat_error[8] = {};
  uint64_t watchdog_limit = 2000000;
  unsigned apb_prot = 0;  // PPROT driven on every access
  uint64_t next_serial = 1;

 private:
  void on_write_commit(uint64_t address, const std::vector<uint64_t>& strobes, int resp);
  void check_completion(unsigned q, const uint32_t record[4]);
  void check_normal(unsigned q, const PendingJob& job, const uint32_t record[4]);
  void check_aborted(const PendingJob& job, const uint32_t record[4]);
  void check_dma_error(const PendingJob& job, const uint32_t record[4]);
  void track_harq_out(uint64_t address, const std::vector<uint64_t>& strobes, int resp);
  void count_record(unsigned q, const uint32_t record[4], bool duo_binary);
  ApbResult apb_access(uint32_t address, bool write, uint32_t data, unsigned strobe);
  void track_table_write(uint32_t address, uint32_t data, unsigned strobe);
  void check_reset_outputs();

  VerilatedContext* context_;
  Vmct_top* top_;
  unsigned reset_edges_left_ = 0;
  bool rst_low_ = false;
  bool power_on_ = true;
  uint64_t next_free_ = 0x0010'0000;
  unsigned completions_total_ = 0;
  uint64_t last_progress_ = 0;
  bool in_service_ = false;
  bool apb_ready_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
  uint64_t assertion_errors_ = 0;
  uint64_t assertion_failures_ = 0;
  struct SavedStop {
    Stopped stopped;
    uint64_t abort_cycle;
    uint64_t stop_command;
  };
  std::vector<SavedStop> stop_saved_;
  bool stop_ignored_ = false;
  uint64_t stop_command_ = 0;
};

std::string status_name(unsigned status);

// Information bits of a block: K, or 2N for a duo-binary job
inline unsigned information_bits(const mct::Job& job) {
  return job.code == mct::kCodeDuoBinary ? 2 * job.k : job.k;
}

}  // namespace tb
