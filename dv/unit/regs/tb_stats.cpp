// Random records of both codes, snapshots and clears on mct_regs_stats against a model
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vmct_regs_stats.h"
#include "verilated.h"

namespace {

constexpr int kQueues = NUM_QUEUES;
constexpr int kCounts = 7;
constexpr int kWords = 12;
constexpr uint64_t kBitsMask = (uint64_t{1} << 48) - 1;

constexpr uint32_t kCplOk = 0, kCplInvalid = 1, kCplAborted = 2, kCplFlushed = 3,
                   kCplDmaError = 4, kCplFetchError = 5;

struct Record {
  int queue = 0;
  uint32_t status = 0;
  uint32_t iterations = 0;
  bool crc_pass = false;
  bool crc_checked = false;
  bool early_stop = false;
  bool encode = false;
  bool duo_binary = false;
  uint32_t k = 0;
};

// Counters in register order, word 1 to word 11
struct Counters {
  uint32_t count[kCounts] = {};
  uint64_t bits = 0;
  uint32_t iterations = 0;
  uint32_t early_stop = 0;

  void add(const Record& record) {
    int index = -1;
    switch (record.status) {
      case kCplOk:
        index = (record.crc_checked && !record.crc_pass) ? 1 : 0;
        break;
      case kCplInvalid:
        index = 2;
        break;
      case kCplFetchError:
        index = 3;
        break;
      case kCplDmaError:
        index = 4;
        break;
      case kCplAborted:
        index = 5;
        break;
      case kCplFlushed:
        index = 6;
        break;
      default:
        break;
    }
    if (index >= 0) count[index]++;
    if (!record.encode) {
      // k holds N for the duo-binary code, which decodes 2N bits
      uint64_t decoded = record.duo_binary ? 2 * uint64_t{record.k} : record.k;
      if (record.status == kCplOk) bits = (bits + decoded) & kBitsMask;
      iterations += record.iterations;
      if (record.early_stop) early_stop++;
    }
  }

  uint32_t word(int number) const {
    if (number >= 1 && number <= kCounts) return count[number - 1];
    if (number == 8) return static_cast<uint32_t>(bits);
    if (number == 9) return static_cast<uint32_t>(bits >> 32);
    if (number == 10) return iterations;
    if (number == 11) return early_stop;
    return 0;
  }
};

// A record is counted in the cycle after it arrives. A clear in that cycle
// restarts the counters from it, and a snapshot in that cycle misses it.
struct Model {
  Counters live[kQueues];
  Counters snap[kQueues];
  bool update_valid = false;
  Record update;

  void reset() { *this = Model{}; }

  void clock(bool done_valid, const Record& done, uint32_t snapshot, uint32_t clear) {
    for (int q = 0; q < kQueues; q++) {
      if (snapshot >> q & 1) snap[q] = live[q];
      if (clear >> q & 1) live[q] = Counters{};
    }
    if (update_valid) live[update.queue].add(update);
    update_valid = done_valid;
    update = done;
  }
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : random_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmct_regs_stats>(context_.get());
  }

  void expect(bool condition, const std::string& what) {
    if (!condition && failure_.empty()) failure_ = what;
  }
  const std::string& failure() const { return failure_; }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->done_valid = 0;
    top_->done_code = 0;
    top_->snapshot = 0;
    top_->clear = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
    model_.reset();
  }

  // One cycle of random stimulus, then every snapshot word is compared
  void step(int busy_queues, int record_percent, int command_percent) {
    bool done_valid = percent(record_percent);
    Record record = random_record(busy_queues);
    uint32_t snapshot = 0;
    uint32_t clear = 0;
    if (percent(command_percent)) snapshot = 1u << pick(busy_queues);
    if (percent(command_percent)) clear = 1u << pick(busy_queues);
    if (percent(command_percent / 4 + 1)) snapshot |= clear;

    top_->done_valid = done_valid;
    top_->done_queue = static_cast<uint8_t>(record.queue);
    pack(record);
    top_->snapshot = snapshot;
    top_->clear = clear;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->done_valid = 0;
    top_->snapshot = 0;
    top_->clear = 0;
    top_->eval();
    model_.clock(done_valid, record, snapshot, clear);
    cycle_++;

    for (int q = 0; q < kQueues; q++) {
      for (int number = 1; number < kWords; number++) {
        top_->read_queue = static_cast<uint8_t>(q);
        top_->read_word = static_cast<uint8_t>(number);
        top_->eval();
        uint32_t expected = model_.snap[q].word(number);
        expect(top_->read_data == expected,
               "cycle " + std::to_string(cycle_) + ", queue " + std::to_string(q) + ", word " +
                   std::to_string(number) + " is " + std::to_string(top_->read_data) +
                   ", expected " + std::to_string(expected));
      }
    }
  }

  // Snapshot every queue with no record in flight and compare the live counters
  void drain_and_compare() {
    for (int n = 0; n < 2; n++) step(1, 0, 0);
    for (int q = 0; q < kQueues; q++) {
      top_->snapshot = 1u << q;
      top_->eval();
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
      top_->snapshot = 0;
      top_->eval();
      model_.clock(false, Record{}, 1u << q, 0);
    }
    step(1, 0, 0);
  }

 private:
  bool percent(int value) { return static_cast<int>(random_() % 100) < value; }
  int pick(int busy_queues) { return static_cast<int>(random_() % busy_queues); }

  Record random_record(int busy_queues) {
    static const uint32_t statuses[] = {kCplOk,       kCplOk,       kCplOk,      kCplInvalid,
                                        kCplFetchError, kCplDmaError, kCplAborted, kCplFlushed,
                                        7};
    Record record;
    record.queue = pick(busy_queues);
    record.status = statuses[random_() % (sizeof statuses / sizeof statuses[0])];
    record.iterations = random_() % 16;
    record.crc_pass = random_() & 1;
    record.crc_checked = random_() & 1;
    record.early_stop = random_() & 1;
    record.encode = percent(20);
    record.duo_binary = percent(40);
    record.k = random_() % 8192;
    return record;
  }

  void pack(const Record& record) {
    uint32_t word0 = record.status | (random_() & 0xFFFF00u) << 8;
    uint32_t word1 = (random_() & 0xFFFFu) | record.iterations << 16 |
                     uint32_t{record.crc_pass} << 20 | uint32_t{record.crc_checked} << 21 |
                     uint32_t{record.early_stop} << 23 | uint32_t{record.encode} << 24;
    top_->done_record[0] = word0;
    top_->done_record[1] = word1;
    top_->done_record[2] = record.k;
    top_->done_record[3] = static_cast<uint32_t>(random_());
    top_->done_code = record.duo_binary;
  }

  std::mt19937 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmct_regs_stats> top_;
  Model model_;
  uint64_t cycle_ = 0;
  std::string failure_;
};

struct Test {
  const char* name;
  int busy_queues;
  int record_percent;
  int command_percent;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // One or two busy queues give long runs of back-to-back records of one queue
  const Test tests[] = {
      {"one_queue", 1, 90, 10},
      {"two_queues", 2, 80, 10},
      {"every_queue", kQueues, 70, 5},
      {"sparse", kQueues, 20, 3},
  };
  int passed = 0;
  int failed = 0;
  uint32_t seed = 11;
  for (const Test& test : tests) {
    Bench bench(seed++);
    bench.reset();
    for (int n = 0; n < 4000 && bench.failure().empty(); n++) {
      bench.step(test.busy_queues, test.record_percent, test.command_percent);
    }
    bench.drain_and_compare();
    if (bench.failure().empty()) {
      std::printf("PASS stats_%d.%s\n", kQueues, test.name);
      passed++;
    } else {
      std::printf("FAIL stats_%d.%s: %s\n", kQueues, test.name, bench.failure().c_str());
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
