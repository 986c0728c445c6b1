// Directed register and queue manager tests
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vmct_regs_queues.h"

namespace {

constexpr int kBusBits = AXI_DATA_W;
constexpr int kBusBytes = kBusBits / 8;
constexpr int kQueues = NUM_QUEUES;
constexpr int kEngines = NUM_SISO;
// Blocks that can decode at once: 4 in the large build, 2 in the small one
constexpr int kMostBlocks = kEngines >= 16 ? 4 : 2;
constexpr int kIdxBits = 13;

// Register map, written out from the interface specification
constexpr uint32_t kId = 0x000, kVersion = 0x004, kBuild = 0x008, kStatus = 0x00C, kError = 0x010,
                   kIrqStatus = 0x014, kIrqEnable = 0x018, kCrcPoly1 = 0x020, kCrcPoly2 = 0x024,
                   kApply = 0x028, kColPerm = 0x040, kLiveCrcPoly1 = 0x060, kLiveCrcPoly2 = 0x064,
                   kLiveColPerm = 0x080, kFenceSet = 0x0A0, kFenceClear = 0x0A4, kFenceMask = 0x0A8,
                   kPerfCtrl = 0x0C0, kPerfCycles = 0x0C4, kPerfBusy = 0x0C8, kPerfBlocks = 0x0CC,
                   kPerfIdleReady = 0x0D0, kPerfIdleNotReady = 0x0D4, kPerfIdleMax = 0x0D8,
                   kPerfEngineBusy = 0x0DC, kPerfRunningMax = 0x0E0, kPerfDrainWait = 0x0E4;
constexpr uint32_t kQCtrl = 0x00, kQCmd = 0x04, kQStatus = 0x08, kSqBaseLo = 0x0C, kSqBaseHi = 0x10,
                   kSqSize = 0x14, kSqTail = 0x18, kSqHead = 0x1C, kCqBaseLo = 0x20, kCqBaseHi = 0x24,
                   kCqSize = 0x28, kCqTail = 0x2C, kCqHead = 0x30, kIrqCoalesce = 0x34,
                   kStatDone = 0x38, kStatError = 0x3C;
constexpr uint32_t queue_reg(int queue, uint32_t offset) { return 0x100 + 0x40 * queue + offset; }
constexpr uint32_t kQStatCtrl = 0x00, kQStatOk = 0x04, kQStatCrcFail = 0x08, kQStatInvalid = 0x0C,
                   kQStatFetchError = 0x10, kQStatDmaError = 0x14, kQStatAborted = 0x18,
                   kQStatFlushed = 0x1C, kQStatBitsLo = 0x20, kQStatBitsHi = 0x24,
                   kQStatIterations = 0x28, kQStatEarlyStop = 0x2C;
constexpr uint32_t stat_reg(int queue, uint32_t offset) { return 0x400 + 0x40 * queue + offset; }

const uint8_t kLteColPerm[32] = {0, 16, 8,  24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
                                 1, 17, 9,  25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

template <typename T>
uint64_t get_field(const T& signal, int low, int width) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t value = static_cast<uint64_t>(signal) >> low;
    return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      int index = low + bit;
      value |= static_cast<uint64_t>((signal[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
  }
}

template <typename T>
void set_field(T& signal, int low, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    using U = std::make_unsigned_t<T>;
    U mask = static_cast<U>(width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1));
    signal = static_cast<T>((static_cast<U>(signal) & ~static_cast<U>(mask << low)) |
                            static_cast<U>((value & mask) << low));
  } else {
    for (int bit = 0; bit < width; bit++) {
      int index = low + bit;
      uint32_t one = 1u << (index % 32);
      if ((value >> bit) & 1u) {
        signal[index / 32] |= one;
      } else {
        signal[index / 32] &= ~one;
      }
    }
  }
}

struct Completion {
  int queue;
  uint32_t word[4];
};

// Completion status codes and record fields
constexpr uint32_t kCplOk = 0, kCplInvalid = 1, kCplAborted = 2, kCplFlushed = 3,
                   kCplDmaError = 4, kCplFetchError = 5;
constexpr uint32_t kCrcPass = 1u << 20, kCrcChecked = 1u << 21, kEarlyStop = 1u << 23,
                   kEncode = 1u << 24;

struct Job {
  int queue;
  uint32_t sq_index;
  bool flushed;
  uint32_t word[4];
  uint64_t ready_cycle;
  // Job of the duo-binary code, given beside the record
  bool duo_binary = false;
};

class Bench {
 public:
  Bench() : random_(7) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmct_regs_queues>(context_.get());
  }

  // Test bookkeeping
  void expect(bool condition, const std::string& what) {
    if (!condition && failure_.empty()) {
      failure_ = what;
    }
  }
  std::string take_failure() {
    std::string result = failure_;
    failure_.clear();
    return result;
  }

  void reset();
  void tick();
  uint32_t read(uint32_t address, bool* error = nullptr);
  bool write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  bool run_until(const std::function<bool()>& done, int limit);

  // Context unit model
  uint32_t sq_head[kQueues] = {};
  uint32_t sq_size_log2[kQueues] = {};
  bool fetch_hold[kQueues] = {};
  uint64_t fetch_busy_until[kQueues] = {};
  int head_class[kQueues] = {};
  bool room_decode = true;
  bool room_encode = true;
  std::deque<Job> jobs;
  std::vector<std::pair<int, uint32_t>> accepts;
  std::vector<uint64_t> accept_cycles;
  std::vector<std::pair<int, uint32_t>> flush_accepts;
  std::vector<uint64_t> flush_accept_cycles;
  std::vector<std::pair<int, uint64_t>> abort_pulses;
  uint16_t next_tag = 1;
  int cpl_delay = 20;
  std::vector<uint8_t> bad_status_for;
  // Record of the next normal acceptance, when a test wants particular fields
  std::function<void(Job&)> record_for;
  // Called after every clock edge
  std::function<void()> each_cycle;

  // Completion memory and DMA model
  std::map<uint64_t, uint8_t> memory;
  std::deque<std::pair<uint64_t, int>> responses;
  int pending_req = 0;
  std::deque<uint64_t> request_addresses;
  int pending_data = 0;
  uint64_t error_address = ~uint64_t{0};
  std::vector<Completion> sent;

  uint64_t cycle = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmct_regs_queues> top_;

 private:
  void drive();
  std::mt19937_64 random_;
  std::string failure_;
  bool cpl_valid_ = false;
  Job cpl_job_{};
  bool rsp_valid_ = false;
};

void Bench::reset() {
  auto& t = *top_;
  t.rst_n = 0;
  t.psel = 0;
  t.penable = 0;
  t.clk = 0;
  t.eval();
  for (int n = 0; n < 3; n++) {
    t.clk = 1;
    t.eval();
    t.clk = 0;
    t.eval();
    expect(!t.pready && !t.irq, "pready or irq high in reset");
  }
  t.rst_n = 1;
  t.eval();
  drive();
}

// Context unit and DMA models update after each edge
void Bench::drive() {
  auto& t = *top_;
  for (int q = 0; q < kQueues; q++) {
    uint32_t tail = static_cast<uint32_t>(get_field(t.regs_ctx_sq_tail, q * kIdxBits, kIdxBits));
    bool flushing = get_field(t.regs_ctx_flush, q, 1);
    bool fetching = fetch_busy_until[q] > cycle;
    // A flush drops the held head and starts no fetch
    bool valid = get_field(t.regs_ctx_enable, q, 1) && tail != sq_head[q] && !fetch_hold[q] &&
                 !fetching && !flushing;
    set_field(t.ctx_regs_head_valid, q, 1, valid);
    set_field(t.ctx_regs_head_class, q * 2, 2, static_cast<uint64_t>(head_class[q]));
    set_field(t.ctx_regs_sq_head, q * kIdxBits, kIdxBits, sq_head[q]);
    set_field(t.ctx_regs_fetch_busy, q, 1, fetching);
  }
  t.ctx_regs_room_decode = room_decode;
  t.ctx_regs_room_encode = room_encode;
  t.ctx_regs_idle = jobs.empty() && !cpl_valid_;
  t.dma_regs_idle = 1;
  t.dec_regs_fence_ack = 0;

  if (!cpl_valid_ && !jobs.empty() && jobs.front().ready_cycle <= cycle) {
    cpl_valid_ = true;
    cpl_job_ = jobs.front();
    jobs.pop_front();
  }
  t.ctx_regs_cpl_valid = cpl_valid_;
  t.ctx_regs_cpl_queue = cpl_job_.queue;
  t.ctx_regs_cpl_code = cpl_job_.duo_binary;
  for (int word = 0; word < 4; word++) {
    set_field(t.ctx_regs_cpl, 32 * word, 32, cpl_job_.word[word]);
  }

  t.dma_regs_cpl_req_ready = random_() % 4 != 0;
  // Like the DMA, data is only taken after its request
  t.dma_regs_cpl_ready = pending_req > 0 && random_() % 4 != 0;
  if (!rsp_valid_ && !responses.empty() && responses.front().first <= cycle) {
    rsp_valid_ = true;
    t.dma_regs_cpl_rsp_resp = responses.front().second;
    responses.pop_front();
  } else {
    rsp_valid_ = false;
  }
  t.dma_regs_cpl_rsp_valid = rsp_valid_;
}

void Bench::tick() {
  auto& t = *top_;
  t.clk = 0;
  t.eval();

  // Acceptance
  if (t.regs_ctx_accept_valid) {
    int q = t.regs_ctx_accept_queue;
    expect(q < kQueues, "accept of a queue outside the build");
    bool flushing = get_field(t.regs_ctx_flush, q, 1);
    uint32_t mask = (2u << sq_size_log2[q]) - 1;
    uint32_t slot = sq_head[q] & ((1u << sq_size_log2[q]) - 1);
    Job job{q, sq_head[q], false, {}, cycle + static_cast<uint64_t>(cpl_delay)};
    if (t.regs_ctx_accept_flush) {
      // A FLUSHED record carries only its ring slot
      expect(flushing, "flush acceptance of a queue that is not flushing");
      job.flushed = true;
      job.word[0] = kCplFlushed;
      job.word[1] = slot;
      flush_accepts.push_back({q, sq_head[q]});
      flush_accept_cycles.push_back(cycle);
    } else {
      expect(!flushing, "normal acceptance of a flushing queue");
      uint32_t status = kCplOk;
      for (uint8_t bad : bad_status_for) {
        if (bad == q) status = kCplInvalid;
      }
      job.word[0] = status | (uint32_t{next_tag++} << 16);
      job.word[1] = slot;
      job.word[2] = 0x55u;
      if (record_for) record_for(job);
      accepts.push_back({q, sq_head[q]});
      accept_cycles.push_back(cycle);
    }
    jobs.push_back(job);
    sq_head[q] = (sq_head[q] + 1) & mask;
  }

  // Abort of every job of the queue accepted up to this cycle
  for (int q = 0; q < kQueues; q++) {
    if (!get_field(t.regs_ctx_abort, q, 1)) continue;
    abort_pulses.push_back({q, cycle});
    for (auto& job : jobs) {
      if (job.queue != q || job.flushed) continue;
      job.word[0] = (job.word[0] & 0xFFFF0000u) | kCplAborted;
      job.word[1] &= 0xFFFFu;
    }
  }

  // Completion handshake
  if (cpl_valid_ && t.ctx_regs_cpl_ready) {
    Completion completion{cpl_job_.queue, {}};
    for (int word = 0; word < 4; word++) completion.word[word] = cpl_job_.word[word];
    sent.push_back(completion);
    cpl_valid_ = false;
  }

  // Completion write client: one beat per request
  if (t.regs_dma_cpl_req_valid && t.dma_regs_cpl_req_ready) {
    expect(t.regs_dma_cpl_req_beats == 1, "completion request is not one beat");
    expect(t.regs_dma_cpl_req_addr % kBusBytes == 0, "completion request not bus aligned");
    request_addresses.push_back(t.regs_dma_cpl_req_addr);
    pending_req++;
  }
  if (t.regs_dma_cpl_valid && t.dma_regs_cpl_ready) {
    expect(pending_req > 0, "completion data before its request");
    uint64_t request_address = request_addresses.empty() ? 0 : request_addresses.front();
    if (!request_addresses.empty()) request_addresses.pop_front();
    expect(t.regs_dma_cpl_last, "completion beat without last");
    uint64_t strobe = get_field(t.regs_dma_cpl_strb, 0, kBusBytes);
    int lanes = 0;
    uint64_t written_low = 0;
    for (int byte = 0; byte < kBusBytes; byte++) {
      if ((strobe >> byte) & 1u) {
        if (lanes == 0) written_low = request_address + byte;
        lanes++;
        memory[request_address + byte] =
            static_cast<uint8_t>(get_field(t.regs_dma_cpl_data, 8 * byte, 8));
      }
    }
    expect(lanes == 16, "completion strobes do not cover 16 bytes");
    pending_req--;
    responses.push_back({cycle + 10 + random_() % 20, written_low == error_address ? 2 : 0});
  }

  t.clk = 1;
  t.eval();
  context_->timeInc(1);
  cycle++;
  drive();
  if (each_cycle) each_cycle();
}

uint32_t Bench::read(uint32_t address, bool* error) {
  auto& t = *top_;
  t.psel = 1;
  t.penable = 0;
  t.paddr = address;
  t.pwrite = 0;
  t.pstrb = 0;
  tick();
  t.penable = 1;
  int waits = 0;
  t.clk = 0;
  t.eval();
  while (!t.pready && waits < 10) {
    tick();
    t.clk = 0;
    t.eval();
    waits++;
  }
  expect(waits == 1, "APB read did not take exactly one wait state");
  uint32_t data = t.prdata;
  if (error) *error = t.pslverr;
  tick();
  t.psel = 0;
  t.penable = 0;
  return data;
}

bool Bench::write(uint32_t address, uint32_t data, uint32_t strobe) {
  auto& t = *top_;
  t.psel = 1;
  t.penable = 0;
  t.paddr = address;
  t.pwrite = 1;
  t.pwdata = data;
  t.pstrb = strobe;
  tick();
  t.penable = 1;
  int waits = 0;
  t.clk = 0;
  t.eval();
  while (!t.pready && waits < 10) {
    tick();
    t.clk = 0;
    t.eval();
    waits++;
  }
  expect(waits == 1, "APB write did not take exactly one wait state");
  bool error = t.pslverr;
  tick();
  t.psel = 0;
  t.penable = 0;
  t.pwrite = 0;
  return !error;
}

bool Bench::run_until(const std::function<bool()>& done, int limit) {
  for (int n = 0; n < limit; n++) {
    if (done()) return true;
    tick();
  }
  return done();
}

// Tests
using Test = std::function<void(Bench&)>;

void test_reset_values(Bench& b) {
  b.expect(b.read(kId) == 0x4D435444, "ID");
  b.expect(b.read(kVersion) == 0x00010000, "VERSION");
  b.expect(b.read(kBuild) == (uint32_t(kBusBits) << 16 | kQueues << 8 | kEngines), "BUILD");
  b.expect(b.read(kStatus) == 0x1, "STATUS reset");
  b.expect(b.read(kCrcPoly1) == 0x864CFB && b.read(kLiveCrcPoly1) == 0x864CFB, "CRC_POLY1 reset");
  b.expect(b.read(kCrcPoly2) == 0x800063 && b.read(kLiveCrcPoly2) == 0x800063, "CRC_POLY2 reset");
  for (int n = 0; n < 8; n++) {
    uint32_t expect = 0;
    for (int i = 0; i < 4; i++) expect |= uint32_t{kLteColPerm[4 * n + i]} << (8 * i);
    b.expect(b.read(kColPerm + 4 * n) == expect, "COLPERM reset");
    b.expect(b.read(kLiveColPerm + 4 * n) == expect, "LIVE_COLPERM reset");
  }
  for (int q = 0; q < kQueues; q++) {
    b.expect(b.read(queue_reg(q, kQCtrl)) == 0x100, "Q_CTRL reset");
    b.expect(b.read(queue_reg(q, kQStatus)) == 0x1, "Q_STATUS reset");
    b.expect(b.read(queue_reg(q, kIrqCoalesce)) == 0x1, "IRQ_COALESCE reset");
    b.expect(b.read(queue_reg(q, kSqTail)) == 0 && b.read(queue_reg(q, kCqTail)) == 0,
             "ring index reset");
  }
  b.expect(b.read(kIrqStatus) == 0 && b.read(kIrqEnable) == 0 && b.read(kFenceMask) == 0,
           "IRQ and fence reset");
  b.expect(b.read(kPerfEngineBusy) == 0 && b.read(kPerfRunningMax) == 0 &&
               b.read(kPerfDrainWait) == 0,
           "packing counters reset");
}

void test_access_errors(Bench& b) {
  bool error = false;
  for (uint32_t address : {0x01Cu, 0x02Cu, 0x068u, 0x0B0u, 0x0E8u, 0x0FCu,
                           static_cast<uint32_t>(queue_reg(kQueues, 0)), 0xFFCu}) {
    b.read(address, &error);
    b.expect(error, "read of an unmapped address without PSLVERR");
    b.expect(!b.write(address, 1), "write of an unmapped address without PSLVERR");
  }
  b.expect(!b.write(kId, 0), "write to ID accepted");
  b.expect(!b.write(kPerfCycles, 0), "write to PERF_CYCLES accepted");
  b.expect(!b.write(queue_reg(0, kSqHead), 1), "write to SQ_HEAD accepted");
  b.expect(!b.write(queue_reg(0, kCqTail), 1), "write to CQ_TAIL accepted");
  b.expect(b.read(queue_reg(0, kSqHead)) == 0, "refused write changed SQ_HEAD");
  b.read(kApply, &error);
  b.expect(!error && b.read(kApply) == 0, "APPLY reads as 0");
  b.expect(b.read(queue_reg(0, kQCmd)) == 0, "Q_CMD reads as 0");
}

void test_strobes(Bench& b) {
  b.expect(b.write(kIrqEnable, 0xFFFFFFFF, 0x4), "IRQ_ENABLE write");
  b.expect(b.read(kIrqEnable) == 0x10000, "IRQ_ENABLE byte strobes");
  b.expect(b.write(kIrqEnable, 0xFFFFFFFF, 0x1), "IRQ_ENABLE write");
  b.expect(b.read(kIrqEnable) == (0x10000u | ((1u << kQueues) - 1)), "IRQ_ENABLE valid bits");
  b.expect(b.write(kIrqEnable, 0), "IRQ_ENABLE clear");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x0000), "weight 0");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x100, "weight 0 reads as 1");
  b.expect(b.write(queue_reg(0, kIrqCoalesce), 0x00030000), "coalesce threshold 0");
  b.expect(b.read(queue_reg(0, kIrqCoalesce)) == 0x00030001, "threshold 0 reads as 1");
  b.expect(b.write(queue_reg(0, kIrqCoalesce), 0x1), "coalesce reset value");
}

void test_apply(Bench& b) {
  // A repeated entry is refused and changes nothing live
  b.expect(b.write(kCrcPoly1, 0x123456), "CRC_POLY1 staging");
  b.expect(b.write(kColPerm, 0x00000000), "COLPERM0 staging");
  b.expect(b.read(kLiveCrcPoly1) == 0x864CFB, "staging changed the live polynomial");
  b.expect(!b.write(kApply, 1), "APPLY of a non-permutation accepted");
  b.expect(b.read(kLiveCrcPoly1) == 0x864CFB, "refused APPLY changed the live polynomial");

  // Swap C(1) and C(2), then apply
  b.expect(b.write(kColPerm, 0x18100800), "COLPERM0 swap");
  b.expect(b.write(kApply, 1), "APPLY of a permutation refused");
  b.expect(b.read(kLiveColPerm) == 0x18100800, "LIVE_COLPERM0 after APPLY");
  b.expect(b.read(kLiveCrcPoly1) == 0x123456, "LIVE_CRC_POLY1 after APPLY");
  b.expect(b.top_->regs_ctx_crc_poly1 == 0x123456, "live polynomial output");
  b.expect(b.write(kColPerm, 0x18081000), "COLPERM0 back");
  b.expect(b.write(kCrcPoly1, 0x864CFB), "CRC_POLY1 back");
  b.expect(b.write(kApply, 1), "APPLY back");
}

void test_fence(Bench& b) {
  uint32_t all = kEngines >= 32 ? ~0u : (1u << kEngines) - 1;
  b.expect(!b.write(kFenceSet, all), "FENCE_SET of every engine accepted");
  b.expect(b.read(kFenceMask) == 0, "refused FENCE_SET changed the mask");
  if (kEngines > 1) {
    b.expect(b.write(kFenceSet, all >> 1), "FENCE_SET of all but one refused");
    b.expect(b.read(kFenceMask) == (all >> 1), "FENCE_MASK");
    b.expect(b.top_->regs_dec_fence_mask == (all >> 1), "fence mask output");
    b.expect(!b.write(kFenceSet, all), "FENCE_SET of the last engine accepted");
    b.expect(b.write(kFenceClear, all), "FENCE_CLEAR");
    b.expect(b.read(kFenceMask) == 0, "FENCE_MASK after clear");
  }
}

void configure_queue(Bench& b, int q, uint32_t sq_log2, uint32_t cq_log2, uint64_t cq_base) {
  b.expect(b.write(queue_reg(q, kSqSize), sq_log2), "SQ_SIZE while drained");
  b.expect(b.write(queue_reg(q, kCqSize), cq_log2), "CQ_SIZE while drained");
  b.expect(b.write(queue_reg(q, kCqBaseLo), static_cast<uint32_t>(cq_base)), "CQ_BASE_LO");
  b.expect(b.write(queue_reg(q, kCqBaseHi), static_cast<uint32_t>(cq_base >> 32)), "CQ_BASE_HI");
  b.sq_size_log2[q] = sq_log2;
}

void test_ring_checks(Bench& b) {
  configure_queue(b, 0, 2, 2, 0x12'3450'0000ull);
  b.expect(!b.write(queue_reg(0, kSqSize), 13), "SQ_SIZE 13 accepted");
  b.expect(!b.write(queue_reg(0, kSqTail), 8), "SQ_TAIL beyond 2*size accepted");
  b.expect(!b.write(queue_reg(0, kSqTail), 5), "SQ_TAIL more than size ahead accepted");
  b.expect(b.write(queue_reg(0, kSqTail), 4), "SQ_TAIL of a full ring refused");
  b.expect(b.read(queue_reg(0, kSqTail)) == 4, "SQ_TAIL");
  b.expect(!b.write(queue_reg(0, kCqHead), 1), "CQ_HEAD passing CQ_TAIL accepted");
  b.expect(!b.write(queue_reg(0, kCqHead), 9), "CQ_HEAD beyond 2*size accepted");

  // Doorbells move forward only
  b.expect(!b.write(queue_reg(0, kSqTail), 0), "SQ_TAIL moved back to SQ_HEAD accepted");
  b.expect(!b.write(queue_reg(0, kSqTail), 3), "SQ_TAIL moved back by one accepted");
  b.expect(b.write(queue_reg(0, kSqTail), 4), "SQ_TAIL rewritten with its own value refused");
  b.expect(b.read(queue_reg(0, kSqTail)) == 4, "SQ_TAIL after the refused writes");

  // Not drained: ring moves refused
  b.expect((b.read(queue_reg(0, kQStatus)) & 1) == 0, "queue with posted descriptors drained");
  b.expect(!b.write(queue_reg(0, kSqBaseLo), 0x1000), "SQ_BASE_LO while not drained accepted");
  b.expect(!b.write(queue_reg(0, kCqSize), 3), "CQ_SIZE while not drained accepted");

  // Run the four jobs, then CQ_HEAD may follow CQ_TAIL forward
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == 4; }, 2000);
  b.expect(b.accepts.size() == 4, "four acceptances");
  b.expect(!b.write(queue_reg(0, kSqBaseLo), 0x1000), "SQ_BASE_LO while enabled accepted");
  b.expect(!b.write(queue_reg(0, kCqHead), 5), "CQ_HEAD past CQ_TAIL accepted");
  b.expect(b.write(queue_reg(0, kCqHead), 2), "CQ_HEAD forward refused");
  b.expect(!b.write(queue_reg(0, kCqHead), 1), "CQ_HEAD moved back accepted");
  b.expect(b.write(queue_reg(0, kCqHead), 2), "CQ_HEAD rewritten with its own value refused");
  b.expect(b.write(queue_reg(0, kCqHead), 4), "CQ_HEAD up to CQ_TAIL refused");
  b.expect(b.read(queue_reg(0, kCqHead)) == 4, "CQ_HEAD");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x100), "disable");
  b.expect(b.read(queue_reg(0, kQStatus)) & 1, "queue drained after its jobs");
  b.expect(b.write(queue_reg(0, kSqBaseLo), 0x1040), "SQ_BASE_LO while drained refused");
  b.expect(b.read(queue_reg(0, kSqBaseLo)) == 0x1040, "SQ_BASE_LO readback");
}

// Starts a write so that its access cycle comes lead cycles before the
// acceptance due six cycles after the last one, and checks that the
// acceptance came then
bool write_before_next_accept(Bench& b, uint32_t address, uint32_t data, uint64_t lead,
                              const std::string& what) {
  uint64_t due = b.accept_cycles.back() + 6;
  while (b.cycle + 1 + lead < due) b.tick();
  size_t accepted = b.accepts.size();
  bool ok = b.write(address, data);
  b.run_until([&] { return b.cycle > due; }, 10);
  b.expect(b.accepts.size() == accepted + 1 && b.accept_cycles.back() == due,
           what + ": no acceptance when due");
  return ok;
}

bool write_with_next_accept(Bench& b, uint32_t address, uint32_t data, const std::string& what) {
  return write_before_next_accept(b, address, data, 0, what);
}

void test_doorbell_race(Bench& b) {
  // SQ_HEAD 1 and SQ_TAIL 2 on a two-entry ring. SQ_TAIL = 1 meets the
  // acceptance that moves SQ_HEAD to 2, so the new tail lies behind the head.
  configure_queue(b, 0, 1, 3, 0x50'0000'0000ull);
  b.expect(b.write(queue_reg(0, kSqTail), 2), "doorbell");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.run_until([&] { return b.accepts.size() == 1; }, 200);
  b.expect(b.accepts.size() == 1, "first acceptance");
  b.expect(!write_with_next_accept(b, queue_reg(0, kSqTail), 1, "SQ_TAIL"),
           "SQ_TAIL behind the advanced SQ_HEAD accepted");
  b.expect(b.read(queue_reg(0, kSqHead)) == 2 && b.read(queue_reg(0, kSqTail)) == 2,
           "SQ indices after the refused doorbell");
  b.run_until([&] { return false; }, 50);
  b.expect(b.accepts.size() == 2, "acceptance from an empty ring");

  // Two-slot completion ring with CQ_HEAD 2, CQ_TAIL 2 and reservations at 3.
  // Moving CQ_HEAD back to 1 leaves a full ring, and the acceptance in the
  // same cycle would make it three.
  Bench c;
  c.reset();
  c.cpl_delay = 40;
  configure_queue(c, 0, 2, 1, 0x51'0000'0000ull);
  c.expect(c.write(queue_reg(0, kSqTail), 4), "doorbell");
  c.expect(c.write(queue_reg(0, kQCtrl), 0x101), "enable");
  c.run_until([&] { return c.read(queue_reg(0, kCqTail)) == 2; }, 500);
  c.expect(c.accepts.size() == 2, "acceptance beyond the completion ring");
  c.expect(c.write(queue_reg(0, kCqHead), 2), "CQ_HEAD");
  c.run_until([&] { return c.accepts.size() == 3; }, 200);
  c.expect(!write_with_next_accept(c, queue_reg(0, kCqHead), 1, "CQ_HEAD"),
           "CQ_HEAD a slot short of the advanced reservations accepted");
  c.expect(c.read(queue_reg(0, kCqHead)) == 2, "CQ_HEAD after the refused write");
  std::string failure = c.take_failure();
  b.expect(failure.empty(), failure);
}

void test_cq_head_back_before_accept(Bench& b) {
  // Two-slot completion ring with CQ_HEAD 2, CQ_TAIL 2 and reservations at 3.
  // The arbiter sampled a free slot two cycles before its acceptance, so
  // moving CQ_HEAD back to 1 in between would let it reserve a third slot.
  for (uint64_t lead : {1, 2}) {
    Bench c;
    c.reset();
    c.cpl_delay = 40;
    configure_queue(c, 0, 2, 1, 0x53'0000'0000ull);
    c.expect(c.write(queue_reg(0, kSqTail), 4), "doorbell");
    c.expect(c.write(queue_reg(0, kQCtrl), 0x101), "enable");
    c.run_until([&] { return c.read(queue_reg(0, kCqTail)) == 2; }, 500);
    c.expect(c.accepts.size() == 2, "acceptance beyond the completion ring");
    c.expect(c.write(queue_reg(0, kCqHead), 2), "CQ_HEAD");
    c.run_until([&] { return c.accepts.size() == 3; }, 200);
    std::string what = "CQ_HEAD " + std::to_string(lead) + " cycles before an acceptance";
    c.expect(!write_before_next_accept(c, queue_reg(0, kCqHead), 1, lead, what),
             what + ": moved back without PSLVERR");
    c.expect(c.read(queue_reg(0, kCqHead)) == 2, what + ": CQ_HEAD after the refused write");
    c.run_until([&] { return false; }, 60);
    c.expect(c.accepts.size() == 4, what + ": acceptance into a full completion ring");
    std::string failure = c.take_failure();
    b.expect(failure.empty(), failure);
  }
}

void test_sq_tail_back_held_head(Bench& b) {
  // SQ_HEAD 0 and SQ_TAIL 1 with the head held for want of decode room. The
  // context unit keeps a held head valid whatever SQ_TAIL does (the model
  // here would drop it), so SQ_TAIL = 0 must be refused.
  b.room_decode = false;
  configure_queue(b, 0, 1, 3, 0x54'0000'0000ull);
  b.expect(b.write(queue_reg(0, kSqTail), 1), "doorbell");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.run_until([&] { return (b.read(queue_reg(0, kQStatus)) & 0x4) != 0; }, 200);
  b.expect(b.accepts.empty(), "acceptance without decode room");
  b.expect(!b.write(queue_reg(0, kSqTail), 0), "SQ_TAIL moved back past a held head accepted");
  b.expect(b.read(queue_reg(0, kSqTail)) == 1, "SQ_TAIL after the refused write");
  b.room_decode = true;
  b.run_until([&] { return false; }, 100);
  b.expect(b.accepts.size() == 1, "one acceptance of the held head");
  b.expect(b.read(queue_reg(0, kSqHead)) == 1 && b.read(queue_reg(0, kSqTail)) == 1,
           "SQ indices after the held head was accepted");
}

void test_cq_head_full_ring(Bench& b) {
  // One-slot completion ring with its slot reserved and CQ_TAIL 0. CQ_HEAD = 1
  // would pass CQ_TAIL and free the slot before its record is written.
  b.cpl_delay = 100;
  configure_queue(b, 0, 2, 0, 0x52'0000'0000ull);
  b.expect(b.write(queue_reg(0, kSqTail), 2), "doorbell");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.run_until([&] { return b.accepts.size() == 1; }, 200);
  b.expect(b.read(queue_reg(0, kCqTail)) == 0, "completion written early");
  b.expect(!b.write(queue_reg(0, kCqHead), 1), "CQ_HEAD a full ring past CQ_TAIL accepted");
  b.expect(b.read(queue_reg(0, kCqHead)) == 0, "CQ_HEAD after the refused write");
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == 1; }, 500);
  b.expect(b.accepts.size() == 1, "second acceptance into a full completion ring");

  // Once the record is written the same head is legal
  b.expect(b.write(queue_reg(0, kCqHead), 1), "CQ_HEAD up to CQ_TAIL refused");
  b.run_until([&] { return b.accepts.size() == 2; }, 200);
  b.expect(b.accepts.size() == 2, "no acceptance after CQ_HEAD freed the slot");
}

// Runs jobs through one or more queues and checks the completion ring contents
void check_ring(Bench& b, int q, uint64_t cq_base, uint32_t cq_log2, int expected) {
  // Later laps overwrite earlier records, so only the last one in each slot is compared
  std::map<uint32_t, Completion> latest;
  int found = 0;
  for (const auto& completion : b.sent) {
    if (completion.queue != q) continue;
    latest[static_cast<uint32_t>(found) & ((1u << cq_log2) - 1)] = completion;
    found++;
  }
  for (const auto& [slot, completion] : latest) {
    uint64_t address = cq_base + 16ull * slot;
    for (int word = 0; word < 4; word++) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; byte++) {
        auto it = b.memory.find(address + 4 * word + byte);
        value |= uint32_t{it == b.memory.end() ? 0u : it->second} << (8 * byte);
      }
      b.expect(value == completion.word[word], "completion record in the wrong slot or damaged");
    }
  }
  b.expect(found == expected, "wrong number of completions for a queue");
}

void test_completion_flow(Bench& b) {
  uint64_t base = 0x45'6780'0000ull + (kBusBytes > 16 ? 16 : 0);
  configure_queue(b, 0, 3, 2, base);
  b.expect(b.write(queue_reg(0, kIrqCoalesce), 3), "coalesce threshold 3");
  b.expect(b.write(kIrqEnable, 1), "IRQ_ENABLE");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable queue 0");
  b.expect(b.write(queue_reg(0, kSqTail), 6), "doorbell");

  // The completion ring has 4 slots, so the fifth job waits for CQ_HEAD
  b.run_until([&] { return b.accepts.size() == 4; }, 2000);
  b.run_until([&] { return false; }, 200);
  b.expect(b.accepts.size() == 4, "acceptance without a free completion slot");
  b.expect(b.read(queue_reg(0, kCqTail)) == 4, "CQ_TAIL after four completions");
  b.expect(b.top_->irq, "no interrupt after three completions");
  b.expect(b.read(kIrqStatus) == 1, "IRQ_STATUS bit 0");
  b.expect(b.write(kIrqStatus, 1), "IRQ_STATUS clear");
  b.expect(b.read(kIrqStatus) == 0 && !b.top_->irq, "IRQ_STATUS W1C");
  b.expect(b.write(queue_reg(0, kCqHead), 3), "CQ_HEAD");
  b.run_until([&] { return b.accepts.size() == 6; }, 2000);
  b.run_until([&] { return false; }, 200);
  b.expect(b.read(queue_reg(0, kCqTail)) == 6, "CQ_TAIL after six completions");
  b.expect(b.read(queue_reg(0, kStatDone)) == 6, "STAT_DONE");
  b.expect(b.read(queue_reg(0, kSqHead)) == 6, "SQ_HEAD");
  b.expect(b.read(kIrqStatus) == 1, "second coalesced interrupt");
  check_ring(b, 0, base, 2, 6);
  b.expect(b.write(kIrqStatus, 1), "IRQ_STATUS clear");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x100), "disable queue 0");
  b.run_until([&] { return false; }, 20);
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x1, "queue drained after its jobs");
}

void test_weighted_round_robin(Bench& b) {
  if (kQueues < 2) return;
  configure_queue(b, 0, 5, 5, 0x10'0000'0000ull);
  configure_queue(b, 1, 5, 5, 0x11'0000'0000ull);
  b.expect(b.write(queue_reg(0, kSqTail), 24), "doorbell 0");
  b.expect(b.write(queue_reg(1, kSqTail), 24), "doorbell 1");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x301), "queue 0 weight 3");
  b.expect(b.write(queue_reg(1, kQCtrl), 0x101), "queue 1 weight 1");
  b.run_until([&] { return b.accepts.size() >= 16; }, 4000);

  // The first grant may land anywhere in the pattern, so look for it
  std::string order;
  for (size_t n = 0; n < 16 && n < b.accepts.size(); n++) order += char('0' + b.accepts[n].first);
  b.expect(order.find("0001000100010") != std::string::npos, "weighted order " + order);

  // Pause queue 0: only queue 1 may be accepted afterwards
  b.expect(b.write(queue_reg(0, kQCtrl), 0x303), "pause queue 0");
  size_t after = b.accepts.size();
  b.run_until([&] { return false; }, 300);
  for (size_t n = after; n < b.accepts.size(); n++) {
    b.expect(b.accepts[n].first == 1, "acceptance from a paused queue");
  }
  b.expect(b.write(queue_reg(1, kQCtrl), 0x100), "disable queue 1");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x300), "disable queue 0");
  b.run_until([&] { return b.jobs.empty(); }, 4000);
}

// Exact grant order with every enabled queue eligible from the same cycle.
// Weights of -1 leave the queue disabled; 0 is written and reads as 1.
void check_grant_order(Bench& b, const std::vector<int>& weights) {
  std::string name = "weights";
  for (int w : weights) name += " " + std::to_string(w);
  b.room_decode = false;
  std::vector<int> pattern;
  for (int q = 0; q < kQueues; q++) {
    int weight = q < static_cast<int>(weights.size()) ? weights[q] : -1;
    configure_queue(b, q, 6, 6, 0x70'0000'0000ull + (uint64_t{1} << 24) * q);
    b.expect(b.write(queue_reg(q, kSqTail), 64), "doorbell");
    if (weight < 0) continue;
    b.expect(b.write(queue_reg(q, kQCtrl), 1u | static_cast<uint32_t>(weight) << 8), "Q_CTRL");
    for (int n = 0; n < std::max(weight, 1); n++) pattern.push_back(q);
  }
  b.run_until([&] { return false; }, 20);
  b.expect(b.accepts.empty(), "acceptance without decode room");

  // Every head is valid, so room makes every enabled queue eligible at once
  b.room_decode = true;
  size_t wanted = 3 * pattern.size();
  b.run_until([&] { return b.accepts.size() >= wanted; }, 20 * static_cast<int>(wanted) + 100);
  b.expect(b.accepts.size() >= wanted, name + ": too few acceptances");
  if (b.accepts.size() < wanted) return;

  // The first grant opens the turn of some queue; from there the order is fixed
  size_t phase = 0;
  while (phase < pattern.size() && pattern[phase] != b.accepts[0].first) phase++;
  std::string seen;
  std::string expected;
  for (size_t n = 0; n < wanted; n++) {
    seen += static_cast<char>('0' + b.accepts[n].first);
    expected += static_cast<char>('0' + pattern[(phase + n) % pattern.size()]);
  }
  b.expect(seen == expected, name + ": grant order " + seen + ", expected " + expected);
  for (size_t n = 1; n < wanted; n++) {
    b.expect(b.accept_cycles[n] - b.accept_cycles[n - 1] >= 6,
             name + ": acceptances closer than six cycles");
  }
}

void test_grant_order(Bench& b) {
  const std::vector<std::vector<int>> sets = {
      {1, 1, 1, 1, 1, 1, 1, 1}, {3, 1, 4, 2, 5, 1, 2, 6}, {15, 1, 0, 2, 1, 1, 1, 1},
      {2, -1, 3, 1, -1, 4, 1, 2}, {1, 2, 3, 4},
  };
  for (const auto& weights : sets) {
    Bench bench;
    bench.reset();
    check_grant_order(bench, weights);
    std::string failure = bench.take_failure();
    b.expect(failure.empty(), failure);
  }
}

void test_room_and_class(Bench& b) {
  configure_queue(b, 0, 3, 3, 0x20'0000'0000ull);
  b.room_decode = false;
  b.head_class[0] = 0;
  b.expect(b.write(queue_reg(0, kSqTail), 2), "doorbell");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.run_until([&] { return false; }, 100);
  b.expect(b.accepts.empty(), "decode head accepted without decode room");
  b.head_class[0] = 2;
  b.run_until([&] { return b.accepts.size() == 2; }, 200);
  b.expect(b.accepts.size() == 2, "error head not accepted without room");
  b.room_decode = true;
  b.expect(b.write(queue_reg(0, kQCtrl), 0x100), "disable");
  b.run_until([&] { return b.jobs.empty(); }, 2000);
}

void test_completion_error(Bench& b) {
  uint64_t base = 0x30'0000'0000ull;
  configure_queue(b, 0, 3, 3, base);
  b.error_address = base + 16;
  b.bad_status_for = {0};
  b.expect(b.write(kIrqEnable, 0x10000), "IRQ_ENABLE error");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.expect(b.write(queue_reg(0, kSqTail), 2), "doorbell");
  b.run_until([&] { return b.top_->irq; }, 2000);
  b.run_until([&] { return false; }, 100);
  b.expect(b.top_->irq, "no interrupt for a failed completion write");
  b.expect(b.read(kStatus) & 2, "STATUS.error");
  b.expect(b.read(kError) == 0x1, "ERROR with queue 0");
  b.expect((b.read(queue_reg(0, kQCtrl)) & 2) != 0, "queue not paused by the error");
  b.expect(b.read(queue_reg(0, kStatDone)) == 1, "STAT_DONE counts written records only");
  b.expect(b.read(queue_reg(0, kStatError)) == 1, "STAT_ERROR");
  b.expect(b.write(kError, 1) && b.write(kIrqStatus, 0x10000), "error clear");
  b.expect((b.read(kStatus) & 2) == 0 && !b.top_->irq, "error cleared");
}

// First error on queue 0, left standing in ERROR with its IRQ_STATUS bit
// cleared, then a second error whose response the bench returns offset cycles
// before a clear of IRQ_STATUS bit 16 or of ERROR bit 0 starts. A new error
// wins over a clear in the same cycle (interface specification, Interrupt).
// Returns whether irq showed the second error before the clear.
bool race_error_with_clear(Bench& b, uint32_t address, int offset, const std::string& what) {
  uint64_t base = 0x38'0000'0000ull;
  auto record = [&](int q, uint32_t slot) { return base + (uint64_t{1} << 24) * q + 16 * slot; };
  std::vector<bool> irq_at;
  b.each_cycle = [&] {
    irq_at.resize(b.cycle + 1);
    irq_at[b.cycle] = b.top_->irq;
  };

  // Standing error
  configure_queue(b, 0, 3, 3, record(0, 0));
  b.error_address = record(0, 0);
  b.expect(b.write(kIrqEnable, 0x10000), what + ": IRQ_ENABLE");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), what + ": enable");
  b.expect(b.write(queue_reg(0, kSqTail), 1), what + ": doorbell");
  b.run_until([&] { return b.top_->irq; }, 2000);
  b.expect(b.top_->irq && b.read(kError) == 0x1, what + ": first error");

  // We can't see when a write lands inside the block, so we time a lone clear
  // of bit 16 on irq and use the same delay for the racing clear. This takes
  // ERROR to be written at the same point of the access as IRQ_STATUS.
  uint64_t start = b.cycle;
  b.expect(b.write(kIrqStatus, 0x10000), what + ": IRQ_STATUS clear");
  b.run_until([&] { return false; }, 10);
  uint64_t delay = 1;
  while (start + delay < b.cycle && irq_at[start + delay]) delay++;
  b.expect(start + delay < b.cycle && !b.top_->irq, what + ": lone clear never reached irq");

  // Racing error, from a second queue where the build has one
  int second = kQueues > 1 ? 1 : 0;
  uint32_t slot = second == 0 ? 1 : 0;
  if (second != 0) configure_queue(b, second, 3, 3, record(second, 0));
  b.error_address = record(second, slot);
  uint64_t quiet = b.cycle;
  b.expect(b.write(queue_reg(second, kQCtrl), 0x101), what + ": enable or resume");
  b.expect(b.write(queue_reg(second, kSqTail), slot + 1), what + ": doorbell");
  b.run_until([&] { return !b.responses.empty(); }, 2000);
  b.expect(b.responses.size() == 1 && b.responses.front().second == 2,
           what + ": no error response pending");
  if (b.responses.empty()) return false;
  uint64_t respond = b.responses.front().first;
  b.expect(b.cycle <= respond + offset, what + ": response due before the clear could start");

  // Clear
  while (b.cycle < respond + offset) b.tick();
  start = b.cycle;
  b.expect(b.write(address, address == kError ? 0x1 : 0x10000), what + ": clear");
  b.run_until([&] { return false; }, 40);
  bool seen = false;
  for (uint64_t cycle = quiet; cycle < start + delay; cycle++) seen = seen || irq_at[cycle];
  b.each_cycle = nullptr;

  // Outcome
  uint32_t error = b.read(kError);
  bool flagged = (b.read(kStatus) & 2) != 0;
  bool pending = (b.read(kIrqStatus) & 0x10000) != 0;
  std::string when = seen ? " with the error seen first" : " with the error not seen first";
  if (address == kIrqStatus) {
    b.expect(pending == !seen && b.top_->irq == !seen, what + when + ": IRQ_STATUS bit 16 or irq");
    b.expect(error == 0x1 && flagged, what + when + ": standing ERROR changed to " +
                                          std::to_string(error));
  } else {
    uint32_t expected = seen ? 0 : static_cast<uint32_t>(second) << 8 | 1;
    b.expect(pending && b.top_->irq, what + when + ": error interrupt lost");
    b.expect(error == expected && flagged == !seen,
             what + when + ": ERROR " + std::to_string(error) + ", expected " +
                 std::to_string(expected));
  }
  b.expect((b.read(queue_reg(second, kQCtrl)) & 2) != 0, what + ": queue not paused by the error");
  return seen;
}

// Sweeps the clear across the error so that one run must meet it at the same edge
void test_error_clear_race(Bench& b) {
  for (uint32_t address : {kIrqStatus, kError}) {
    std::string name = address == kError ? "ERROR clear" : "IRQ_STATUS clear";
    bool seen_first = false;
    bool unseen_first = false;
    for (int offset = -4; offset <= 8; offset++) {
      Bench run;
      run.reset();
      std::string what = name + " at offset " + std::to_string(offset);
      if (race_error_with_clear(run, address, offset, what)) {
        seen_first = true;
      } else {
        unseen_first = true;
      }
      std::string failure = run.take_failure();
      b.expect(failure.empty(), failure);
    }
    b.expect(seen_first && unseen_first, name + ": every offset on one side of the error");
  }
}

void test_perf(Bench& b) {
  uint32_t first = b.read(kPerfCycles);
  uint32_t second = b.read(kPerfCycles);
  b.expect(second > first, "PERF_CYCLES does not count");
  b.top_->dec_regs_perf_block = 1;
  b.tick();
  b.tick();
  b.top_->dec_regs_perf_block = 0;
  b.expect(b.read(kPerfBlocks) == 2, "PERF_BLOCKS");
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  b.expect(b.read(kPerfBlocks) == 0 && b.read(kPerfCycles) < 10, "performance counters clear");
  b.expect(b.read(kPerfBusy) == 0, "PERF_BUSY");
}

// Longest run of idle-ready cycles
void test_perf_idle_max(Bench& b) {
  auto idle_for = [&](int cycles) {
    b.top_->dec_regs_perf_idle_ready = 1;
    for (int n = 0; n < cycles; n++) b.tick();
    b.top_->dec_regs_perf_idle_ready = 0;
  };
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  b.expect(b.read(kPerfIdleMax) == 0, "PERF_IDLE_MAX after a clear");
  for (int run : {3, 7, 2, 7, 5}) {
    idle_for(run);
    b.tick();
  }
  b.expect(b.read(kPerfIdleReady) == 24, "PERF_IDLE_READY");
  b.expect(b.read(kPerfIdleMax) == 7, "PERF_IDLE_MAX of runs 3, 7, 2, 7, 5");
  b.expect(!b.write(kPerfIdleMax, 0), "write to PERF_IDLE_MAX accepted");

  idle_for(1);
  b.expect(b.read(kPerfIdleMax) == 7, "a short run changed PERF_IDLE_MAX");
  idle_for(20);
  b.expect(b.read(kPerfIdleMax) == 20, "PERF_IDLE_MAX of a longer run");
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  b.expect(b.read(kPerfIdleMax) == 0 && b.read(kPerfIdleReady) == 0, "clear of PERF_IDLE_MAX");

  // A run across a clear counts from the clear, like PERF_IDLE_READY
  b.top_->dec_regs_perf_idle_ready = 1;
  b.tick();
  b.tick();
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL during a run");
  for (int n = 0; n < 5; n++) b.tick();
  b.top_->dec_regs_perf_idle_ready = 0;
  uint32_t counted = b.read(kPerfIdleReady);
  b.expect(counted >= 5 && b.read(kPerfIdleMax) == counted,
           "PERF_IDLE_MAX of one run differs from PERF_IDLE_READY");
  b.expect(b.read(kPerfIdleNotReady) == 0, "PERF_IDLE_NOT_READY");
}

// Engine cycles, most blocks at once and drain waits, each against a sum or maximum kept here
// of the values driven on the decoder's counter inputs
struct PackingCounts {
  uint32_t engine_busy = 0, running_max = 0, drain_wait = 0;
};

PackingCounts drive_packing(Bench& b, std::mt19937& random, int cycles) {
  PackingCounts counts;
  for (int n = 0; n < cycles; n++) {
    // Full and empty values come up often, the rest at random
    uint32_t engines = random() % 4 == 0 ? kEngines : random() % (kEngines + 1);
    uint32_t blocks = random() % (kMostBlocks + 1);
    bool drain_wait = random() % 3 == 0;
    b.top_->dec_regs_perf_engines = engines;
    b.top_->dec_regs_perf_blocks = blocks;
    b.top_->dec_regs_perf_drain_wait = drain_wait;
    b.tick();
    counts.engine_busy += engines;
    counts.running_max = std::max(counts.running_max, blocks);
    counts.drain_wait += drain_wait;
  }
  b.top_->dec_regs_perf_engines = 0;
  b.top_->dec_regs_perf_blocks = 0;
  b.top_->dec_regs_perf_drain_wait = 0;
  return counts;
}

void expect_packing(Bench& b, const PackingCounts& counts, const std::string& what) {
  uint32_t engine_busy = b.read(kPerfEngineBusy);
  uint32_t running_max = b.read(kPerfRunningMax);
  uint32_t drain_wait = b.read(kPerfDrainWait);
  b.expect(engine_busy == counts.engine_busy, what + ": PERF_ENGINE_BUSY " +
                                                  std::to_string(engine_busy) + ", expected " +
                                                  std::to_string(counts.engine_busy));
  b.expect(running_max == counts.running_max, what + ": PERF_RUNNING_MAX " +
                                                  std::to_string(running_max) + ", expected " +
                                                  std::to_string(counts.running_max));
  b.expect(drain_wait == counts.drain_wait, what + ": PERF_DRAIN_WAIT " +
                                                std::to_string(drain_wait) + ", expected " +
                                                std::to_string(counts.drain_wait));
}

void test_perf_packing(Bench& b) {
  std::mt19937 random(11);
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  expect_packing(b, drive_packing(b, random, 500), "random run");
  b.expect(b.read(kPerfBusy) == 0 && b.read(kPerfIdleReady) == 0 &&
               b.read(kPerfIdleNotReady) == 0,
           "packing inputs moved another counter");

  // Read-only, and the counters keep their values through refused writes
  PackingCounts before{b.read(kPerfEngineBusy), b.read(kPerfRunningMax), b.read(kPerfDrainWait)};
  for (uint32_t address : {kPerfEngineBusy, kPerfRunningMax, kPerfDrainWait}) {
    b.expect(!b.write(address, 0), "write to a packing counter accepted");
  }
  expect_packing(b, before, "after refused writes");

  // A clear restarts all three, and a second run counts from it
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  expect_packing(b, PackingCounts{}, "after a clear");
  expect_packing(b, drive_packing(b, random, 300), "run after a clear");
}

// The maximum only grows until a clear, and a clear during a run takes the next value
void test_perf_running_max(Bench& b) {
  auto hold = [&](uint32_t blocks, int cycles) {
    b.top_->dec_regs_perf_blocks = blocks;
    for (int n = 0; n < cycles; n++) b.tick();
  };
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  hold(1, 3);
  hold(2, 1);
  hold(1, 5);
  hold(0, 2);
  b.expect(b.read(kPerfRunningMax) == 2, "PERF_RUNNING_MAX of 1, 2, 1, 0");
  hold(kMostBlocks, 1);
  hold(1, 4);
  b.expect(b.read(kPerfRunningMax) == kMostBlocks, "PERF_RUNNING_MAX of a full array");
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL while one block runs");
  b.expect(b.read(kPerfRunningMax) == 1, "PERF_RUNNING_MAX after a clear with one block running");
  hold(0, 1);
  b.expect(b.write(kPerfCtrl, 1), "PERF_CTRL");
  b.expect(b.read(kPerfRunningMax) == 0, "PERF_RUNNING_MAX after a clear");
}

bool flushing(Bench& b, int q) { return get_field(b.top_->regs_ctx_flush, q, 1); }

uint32_t record_status(Bench& b, uint64_t cq_base, uint32_t slot) {
  auto it = b.memory.find(cq_base + 16ull * slot);
  return it == b.memory.end() ? 0xFFu : it->second;
}

// Statistics expected from the records, by the rules of the register table.
// A duo-binary record carries N in its k field and decodes 2N bits.
struct Stats {
  uint32_t word[12] = {};
  void count(const uint32_t record[4], bool duo_binary = false) {
    uint32_t status = record[0] & 0xFF;
    bool decode = !(record[1] & kEncode);
    uint32_t k = (record[2] & 0x1FFF) * (duo_binary ? 2 : 1);
    uint32_t iterations = (record[1] >> 16) & 0xF;
    bool crc_fail = (record[1] & kCrcChecked) && !(record[1] & kCrcPass);
    switch (status) {
      case kCplOk: word[crc_fail ? 2 : 1]++; break;
      case kCplInvalid: word[3]++; break;
      case kCplFetchError: word[4]++; break;
      case kCplDmaError: word[5]++; break;
      case kCplAborted: word[6]++; break;
      case kCplFlushed: word[7]++; break;
      default: break;
    }
    if (decode) {
      uint64_t bits = (uint64_t{word[9]} << 32 | word[8]) + (status == kCplOk ? k : 0);
      word[8] = static_cast<uint32_t>(bits);
      word[9] = static_cast<uint32_t>(bits >> 32) & 0xFFFF;
      word[10] += iterations;
      if (record[1] & kEarlyStop) word[11]++;
    }
  }
};

void check_stats(Bench& b, int q, const Stats& expected, const std::string& what) {
  for (uint32_t word = 1; word < 12; word++) {
    bool error = true;
    uint32_t value = b.read(stat_reg(q, 4 * word), &error);
    b.expect(!error, "QSTAT read refused");
    b.expect(value == expected.word[word], what + ": QSTAT word " + std::to_string(word) +
                                               " is " + std::to_string(value) + ", expected " +
                                               std::to_string(expected.word[word]));
  }
}

void test_stats(Bench& b) {
  uint64_t base = 0x60'0000'0000ull;
  const uint32_t records[][3] = {
      {kCplOk, kCrcChecked | kCrcPass | kEarlyStop | 3u << 16, 6144},
      {kCplOk, kCrcChecked | 8u << 16, 40},
      {kCplOk, 5u << 16, 1024},
      {kCplOk, kEncode, 512},
      {kCplInvalid | 7u << 8, 0, 2000},
      {kCplInvalid | 2u << 8, kEncode | 4u << 16, 48},
      {kCplFetchError, 0, 0},
      {kCplDmaError | 1u << 8, 2u << 16, 256},
      {kCplAborted, 0, 3072},
      {kCplFlushed, 0, 0},
      {7, kEarlyStop | 1u << 16, 80},
      {kCplOk, kCrcChecked | kCrcPass | 6u << 16, 4096},
  };
  const size_t count = sizeof records / sizeof records[0];
  size_t next = 0;
  b.record_for = [&](Job& job) {
    const uint32_t* record = records[next % count];
    job.word[0] = (job.word[0] & 0xFFFF0000u) | record[0];
    job.word[1] = (job.word[1] & 0xFFFFu) | record[1];
    job.word[2] = record[2];
    next++;
  };

  for (int q = 0; q < kQueues; q++) {
    for (uint32_t word = 0; word < 12; word++) {
      b.expect(b.read(stat_reg(q, 4 * word)) == 0, "QSTAT reset value");
    }
  }

  // The last record's write fails, so it counts nowhere
  configure_queue(b, 0, 4, 4, base);
  b.error_address = base + 16 * (count - 1);
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.expect(b.write(queue_reg(0, kSqTail), count), "doorbell");
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == count; }, 4000);
  b.run_until([&] { return false; }, 10);
  Stats first;
  for (size_t n = 0; n + 1 < count; n++) {
    uint32_t record[4] = {records[n][0], records[n][1], records[n][2], 0};
    first.count(record);
  }
  check_stats(b, 0, Stats{}, "before a snapshot");
  b.expect(b.write(stat_reg(0, kQStatCtrl), 1, 0x2), "QSTAT_CTRL without its low byte");
  check_stats(b, 0, Stats{}, "snapshot without its strobe");
  b.expect(b.write(stat_reg(0, kQStatCtrl), 1), "QSTAT_CTRL snapshot");
  check_stats(b, 0, first, "first snapshot");
  b.expect(b.read(queue_reg(0, kStatDone)) == count - 1, "STAT_DONE");
  if (kQueues > 1) {
    b.expect(b.write(stat_reg(kQueues - 1, kQStatCtrl), 1), "QSTAT_CTRL of another queue");
    check_stats(b, kQueues - 1, Stats{}, "queue without completions");
  }

  // Clear alone keeps the snapshot; the next snapshot is empty
  b.expect(b.write(stat_reg(0, kQStatCtrl), 2), "QSTAT_CTRL clear");
  check_stats(b, 0, first, "snapshot after a clear");
  b.expect(b.write(stat_reg(0, kQStatCtrl), 1), "QSTAT_CTRL snapshot");
  check_stats(b, 0, Stats{}, "snapshot after a clear");

  // Two more records, then snapshot and clear together
  b.error_address = ~uint64_t{0};
  b.expect(b.write(kError, 1), "ERROR clear");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "resume after the write error");
  b.expect(b.write(queue_reg(0, kCqHead), count), "CQ_HEAD");
  b.expect(b.write(queue_reg(0, kSqTail), count + 2), "doorbell");
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == count + 2; }, 4000);
  b.run_until([&] { return false; }, 10);
  Stats second;
  for (size_t n = count; n < count + 2; n++) {
    uint32_t record[4] = {records[n % count][0], records[n % count][1], records[n % count][2], 0};
    second.count(record);
  }
  b.expect(b.write(stat_reg(0, kQStatCtrl), 3), "QSTAT_CTRL snapshot and clear");
  check_stats(b, 0, second, "snapshot taken with a clear");
  b.expect(b.write(stat_reg(0, kQStatCtrl), 1), "QSTAT_CTRL snapshot");
  check_stats(b, 0, Stats{}, "live counters after snapshot and clear");
  b.record_for = nullptr;
}

// Duo-binary records beside LTE ones. Only a decode with status OK adds to
// QSTAT_BITS, and it adds 2N.
void test_stats_duo_binary(Bench& b) {
  uint64_t base = 0x61'0000'0000ull;
  struct DuoRecord {
    uint32_t word0, word1, k;
    bool duo_binary;
  };
  const DuoRecord records[] = {
      {kCplOk, kCrcChecked | kCrcPass | 4u << 16, 2400, true},
      {kCplOk, kEncode, 2400, true},
      {kCplInvalid | 14u << 8, 0, 48, true},
      {kCplInvalid | 8u << 8, kEncode, 752, true},
      {kCplDmaError | 4u << 8, kCrcChecked | kCrcPass | 3u << 16, 752, true},
      {kCplAborted, 0, 1000, true},
      {kCplOk, kCrcChecked | 8u << 16, 24, true},
      {kCplOk, 5u << 16, 6144, false},
      {kCplOk, kEarlyStop | 1u << 16, 24, true},
      {kCplOk, kEncode, 6144, false},
  };
  const size_t count = sizeof records / sizeof records[0];
  size_t next = 0;
  b.record_for = [&](Job& job) {
    const DuoRecord& record = records[next % count];
    job.word[0] = (job.word[0] & 0xFFFF0000u) | record.word0;
    job.word[1] = (job.word[1] & 0xFFFFu) | record.word1;
    job.word[2] = record.k;
    job.duo_binary = record.duo_binary;
    next++;
  };

  const int q = kQueues - 1;
  configure_queue(b, q, 4, 4, base);
  b.expect(b.write(queue_reg(q, kQCtrl), 0x101), "enable");
  b.expect(b.write(queue_reg(q, kSqTail), count), "doorbell");
  b.run_until([&] { return b.read(queue_reg(q, kCqTail)) == count; }, 4000);
  b.run_until([&] { return false; }, 10);
  b.expect(b.read(queue_reg(q, kCqTail)) == count, "duo-binary records not all written");
  b.expect(b.write(stat_reg(q, kQStatCtrl), 1), "QSTAT_CTRL snapshot");

  Stats expected;
  for (const DuoRecord& record : records) {
    uint32_t words[4] = {record.word0, record.word1, record.k, 0};
    expected.count(words, record.duo_binary);
  }
  check_stats(b, q, expected, "duo-binary records");
  // 2 x 2400 and 2 x 24 twice from the duo-binary decodes with status OK, 6144 from the LTE one
  b.expect(b.read(stat_reg(q, kQStatBitsLo)) == 2 * 2400 + 2 * 24 + 2 * 24 + 6144,
           "QSTAT_BITS of the duo-binary records");
  b.expect(b.read(stat_reg(q, kQStatBitsHi)) == 0, "QSTAT_BITS_HI of the duo-binary records");

  // The code stays out of the record's memory image
  check_ring(b, q, base, 4, static_cast<int>(count));
  b.record_for = nullptr;
}

void test_stats_access(Bench& b) {
  bool error = false;
  b.expect(b.read(stat_reg(0, kQStatCtrl), &error) == 0 && !error, "QSTAT_CTRL reads as 0");
  for (uint32_t offset : {kQStatOk, kQStatBitsHi, kQStatEarlyStop}) {
    b.expect(!b.write(stat_reg(0, offset), 0), "write to a QSTAT counter accepted");
  }
  for (uint32_t offset : {0x30u, 0x34u, 0x38u, 0x3Cu}) {
    b.read(stat_reg(0, offset), &error);
    b.expect(error, "read of an unmapped QSTAT offset without PSLVERR");
    b.expect(!b.write(stat_reg(0, offset), 1), "write of an unmapped QSTAT offset accepted");
  }
  for (int q = kQueues; q < 8 + kQueues && stat_reg(q, 0) < 0x1000; q++) {
    b.read(stat_reg(q, kQStatOk), &error);
    b.expect(error, "QSTAT of a queue outside the build without PSLVERR");
    b.expect(!b.write(stat_reg(q, kQStatCtrl), 1), "QSTAT_CTRL outside the build accepted");
  }
}

// Flush with a full completion ring, writes during the flush, then a held resume
void test_flush(Bench& b) {
  uint64_t base = 0x50'0000'0000ull;
  configure_queue(b, 0, 3, 2, base);
  b.cpl_delay = 150;
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable queue 0");
  b.expect(b.write(queue_reg(0, kSqTail), 6), "doorbell");
  b.run_until([&] { return b.accepts.size() == 4; }, 500);
  b.expect(b.accepts.size() == 4, "four jobs accepted before the flush");

  b.expect(b.write(queue_reg(0, kQCmd), 1), "Q_CMD flush");
  b.expect(b.abort_pulses.size() == 1 && b.abort_pulses[0].first == 0,
           "a flush gives exactly one abort pulse");
  b.expect(flushing(b, 0), "flush line low during the flush");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x402, "Q_STATUS with flush busy and 4 in flight");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x103, "flush does not pause the queue");

  // The aborted jobs complete, and the full ring holds the flush
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == 4; }, 1000);
  b.run_until([&] { return false; }, 100);
  b.expect(b.flush_accepts.empty(), "flush acceptance without a free completion slot");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x002, "Q_STATUS while the flush waits");
  for (uint32_t slot = 0; slot < 4; slot++) {
    b.expect(record_status(b, base, slot) == kCplAborted, "accepted job not completed ABORTED");
  }

  // Writes during the flush
  b.expect(!b.write(queue_reg(0, kSqBaseLo), 0x2000), "SQ_BASE_LO accepted during a flush");
  b.expect(!b.write(queue_reg(0, kCqSize), 3), "CQ_SIZE accepted during a flush");
  b.expect(b.write(queue_reg(0, kQCmd), 2), "Q_CMD abort during a flush");
  b.expect(b.write(queue_reg(0, kQCmd), 1), "Q_CMD flush during a flush");
  b.expect(b.abort_pulses.size() == 1, "abort pulse from a command during a flush");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "resume during a flush");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x00A, "resume pending not set");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x103, "pause cleared before the flush ended");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x103), "pause during a flush");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x002, "pause did not cancel the pending resume");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "resume again during a flush");
  b.expect(b.write(queue_reg(0, kSqTail), 7), "doorbell during a flush");

  // Another queue runs on while this flush waits
  if (kQueues > 1) {
    configure_queue(b, 1, 3, 3, 0x51'0000'0000ull);
    b.cpl_delay = 20;
    b.expect(b.write(queue_reg(1, kQCtrl), 0x101), "enable queue 1");
    b.expect(b.write(queue_reg(1, kSqTail), 3), "doorbell queue 1");
    b.run_until([&] { return b.read(queue_reg(1, kCqTail)) == 3; }, 1000);
    b.expect(b.accepts.size() == 7, "queue 1 held up by the flush of queue 0");
    b.expect(flushing(b, 0) && b.flush_accepts.empty(), "flush of queue 0 moved without a slot");
  }

  // Two slots free: two flushed, then the third waits again
  b.expect(b.write(queue_reg(0, kCqHead), 2), "CQ_HEAD during a flush");
  b.run_until([&] { return false; }, 300);
  b.expect(b.flush_accepts.size() == 2, "two flush acceptances for two free slots");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x00A, "flush ended early");
  b.expect(b.write(queue_reg(0, kCqHead), 4), "CQ_HEAD during a flush");
  b.run_until([&] { return !flushing(b, 0); }, 1000);
  b.run_until([&] { return false; }, 10);
  b.expect(b.flush_accepts.size() == 3, "one flush acceptance per descriptor");
  for (size_t n = 0; n < b.flush_accepts.size(); n++) {
    b.expect(b.flush_accepts[n].first == 0 && b.flush_accepts[n].second == 4 + n,
             "flush acceptances not in ring order");
  }
  b.expect(b.read(queue_reg(0, kCqTail)) == 7, "CQ_TAIL after the flush");
  b.expect(b.read(queue_reg(0, kSqHead)) == 7, "SQ_HEAD after the flush");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x000, "Q_STATUS after the flush");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x101, "held resume not applied at the end");
  for (uint32_t slot = 0; slot < 3; slot++) {
    b.expect(record_status(b, base, slot) == kCplFlushed, "FLUSHED record missing");
  }

  // The resumed queue accepts normally again
  b.expect(b.write(queue_reg(0, kCqHead), 7), "CQ_HEAD");
  b.expect(b.write(queue_reg(0, kSqTail), 8), "doorbell after the flush");
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == 8; }, 1000);
  b.expect(b.accepts.back().first == 0 && b.accepts.back().second == 7,
           "no normal acceptance after the resume");
  check_ring(b, 0, base, 2, 8);
}

// A flush of a disabled queue waits for an outstanding descriptor read
void test_flush_fetch_busy(Bench& b) {
  uint64_t base = 0x52'0000'0000ull;
  configure_queue(b, 0, 3, 3, base);
  b.expect(b.write(queue_reg(0, kSqTail), 3), "doorbell of a disabled queue");
  b.fetch_busy_until[0] = b.cycle + 120;
  b.expect(b.write(queue_reg(0, kQCmd), 1), "Q_CMD flush");
  b.run_until([&] { return !flushing(b, 0); }, 2000);
  b.expect(b.flush_accepts.size() == 3, "one flush acceptance per descriptor");
  b.expect(!b.flush_accept_cycles.empty() && b.flush_accept_cycles[0] >= b.fetch_busy_until[0],
           "flush acceptance during a descriptor read");
  b.expect(b.accepts.empty(), "normal acceptance of a disabled queue");
  b.run_until([&] { return false; }, 10);
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x001, "queue not drained after the flush");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x102, "queue not paused after the flush");
  for (uint32_t slot = 0; slot < 3; slot++) {
    b.expect(record_status(b, base, slot) == kCplFlushed, "FLUSHED record missing");
  }
  check_ring(b, 0, base, 3, 3);
}

// Flush of an empty queue, a command with both bits, strobes, and a disable during a flush
void test_flush_idle(Bench& b) {
  configure_queue(b, 0, 3, 3, 0x53'0000'0000ull);
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.expect(b.write(queue_reg(0, kQCmd), 3, 0x2), "Q_CMD without its low byte");
  b.expect(b.abort_pulses.empty() && !flushing(b, 0), "Q_CMD strobes ignored");
  b.expect(b.write(queue_reg(0, kQCmd), 3), "Q_CMD with both bits");
  b.expect(b.abort_pulses.size() == 1, "flush without an abort pulse");
  b.run_until([&] { return !flushing(b, 0); }, 20);
  b.expect(!flushing(b, 0), "flush of an empty queue does not end");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x103, "queue not paused after the flush");

  // Disable while flushing: accepted, the flush runs to its end
  b.cpl_delay = 100;
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "resume");
  b.expect(b.write(queue_reg(0, kSqTail), 4), "doorbell");
  b.run_until([&] { return b.accepts.size() == 4; }, 500);
  b.expect(b.write(queue_reg(0, kSqTail), 6), "doorbell");
  b.expect(b.write(queue_reg(0, kQCmd), 1), "Q_CMD flush");
  b.expect(b.write(queue_reg(0, kQCtrl), 0x102), "disable during a flush");
  b.expect(flushing(b, 0), "disable ended the flush");
  b.run_until([&] { return !flushing(b, 0); }, 1000);
  b.run_until([&] { return false; }, 10);
  b.expect(b.accepts.size() + b.flush_accepts.size() == 6, "flush after a disable incomplete");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x001, "queue not drained after the flush");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x102, "Q_CTRL after the flush");
}

// Abort alone: jobs accepted before the write are aborted, later ones run
void test_abort(Bench& b) {
  configure_queue(b, 0, 3, 3, 0x54'0000'0000ull);
  b.cpl_delay = 200;
  b.expect(b.write(queue_reg(0, kQCtrl), 0x101), "enable");
  b.expect(b.write(queue_reg(0, kSqTail), 3), "doorbell");
  b.run_until([&] { return b.accepts.size() == 3; }, 500);
  uint64_t start = b.cycle;
  b.expect(b.write(queue_reg(0, kQCmd), 2), "Q_CMD abort");
  b.expect(b.abort_pulses.size() == 1 && b.abort_pulses[0].first == 0 &&
               b.abort_pulses[0].second >= start && b.abort_pulses[0].second < b.cycle,
           "one abort pulse within the write");
  b.expect(b.read(queue_reg(0, kQStatus)) == 0x300, "abort changed the queue state");
  b.expect(b.read(queue_reg(0, kQCtrl)) == 0x101, "abort paused the queue");
  b.cpl_delay = 20;
  b.expect(b.write(queue_reg(0, kSqTail), 5), "doorbell after the abort");
  b.run_until([&] { return b.read(queue_reg(0, kCqTail)) == 5; }, 2000);
  b.expect(b.accepts.size() == 5 && b.sent.size() == 5, "five completions");
  for (size_t n = 0; n < b.sent.size(); n++) {
    uint32_t expected = n < 3 ? kCplAborted : kCplOk;
    b.expect((b.sent[n].word[0] & 0xFF) == expected, "abort reached the wrong jobs");
  }
  b.expect(b.abort_pulses.size() == 1, "extra abort pulse");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::vector<std::pair<std::string, Test>> tests = {
      {"reset_values", test_reset_values},
      {"access_errors", test_access_errors},
      {"byte_strobes", test_strobes},
      {"apply_staging", test_apply},
      {"fence", test_fence},
      {"ring_checks", test_ring_checks},
      {"doorbell_race", test_doorbell_race},
      {"cq_head_full_ring", test_cq_head_full_ring},
      {"cq_head_back_before_accept", test_cq_head_back_before_accept},
      {"sq_tail_back_held_head", test_sq_tail_back_held_head},
      {"completion_flow", test_completion_flow},
      {"weighted_round_robin", test_weighted_round_robin},
      {"grant_order", test_grant_order},
      {"room_and_class", test_room_and_class},
      {"completion_error", test_completion_error},
      {"error_clear_race", test_error_clear_race},
      {"perf_counters", test_perf},
      {"perf_idle_max", test_perf_idle_max},
      {"perf_packing", test_perf_packing},
      {"perf_running_max", test_perf_running_max},
      {"flush", test_flush},
      {"flush_fetch_busy", test_flush_fetch_busy},
      {"flush_idle", test_flush_idle},
      {"abort", test_abort},
      {"stats", test_stats},
      {"stats_duo_binary", test_stats_duo_binary},
      {"stats_access", test_stats_access},
  };
  int passed = 0;
  int failed = 0;
  for (const auto& [name, test] : tests) {
    Bench bench;
    bench.reset();
    test(bench);
    std::string failure = bench.take_failure();
    if (failure.empty()) {
      std::printf("PASS regs_%d.%s\n", kQueues, name.c_str());
      passed++;
    } else {
      std::printf("FAIL regs_%d.%s: %s\n", kQueues, name.c_str(), failure.c_str());
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
