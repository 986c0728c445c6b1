// Back-to-back block smoke bench for the decoder core
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../decoder/decoder_groups.h"
#include "Vmct_decoder_smoke_top.h"
#include "mct_model.h"
#include "verilated.h"

using namespace mct;

namespace {

constexpr unsigned kNumSiso = NUM_SISO;
constexpr unsigned kBusBytes = AXI_DATA_W / 8;
constexpr unsigned kCbAddrW = 11;
constexpr unsigned kJobSlots = 8;
constexpr uint64_t kCycleLimit = 400000;

struct Block {
  unsigned k = 1024;
  unsigned algo = kAlgoLogMap;
  unsigned scale = 16;
  unsigned stop = kStopNone;
  unsigned crc = kCrcNone;
  unsigned crc_attach = kCrcNone;
  unsigned it_min = 0;
  unsigned it_max = 4;
  double ebn0_db = 1.0;
  bool skip = false;
  bool timed = false;
};

struct Sequence {
  std::string name;
  std::vector<Block> blocks;
  unsigned fence_mask = 0;
  bool overlap = false;
};

// Little bit packer for the packed structs, filled from bit 0 upwards
template <typename Word>
class BitPacker {
 public:
  explicit BitPacker(Word& target, unsigned words) : target_(target), words_(words) {
    for (unsigned i = 0; i < words_; ++i) target_[i] = 0;
  }
  void put(uint64_t value, unsigned width) {
    for (unsigned b = 0; b < width; ++b, ++pos_) {
      if ((value >> b) & 1u) target_[pos_ / 32] |= 1u << (pos_ % 32);
    }
  }
  unsigned pos() const { return pos_; }

 private:
  Word& target_;
  unsigned words_;
  unsigned pos_ = 0;
};

struct Prepared {
  Block block;
  Job job;
  DecoderInput input;
  DecoderResult expected;
  LaneGeometry geometry;
  groups::Grouping grouping;
  QppSeed seed;
  uint32_t poly = 0;
  unsigned slot = 0;
  uint64_t out_addr = 0;
  unsigned words = 0;
  unsigned base = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vmct_decoder_smoke_top(context)), rng_(5) {
    // Start with a falling reset edge, so the asynchronous resets act before the first clock
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }
  ~Bench() { top_->final(); }

  bool run(const Sequence& sequence);

 private:
  std::unique_ptr<Vmct_decoder_smoke_top> top_;
  Rng rng_;
  uint64_t cycle_ = 0;

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  Prepared prepare(const Block& block, unsigned index);
  void drive_cfg(const Prepared& p);
};

Prepared Bench::prepare(const Block& block, unsigned index) {
  Prepared p;
  p.block = block;
  p.job.k = block.k;
  p.job.e = 3 * (block.k + 4);
  pick_qpp(block.k, 900 + index, p.job.f1, p.job.f2);
  p.job.algo = block.algo;
  p.job.scale = block.scale;
  p.job.stop = block.stop;
  p.job.crc = block.crc;
  p.job.it_min = block.it_min;
  p.job.it_max = block.it_max;
  Tables tables;
  ImageOptions options;
  options.seed = 300 + index;
  options.crc_attach = block.crc_attach;
  options.ebn0_db = block.ebn0_db;
  const JobImages images = make_job_images(p.job, tables, options);
  const std::vector<int8_t> llrs(images.in.begin(), images.in.end());
  p.input = rate_recover(p.job, llrs, {}, tables).input;
  p.poly = block.crc == kCrcPoly1 ? tables.crc_poly1 : block.crc == kCrcPoly2 ? tables.crc_poly2 : 0;

  DecoderConfig config;
  config.k = block.k;
  config.f1 = p.job.f1;
  config.f2 = p.job.f2;
  config.num_siso = kNumSiso;
  config.algo = block.algo;
  config.scale = block.scale;
  config.it_min = block.it_min;
  config.it_max = block.it_max;
  config.stop = block.stop;
  config.crc = block.crc;
  config.crc_poly = p.poly;
  p.expected = decode_fixed(config, p.input);
  if (block.skip) p.expected = DecoderResult();
  p.geometry = lane_geometry(block.k, kNumSiso);
  p.seed = qpp_seed(block.k, p.job.f1, p.job.f2, p.geometry);
  p.grouping = groups::grouping(p.geometry, false, block.k, kNumSiso);
  p.words = p.grouping.words;
  p.slot = index % kJobSlots;
  p.out_addr = 0x100000ull * (index + 1);
  return p;
}

void Bench::drive_cfg(const Prepared& p) {
  BitPacker<decltype(top_->cfg)> cfg(top_->cfg, sizeof(top_->cfg) / 4);
  cfg.put(p.out_addr, 40);
  cfg.put(p.base, kCbAddrW);
  cfg.put(p.poly, 24);
  cfg.put(p.block.crc, 2);
  cfg.put(p.block.stop, 2);
  cfg.put(p.block.it_max, 4);
  cfg.put(p.block.it_min, 4);
  cfg.put(p.block.scale, 5);
  cfg.put(p.block.algo, 1);
  cfg.put(p.seed.second_r, 13);
  cfg.put(p.seed.second_q, 4);
  cfg.put(p.seed.delta_r0, 13);
  cfg.put(p.seed.delta_q0, 4);
  for (unsigned b = 0; b < 16; ++b) cfg.put(p.seed.lane_c[b], 4);
  for (unsigned b = 0; b < 16; ++b) cfg.put(p.seed.lane_q0[b], 4);
  cfg.put(p.job.f2, 13);
  cfg.put(p.job.f1, 13);
  cfg.put(p.geometry.last_window_steps / 2, 5);
  cfg.put(p.geometry.windows, 8);
  cfg.put(p.geometry.m, 13);
  cfg.put(p.grouping.log, 2);
  cfg.put(p.geometry.p, 5);
  cfg.put(p.block.k, 13);
  cfg.put(p.slot, 3);
  cfg.put(p.block.skip ? 1 : 0, 1);
}

bool Bench::run(const Sequence& sequence) {
  std::vector<Prepared> blocks;
  for (unsigned i = 0; i < sequence.blocks.size(); ++i) {
    blocks.push_back(prepare(sequence.blocks[i], i));
  }
  top_->fence_mask = sequence.fence_mask;
  top_->abort_bits = 0;

  // Fill state: one position per stream and cycle, one block at a time
  unsigned fill_block = 0, fill_pos = 0;
  bool allocated = false, tails_done = false;
  std::vector<bool> ready(blocks.size(), false);
  unsigned offered = 0, results = 0, releases = 0;

  // Output client
  struct Request {
    uint64_t addr;
    unsigned beats;
    unsigned received;
  };
  std::deque<Request> requests;
  std::deque<uint64_t> responses;
  std::map<uint64_t, uint8_t> memory;
  std::vector<std::string> problems;
  std::vector<uint64_t> commit_cycle(blocks.size(), 0), busy_cycles(blocks.size(), 0);
  std::vector<uint64_t> result_cycle(blocks.size(), 0);
  uint64_t idle_ready = 0;
  const uint64_t start = cycle_;

  while (results < blocks.size() || releases < blocks.size()) {
    if (cycle_ - start > kCycleLimit) {
      problems.push_back("timeout with " + std::to_string(results) + " results");
      break;
    }

    // Inputs of this cycle
    top_->alloc_valid = 0;
    top_->fill_en = 0;
    top_->tail_en = 0;
    if (fill_block < blocks.size()) {
      Prepared& p = blocks[fill_block];
      if (!allocated) {
        top_->alloc_valid = 1;
        top_->alloc_words = p.words;
      } else if (fill_pos < p.block.k * (kNumSiso / p.grouping.size)) {
        // Every group of the region gets its copy, since the group is chosen only at commit
        const unsigned copies = kNumSiso / p.grouping.size;
        const unsigned x = fill_pos / copies;
        const unsigned lane = x / p.geometry.m;
        const unsigned offset = x - lane * p.geometry.m;
        const BankLocation location = groups::group_location(lane, offset / 2, p.grouping.size, p.geometry.p);
        const unsigned target = fill_pos % copies * p.grouping.size + location.bank;
        const std::vector<int>* streams[3] = {&p.input.sys, &p.input.par1, &p.input.par2};
        uint32_t half = 0, bank = 0, data = 0;
        uint64_t addr = 0;
        for (unsigned s = 0; s < 3; ++s) {
          half |= (offset % 2) << s;
          bank |= target << (4 * s);
          addr |= uint64_t{p.base + location.word} << ((kCbAddrW + 1) * s);
          data |= ((*streams[s])[x] & 0x3F) << (6 * s);
        }
        top_->fill_en = 7;
        top_->fill_half = half;
        top_->fill_bank = bank;
        top_->fill_addr = addr;
        top_->fill_data = data;
      } else if (!tails_done) {
        BitPacker<decltype(top_->tail_data)> tail(top_->tail_data, sizeof(top_->tail_data) / 4);
        for (int t = 0; t < kTailSteps; ++t) tail.put(p.input.tail.sys1[t] & 0x3F, 6);
        for (int t = 0; t < kTailSteps; ++t) tail.put(p.input.tail.par1[t] & 0x3F, 6);
        for (int t = 0; t < kTailSteps; ++t) tail.put(p.input.tail.sys2[t] & 0x3F, 6);
        for (int t = 0; t < kTailSteps; ++t) tail.put(p.input.tail.par2[t] & 0x3F, 6);
        top_->tail_en = 1;
        top_->tail_slot = p.slot;
      }
    }
    top_->cfg_valid = 0;
    top_->cfg_pending = 0;
    if (offered < blocks.size()) {
      if (ready[offered]) {
        drive_cfg(blocks[offered]);
        top_->cfg_valid = 1;
      } else {
        top_->cfg_pending = 1;
      }
    }
    top_->out_req_ready = rng_.below(4) != 0;
    top_->out_ready = rng_.below(3) != 0;
    top_->out_rsp_valid = 0;
    top_->out_rsp_resp = 0;
    if (!responses.empty() && responses.front() <= cycle_) top_->out_rsp_valid = 1;

    top_->clk = 0;
    top_->eval();

    // Sample this cycle
    if (top_->alloc_valid && top_->alloc_ready) {
      blocks[fill_block].base = top_->alloc_base;
      allocated = true;
    } else if (top_->fill_en) {
      ++fill_pos;
    } else if (top_->tail_en) {
      ready[fill_block] = true;
      ++fill_block;
      fill_pos = 0;
      allocated = false;
    }
    if (top_->cfg_valid && top_->commit) {
      commit_cycle[offered] = cycle_;
      ++offered;
    }
    if (top_->perf_busy && offered > 0) ++busy_cycles[offered - 1];
    if (top_->perf_idle_ready) ++idle_ready;
    if (top_->release_valid) {
      if (releases < blocks.size() && top_->release_words != blocks[releases].words) {
        problems.push_back("block " + std::to_string(releases) + " released " +
                           std::to_string(top_->release_words) + " words");
      }
      ++releases;
    }
    if (top_->out_rsp_valid) responses.pop_front();
    if (top_->out_req_valid && top_->out_req_ready) {
      requests.push_back({top_->out_req_addr, top_->out_req_beats, 0});
    }
    if (top_->out_valid && top_->out_ready) {
      if (requests.empty()) {
        problems.push_back("output beat without a request");
      } else {
        Request& r = requests.front();
        const uint64_t base = r.addr + uint64_t{r.received} * kBusBytes;
        for (unsigned i = 0; i < kBusBytes; ++i) {
          if ((top_->out_strb >> i) & 1u) {
            memory[base + i] = static_cast<uint8_t>(top_->out_data[i / 4] >> (8 * (i % 4)));
          }
        }
        const bool last = ++r.received == r.beats;
        if (last != (top_->out_last != 0)) problems.push_back("last flag does not match the beats");
        if (last) {
          responses.push_back(cycle_ + 2 + rng_.below(40));
          requests.pop_front();
        }
      }
    }
    if (top_->result_valid) {
      const uint32_t r = top_->result;
      const unsigned slot = (r >> 16) & 7, iterations = (r >> 11) & 15;
      const bool aborted = (r >> 15) & 1;
      const bool checked = (r >> 10) & 1, pass = (r >> 9) & 1, error = (r >> 8) & 1;

      // Packed blocks end in any order, so a result finds its block by slot
      unsigned index = blocks.size();
      for (unsigned i = 0; i < offered; ++i) {
        if (blocks[i].slot == slot && result_cycle[i] == 0) index = i;
      }
      if (index == blocks.size()) {
        problems.push_back("result with slot " + std::to_string(slot) + " of no block in flight");
      } else {
        const Prepared& p = blocks[index];
        const std::string tag = "block " + std::to_string(index) + " (K=" +
                                std::to_string(p.block.k) + "): ";
        if (iterations != p.expected.iterations) {
          problems.push_back(tag + "iterations " + std::to_string(iterations) + " expected " +
                             std::to_string(p.expected.iterations));
        }
        if (checked != p.expected.crc_checked || pass != p.expected.crc_pass) {
          problems.push_back(tag + "CRC flags differ");
        }
        if (error) problems.push_back(tag + "unexpected output error");
        if (aborted) problems.push_back(tag + "reported aborted without an abort");
        unsigned differ = 0;
        for (unsigned i = 0; i < (p.block.skip ? 0 : p.block.k / 8); ++i) {
          const auto found = memory.find(p.out_addr + i);
          if (found == memory.end() || found->second != p.expected.bytes[i]) ++differ;
        }
        if (differ != 0) problems.push_back(tag + std::to_string(differ) + " output bytes differ");
        result_cycle[index] = cycle_;
      }
      ++results;
    }

    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }

  // Retire overlap: each block after the first commits before the block ahead reports
  if (sequence.overlap) {
    for (unsigned i = 1; i < blocks.size() && i < results; ++i) {
      if (commit_cycle[i] != 0 && commit_cycle[i] < result_cycle[i - 1]) {
        std::printf("  block %u committed %llu cycles before the result of block %u\n", i,
                    static_cast<unsigned long long>(result_cycle[i - 1] - commit_cycle[i]), i - 1);
      } else {
        problems.push_back("block " + std::to_string(i) + " committed at cycle " + std::to_string(commit_cycle[i]) +
                           ", not before the result of block " + std::to_string(i - 1) + " at cycle " +
                           std::to_string(result_cycle[i - 1]));
      }
    }
  }

  // Busy cycles include commit, setup and drain, so the per-half figure is an upper bound
  for (unsigned i = 0; i < blocks.size(); ++i) {
    const Prepared& p = blocks[i];
    if (p.block.skip) {
      std::printf("  block %u K=%u skipped\n", i, p.block.k);
      continue;
    }
    const double halves = 2.0 * p.expected.iterations;
    const double per_half = busy_cycles[i] / halves;
    std::printf("  block %u K=%u P=%u iterations %u, %llu busy cycles, %.1f per half-iteration\n", i,
                p.block.k, p.geometry.p, p.expected.iterations,
                static_cast<unsigned long long>(busy_cycles[i]), per_half);

    // Budget: K/(2P) steady-state steps plus 30 cycles of window fill and pipeline latency
    if (p.block.timed) {
      const double budget = p.block.k / (2.0 * p.geometry.p) + 30.0;
      if (per_half > budget) {
        problems.push_back("block " + std::to_string(i) + ": " + std::to_string(per_half) +
                           " cycles per half-iteration, budget " + std::to_string(budget));
      }
    }
  }
  std::printf("  idle with the next block ready: %llu cycles\n",
              static_cast<unsigned long long>(idle_ready));
  if (problems.empty()) {
    std::printf("PASS %s\n", sequence.name.c_str());
    return true;
  }
  std::printf("FAIL %s: %s (%zu problems)\n", sequence.name.c_str(), problems.front().c_str(),
              problems.size());
  return false;
}

std::vector<Sequence> sequences() {
  std::vector<Sequence> list;

  // Retiring block with a final CRC while the next one, with other K, P and polynomial, runs.
  // The first block runs 15 iterations without converging, because the bench fills one
  // position a cycle and the second block is ready only about 6,140 cycles after the first.
  {
    Sequence s;
    s.name = "retire_overlap";
    Block a;
    a.k = 6144;
    a.crc = kCrcPoly1;
    a.crc_attach = kCrcPoly1;
    a.stop = kStopCrc;
    a.it_max = 15;
    a.ebn0_db = 0.0;
    Block b;
    b.k = 6136;
    b.crc = kCrcPoly2;
    b.crc_attach = kCrcPoly2;
    b.stop = kStopCrc;
    b.it_max = 6;
    b.ebn0_db = 1.0;
    Block c;
    c.k = 40;
    c.it_max = 3;
    Block d;
    d.k = 1024;
    d.stop = kStopEither;
    d.crc = kCrcPoly1;
    d.crc_attach = kCrcPoly1;
    d.it_max = 8;
    s.blocks = {a, b, c, d};
    s.overlap = true;
    list.push_back(s);
  }

  // Mixed sizes, algorithms and lane counts back to back
  {
    Sequence s;
    s.name = "mixed";
    const unsigned sizes[] = {40, 6144, 512, 6120, 40, 2048, 1024};
    for (unsigned i = 0; i < 7; ++i) {
      Block b;
      b.k = sizes[i];
      b.algo = i % 2;
      b.scale = i % 2 ? 16 : 12;
      b.it_max = 3;
      b.skip = (i == 4 || i == 6);
      s.blocks.push_back(b);
    }
    list.push_back(s);
  }

  // Stability stops and a full K=6144 block at 6 iterations for the half-iteration length
  {
    Sequence s;
    s.name = "stability";
    Block a;
    a.k = 2048;
    a.stop = kStopStability;
    a.it_max = 10;
    a.ebn0_db = 1.2;
    Block b;
    b.k = 6144;
    b.it_max = 6;
    b.timed = true;
    s.blocks = {a, b, a};
    list.push_back(s);
  }

  // Passes over fewer engines
  {
    Sequence s;
    s.name = "fenced";
    s.fence_mask = kNumSiso > 1 ? 0x5 : 0;
    Block a;
    a.k = 6120;
    a.it_max = 2;
    Block b;
    b.k = 96;
    b.it_max = 3;
    s.blocks = {a, b};
    list.push_back(s);
  }
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  std::string wanted = "all";
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seq=", 0) == 0) wanted = arg.substr(5);
  }
  Bench bench(context.get());
  unsigned passed = 0, failed = 0;
  for (const Sequence& s : sequences()) {
    if (wanted != "all" && wanted.find(s.name) == std::string::npos) continue;
    if (bench.run(s)) ++passed;
    else ++failed;
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
