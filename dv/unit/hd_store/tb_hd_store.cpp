// Hard-decision store and reader bench. Decisions are written in the layout of a group
// computed here from the microarchitecture's rule, with every other column of the store
// holding random bits, and the reader must return them in bit order with the pad in front.
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vtb_hd_store.h"
#include "verilated.h"

namespace {

constexpr int kSiso = LANES;
constexpr int kSegments = kSiso >= 16 ? 4 : 2;
constexpr int kSegmentEngines = kSiso / kSegments;
constexpr int kColumnRows = 16 / kSiso;
constexpr int kIndexW = kColumnRows > 1 ? (kColumnRows == 4 ? 2 : 1) : 1;
constexpr int kWords = HD_WORDS;
constexpr int kWordW = HD_WORD_W;

template <typename T>
void put_bits(T& signal, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const uint64_t mask = uint64_t{1} << (lsb + bit);
    if ((value >> bit) & 1u) signal = static_cast<T>(signal | mask);
    else signal = static_cast<T>(signal & ~mask);
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& signal, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1u) signal[index / 32] |= mask;
    else signal[index / 32] &= ~mask;
  }
}

template <typename T>
void clear(T& signal) { signal = 0; }

template <std::size_t N>
void clear(VlWide<N>& signal) {
  for (std::size_t i = 0; i < N; ++i) signal[i] = 0;
}

struct Write {
  int word;
  int index;
  int bit;
};

class Bench {
 public:
  Bench() : top_(new Vtb_hd_store), rng_(1234 + kSiso) {
    top_->clk = 0;
    top_->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }
  ~Bench() { top_->final(); delete top_; }

  int failures = 0;
  int passes = 0;

  // Every column of both buffers gets a random bit
  void scramble() {
    for (int buffer = 0; buffer < 2; ++buffer) {
      for (int word = 0; word < kWords; ++word) {
        for (int index = 0; index < kColumnRows; ++index) {
          for (int half = 0; half < 2; ++half) {
            for (int bank = 0; bank < kSiso; ++bank) {
              const int port = half * kSiso + bank;
              put_bits(top_->wr_en, port, 1, 1);
              put_bits(top_->wr_bit, port, 1, rng_() & 1u);
              put_bits(top_->wr_word, port * kWordW, kWordW, word);
              put_bits(top_->wr_index, port * kIndexW, kIndexW, index);
              put_bits(top_->wr_buffer, bank, 1, buffer);
            }
          }
          tick();
        }
      }
    }
    idle_inputs();
  }

  void run_case(const std::string& name, int group_log, int lead, int p, int m, bool pad_crc,
                int flips) {
    const int group = kSegmentEngines << group_log;
    const int base = lead * kSegmentEngines;
    const int chunk_rows = 16 * group / kSiso;
    const int buffer = rng_() & 1u;

    // Decisions of the block, and the other buffer with a few of them changed
    std::vector<std::vector<int>> bits(p, std::vector<int>(m));
    for (auto& sub : bits) for (auto& bit : sub) bit = rng_() & 1u;
    std::vector<std::vector<int>> other = bits;
    for (int flip = 0; flip < flips; ++flip) {
      const int b = rng_() % p;
      const int o = rng_() % m;
      other[b][o] ^= 1;
    }
    const bool differs = other != bits;

    scramble();
    write_block(bits, buffer, p, m, group, base, chunk_rows);
    write_block(other, !buffer, p, m, group, base, chunk_rows);

    // Expected words: pad zeros, then sub-block after sub-block
    const int total = p * m;
    const int pad = pad_crc ? (32 - total % 32) % 32 : 0;
    std::vector<int> stream(pad, 0);
    for (int b = 0; b < p; ++b) stream.insert(stream.end(), bits[b].begin(), bits[b].end());
    std::vector<uint32_t> expect((stream.size() + 31) / 32, 0);
    for (std::size_t i = 0; i < stream.size(); ++i) expect[i / 32] |= uint32_t(stream[i]) << (i % 32);

    top_->cfg_p = p;
    top_->cfg_m = m;
    top_->cfg_lead = lead;
    top_->cfg_group_log = group_log;
    top_->pad = pad;
    top_->buffer = buffer;
    top_->start = 1;
    tick();
    top_->start = 0;

    std::vector<uint32_t> seen;
    bool last_seen = false;
    std::string error;
    for (int cycle = 0; cycle < 20000 && !(last_seen && !top_->busy); ++cycle) {
      top_->out_ready = (rng_() % 4) != 0;
      top_->eval();
      if (top_->out_valid && top_->out_ready) {
        if (last_seen && error.empty()) error = "word after the last one";
        seen.push_back(top_->out_data);
        if (top_->out_last) last_seen = true;
      }
      tick();
    }
    top_->out_ready = 0;

    if (!last_seen && error.empty()) error = "no last word";
    if (error.empty() && seen.size() != expect.size()) {
      error = "got " + std::to_string(seen.size()) + " words, expected " + std::to_string(expect.size());
    }
    for (std::size_t i = 0; error.empty() && i < seen.size(); ++i) {
      if (seen[i] != expect[i]) {
        char text[96];
        std::snprintf(text, sizeof text, "word %zu is %08x, expected %08x", i, seen[i], expect[i]);
        error = text;
      }
    }
    if (error.empty() && bool(top_->changed) != differs) {
      error = std::string("changed is ") + (top_->changed ? "set" : "clear") + " for " +
              (differs ? "different" : "equal") + " buffers";
    }
    const std::string what = name + " (G=" + std::to_string(group) + " lead=" + std::to_string(lead) +
                             " P=" + std::to_string(p) + " m=" + std::to_string(m) + " pad=" +
                             std::to_string(pad) + ")";
    if (error.empty()) {
      ++passes;
      std::printf("PASS %s\n", what.c_str());
    } else {
      ++failures;
      std::printf("FAIL %s: %s\n", what.c_str(), error.c_str());
    }
  }

  std::mt19937& rng() { return rng_; }

 private:
  // Row r'' of chunk c of sub-block b: word c·P + b, bank B + (r'' + b) mod G, column r''/G
  void write_block(const std::vector<std::vector<int>>& bits, int buffer, int p, int m, int group,
                   int base, int chunk_rows) {
    std::vector<std::vector<Write>> queue(2 * kSiso);
    for (int b = 0; b < p; ++b) {
      for (int o = 0; o < m; ++o) {
        const int row = o / 2;
        const int half = o % 2;
        const int chunk = row / chunk_rows;
        const int in_chunk = row % chunk_rows;
        const int bank = base + (in_chunk + b) % group;
        queue[half * kSiso + bank].push_back({chunk * p + b, in_chunk / group, bits[b][o]});
      }
    }
    bool more = true;
    for (std::size_t step = 0; more; ++step) {
      more = false;
      idle_inputs();
      for (int port = 0; port < 2 * kSiso; ++port) {
        if (step >= queue[port].size()) continue;
        more = true;
        const Write& write = queue[port][step];
        put_bits(top_->wr_en, port, 1, 1);
        put_bits(top_->wr_bit, port, 1, write.bit);
        put_bits(top_->wr_word, port * kWordW, kWordW, write.word);
        put_bits(top_->wr_index, port * kIndexW, kIndexW, write.index);
        put_bits(top_->wr_buffer, port % kSiso, 1, buffer);
      }
      if (more) tick();
    }
    idle_inputs();
  }

  void idle_inputs() {
    clear(top_->wr_en);
    clear(top_->wr_bit);
    clear(top_->wr_word);
    clear(top_->wr_index);
    clear(top_->wr_buffer);
    top_->start = 0;
    top_->out_ready = 0;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  Vtb_hd_store* top_;
  std::mt19937 rng_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  std::mt19937& rng = bench.rng();

  for (int group_log = 0; (1 << group_log) <= kSegments; ++group_log) {
    const int span = 1 << group_log;
    const int group = kSegmentEngines << group_log;
    const int chunk_bits = 32 * group / kSiso;
    for (int lead = 0; lead + span <= kSegments; lead += span) {
      for (int trial = 0; trial < 6; ++trial) {
        const int p = 1 + rng() % group;
        const int chunks = kWords / p;
        const int most = std::min(chunks * chunk_bits, 8190 / p);
        int m = 2 * (1 + rng() % (most / 2));
        if (trial == 0) m = 2 * (most / 2);
        if (trial == 1) m = chunk_bits;
        const int flips = trial % 3;
        bench.run_case("s" + std::to_string(kSiso) + "_g" + std::to_string(group) + "_lead" +
                           std::to_string(lead) + "_" + std::to_string(trial),
                       group_log, lead, p, m, trial % 2 == 0, flips);
      }
    }
  }
  std::printf("%d passed, %d failed\n", bench.passes, bench.failures);
  return bench.failures == 0 ? 0 : 1;
}
