// Code block buffer bench: ring allocation, address wrap, bank data and tails against a C++ model
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vmct_cb_buffer.h"
#include "verilated.h"

namespace {

constexpr int kAddrW = CB_ADDR_W + 1;
constexpr int kChW = 6;
constexpr int kSlots = 8;
constexpr int kTailBits = 72;
constexpr int kBanks = 3 * 2 * LANES;

template <typename T>
void set_bits(T* words, int low, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    uint32_t mask = 1u << ((low + bit) % 32);
    uint32_t& word = words[(low + bit) / 32];
    bool set = bit < 64 && ((value >> bit) & 1);
    word = set ? (word | mask) : (word & ~mask);
  }
}

template <typename T>
uint64_t get_bits(const T* words, int low, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    value |= uint64_t((words[(low + bit) / 32] >> ((low + bit) % 32)) & 1) << bit;
  }
  return value;
}

// Flat bit access for ports that Verilator makes either a scalar or a wide array
template <typename T>
void put(T& port, int low, int width, uint64_t value) {
  if constexpr (sizeof(T) <= sizeof(uint64_t)) {
    uint64_t mask = ((width == 64) ? ~0ull : ((1ull << width) - 1)) << low;
    port = T((uint64_t(port) & ~mask) | ((value << low) & mask));
  } else {
    set_bits(port.data(), low, width, value);
  }
}

template <typename T>
uint64_t take(const T& port, int low, int width) {
  if constexpr (sizeof(T) <= sizeof(uint64_t)) {
    return (uint64_t(port) >> low) & ((1ull << width) - 1);
  } else {
    return get_bits(port.data(), low, width);
  }
}

// Largest block region of the build from the layout, and a pool of two of them plus an eighth
int region_words_max() {
  int most = 0;
  for (int k = 40; k <= 6144; k += 8) {
    int p = 1;
    for (int lanes = 1; lanes <= LANES; lanes++) {
      if (k % (2 * lanes) == 0 && k / lanes >= 32) p = lanes;
    }
    int rows = k / p / 2;
    int words = ((rows - 1) / LANES + 1) * p;
    if (words > most) most = words;
  }
  return most;
}

// Runs on the macro models are named apart from the runs on flops
#ifdef TILED
constexpr const char* kVariant = "_tiles";
#else
constexpr const char* kVariant = "";
#endif

const int kRegionWordsMax = region_words_max();
const int kPoolWords = 2 * kRegionWordsMax + kRegionWordsMax / 8;

struct Region {
  int base;
  int words;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto top = std::make_unique<Vmct_cb_buffer>();
  std::mt19937 rng(777);
  auto chance = [&](int percent) { return int(rng() % 100) < percent; };
  int errors = 0;
  long checks = 0;
  auto expect = [&](bool ok, const char* what, int cycle, long got, long want) {
    checks++;
    if (!ok && errors++ < 10) std::printf("  cycle %d %s: got %ld, want %ld\n", cycle, what, got, want);
  };

  auto tick = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  };

  top->rst_n = 0;
  top->eval();
  tick();
  top->rst_n = 1;
  tick();

  // Model state
  int used = 0;
  int alloc_ptr = 0;
  std::deque<Region> regions;
  std::vector<std::vector<int>> memory(kBanks, std::vector<int>(kPoolWords, -1));
  std::vector<std::vector<uint64_t>> tails(kSlots, std::vector<uint64_t>(2, 0));
  std::vector<bool> tail_written(kSlots, false);
  std::vector<int> pending_read(kBanks, -1);
  bool alloc_waiting = false;
  int alloc_words = 0;
  long allocations = 0;
  long wraps = 0;
  long refusals = 0;

  const int cycles = 200000;
  for (int cycle = 0; cycle < cycles; cycle++) {
    // Allocation request, held until it is taken
    if (!alloc_waiting && chance(20)) {
      alloc_waiting = true;
      alloc_words = chance(10) ? kPoolWords / 2 + int(rng() % (kPoolWords / 2 + 1))
                              : 1 + int(rng() % kRegionWordsMax);
    }
    top->ctx_cb_alloc_valid = alloc_waiting;
    top->ctx_cb_alloc_words = alloc_waiting ? alloc_words : int(rng() % kPoolWords);

    // Release of the oldest region
    bool release = !regions.empty() && chance(regions.size() > 3 ? 30 : 8);
    top->dec_cb_release_valid = release;
    top->dec_cb_release_words = release ? regions.front().words : 0;

    // Bank writes and reads inside live regions
    std::vector<int> write_data(kBanks, -1);
    std::vector<int> write_word(kBanks, -1);
    std::vector<int> read_word(kBanks, -1);
    for (int bank = 0; bank < kBanks; bank++) {
      bool write = !regions.empty() && chance(40);
      bool read = !regions.empty() && chance(40);
      int write_addr = 0;
      int read_addr = 0;
      if (write) {
        const Region& region = regions[rng() % regions.size()];
        write_addr = region.base + int(rng() % region.words);
        write_word[bank] = write_addr % kPoolWords;
        write_data[bank] = int(rng() % 64);
        if (write_addr >= kPoolWords) wraps++;
      }
      if (read) {
        const Region& region = regions[rng() % regions.size()];
        read_addr = region.base + int(rng() % region.words);
        read_word[bank] = read_addr % kPoolWords;
      }
      put(top->rr_cb_wr_en, bank, 1, write);
      put(top->rr_cb_wr_addr, bank * kAddrW, kAddrW, write_addr);
      put(top->rr_cb_wr_data, bank * kChW, kChW, write ? write_data[bank] : 0);
      put(top->dec_cb_rd_en, bank, 1, read);
      put(top->dec_cb_rd_addr, bank * kAddrW, kAddrW, read_addr);
    }

    // Tails
    bool tail_write = chance(10);
    int tail_slot = int(rng() % kSlots);
    uint64_t tail_low = (uint64_t(rng()) << 32) | rng();
    uint64_t tail_high = rng() & 0xff;
    top->rr_cb_tail_wr_en = tail_write;
    top->rr_cb_tail_wr_slot = tail_slot;
    set_bits(top->rr_cb_tail_wr_data.data(), 0, 64, tail_low);
    set_bits(top->rr_cb_tail_wr_data.data(), 64, kTailBits - 64, tail_high);
    int read_slot = int(rng() % kSlots);
    top->dec_cb_tail_rd_slot = read_slot;
    top->eval();

    // Combinational answers
    if (alloc_waiting) {
      bool ready = used + alloc_words <= kPoolWords;
      expect(top->cb_ctx_alloc_ready == ready, "alloc ready", cycle, top->cb_ctx_alloc_ready, ready);
      expect(top->cb_ctx_alloc_base == alloc_ptr, "alloc base", cycle, top->cb_ctx_alloc_base, alloc_ptr);
    }
    if (tail_written[read_slot]) {
      uint64_t low = get_bits(top->cb_dec_tail_rd_data.data(), 0, 64);
      uint64_t high = get_bits(top->cb_dec_tail_rd_data.data(), 64, kTailBits - 64);
      expect(low == tails[read_slot][0] && high == tails[read_slot][1], "tail", cycle, long(low),
             long(tails[read_slot][0]));
    }

    // Read data of the previous cycle
    for (int bank = 0; bank < kBanks; bank++) {
      if (pending_read[bank] >= 0) {
        int got = int(take(top->cb_dec_rd_data, bank * kChW, kChW));
        expect(got == pending_read[bank], "bank read", cycle, got, pending_read[bank]);
      }
    }

    // Model update, reads see the old word
    for (int bank = 0; bank < kBanks; bank++) {
      pending_read[bank] = (read_word[bank] >= 0) ? memory[bank][read_word[bank]] : -1;
    }
    for (int bank = 0; bank < kBanks; bank++) {
      if (write_word[bank] >= 0) memory[bank][write_word[bank]] = write_data[bank];
    }
    if (tail_write) {
      tails[tail_slot] = {tail_low, tail_high};
      tail_written[tail_slot] = true;
    }
    bool alloc_taken = alloc_waiting && used + alloc_words <= kPoolWords;
    if (alloc_waiting && !alloc_taken) refusals++;
    if (release) {
      used -= regions.front().words;
      regions.pop_front();
    }
    if (alloc_taken) {
      regions.push_back({alloc_ptr, alloc_words});
      used += alloc_words;
      alloc_ptr = (alloc_ptr + alloc_words) % kPoolWords;
      alloc_waiting = false;
      allocations++;
    }
    tick();
  }

  bool exercised = allocations > 1000 && refusals > 100 && wraps > 1000;
  int passed = 0;
  int failed = 0;
  (errors == 0 ? passed : failed)++;
  std::printf("%s cb%d%s.model: %d mismatches in %ld checks\n", errors == 0 ? "PASS" : "FAIL", LANES,
              kVariant, errors, checks);
  (exercised ? passed : failed)++;
  std::printf("pool of %d words, regions up to %d words\n", kPoolWords, kRegionWordsMax);
  std::printf("%s cb%d%s.traffic: %ld allocations, %ld refused cycles, %ld wrapped writes\n",
              exercised ? "PASS" : "FAIL", LANES, kVariant, allocations, refusals, wraps);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
