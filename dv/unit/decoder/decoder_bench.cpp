// Decoder unit bench: code block buffer and decoder core against the reference model
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vmct_decoder_tb_top.h"
#include "Vmct_decoder_tb_top__Dpi.h"
#include "mct_model.h"
#include "verilated.h"

#ifndef NUM_SISO
#define NUM_SISO 16
#endif
#ifndef AXI_DATA_W
#define AXI_DATA_W 256
#endif
#ifndef CB_ADDR_W
#error "CB_ADDR_W comes from mct_pkg through the Makefile"
#endif

using namespace mct;

namespace {

constexpr unsigned kNumSiso = NUM_SISO;
constexpr unsigned kBusBytes = AXI_DATA_W / 8;
constexpr unsigned kJobSlots = 8;
constexpr unsigned kCbAddrW = CB_ADDR_W;

// Code block pool of the build: two of the largest regions plus an eighth of one
unsigned pool_words() {
  unsigned most = 0;
  for (unsigned k = 40; k <= 6144; k += 8) {
    most = std::max(most, mct::region_words(mct::lane_geometry(k, kNumSiso), kNumSiso));
  }
  return 2 * most + most / 8;
}
constexpr uint64_t kCaseCycleLimit = 400000;
constexpr unsigned kDmaChannelOutput = 4;

struct Case {
  std::string group;
  std::string name;
  unsigned k = 40;
  unsigned filler = 0;
  unsigned e = 0;  // 0 for 3 (K + 4)
  unsigned algo = kAlgoLogMap;
  unsigned scale = 16;
  unsigned stop = kStopNone;
  unsigned crc = kCrcNone;
  unsigned crc_attach = kCrcNone;
  unsigned it_min = 0;
  unsigned it_max = 4;
  double ebn0_db = 0.8;
  bool noiseless = false;
  bool saturated = false;
  uint32_t fence_mask = 0;
  int fence_after = -1;  // cycles after commit to change the fence, -1 to fence before
  unsigned dma_resp = 0;
  uint64_t seed = 1;
};

// Extrinsic writes of the block in flight, sorted into half-iterations by position
struct ExtTracker {
  bool active = false;
  unsigned k = 0;
  LaneGeometry geometry;
  std::vector<unsigned> count;
  std::vector<std::vector<int>> value;
  std::vector<unsigned> writes;
  std::vector<uint64_t> done_cycle;
  unsigned stray = 0;
  std::string first_stray;
};

ExtTracker tracker;
uint64_t cycle = 0;
constexpr unsigned kMaxHalves = 32;

}  // namespace

void ext_write(int half, int bank, int word, int value) {
  if (!tracker.active) {
    if (tracker.stray++ == 0) {
      std::ostringstream text;
      text << "extrinsic write with no block active at cycle " << cycle;
      tracker.first_stray = text.str();
    }
    return;
  }
  const int x = bank_position(half, bank, word, tracker.k, tracker.geometry, kNumSiso);
  if (x < 0 || tracker.count[x] >= kMaxHalves) {
    if (tracker.stray++ == 0) {
      std::ostringstream text;
      text << "extrinsic write outside the block: half " << half << " bank " << bank << " word "
           << word << " at cycle " << cycle;
      tracker.first_stray = text.str();
    }
    return;
  }
  const unsigned h = tracker.count[x]++;
  tracker.value[h][x] = value;
  if (++tracker.writes[h] == tracker.k) tracker.done_cycle[h] = cycle;
}

namespace {

struct OutRequest {
  uint64_t addr;
  unsigned beats;
  unsigned received;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vmct_decoder_tb_top(context)), rng_(77) {
    clear_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < 5; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  int passed = 0;
  int failed = 0;
  std::vector<std::string> half_lengths;

  void run(const Case& c);

 private:
  std::unique_ptr<Vmct_decoder_tb_top> top_;
  Rng rng_;

  // Output client state
  std::deque<OutRequest> requests_;
  std::deque<std::pair<uint64_t, unsigned>> responses_;
  std::deque<std::pair<std::vector<uint8_t>, std::pair<uint32_t, bool>>> beats_;
  std::map<uint64_t, uint8_t> memory_;
  unsigned responses_sent_ = 0;
  unsigned protocol_errors_ = 0;
  std::string first_protocol_error_;
  uint64_t busy_cycles_ = 0;
  bool trace_ = std::getenv("DEC_TRACE") != nullptr;
  bool stuck_ = false;

  void clear_inputs() {
    top_->alloc_valid = 0;
    top_->alloc_words = 0;
    top_->fill_en = 0;
    top_->tail_en = 0;
    top_->cfg_valid = 0;
    top_->cfg_pending = 0;
    top_->out_req_ready = 0;
    top_->out_ready = 0;
    top_->out_rsp_valid = 0;
    top_->out_rsp_resp = 0;
    top_->fence_mask = 0;
  }

  void protocol_error(const std::string& text) {
    if (protocol_errors_++ == 0) first_protocol_error_ = text + " at cycle " + std::to_string(cycle);
  }

  // Drive the output client, then one clock edge
  void serve_output(unsigned resp) {
    top_->out_req_ready = rng_.below(4) != 0;
    top_->out_ready = rng_.below(3) != 0;
    top_->out_rsp_valid = 0;
    if (!responses_.empty() && responses_.front().first <= cycle) {
      top_->out_rsp_valid = 1;
      top_->out_rsp_resp = responses_.front().second;
    }
  }

  void sample_output() {
    if (top_->out_rsp_valid) {
      responses_.pop_front();
      ++responses_sent_;
      if (trace_) std::printf("trace cycle %llu response %u\n", static_cast<unsigned long long>(cycle), responses_sent_);
    }
    if (top_->out_req_valid && top_->out_req_ready) {
      const uint64_t addr = top_->out_req_addr;
      const unsigned beats = top_->out_req_beats;
      if (addr % kBusBytes != 0 || beats == 0) protocol_error("output request misaligned or empty");
      requests_.push_back({addr, beats, 0});
      if (trace_) std::printf("trace cycle %llu request 0x%llx beats %u\n", static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(addr), beats);
    }
    if (top_->out_valid && top_->out_ready) {
      std::vector<uint8_t> data(kBusBytes);
      for (unsigned i = 0; i < kBusBytes; ++i) {
        data[i] = static_cast<uint8_t>(top_->out_data[i / 4] >> (8 * (i % 4)));
      }
      beats_.push_back({data, {static_cast<uint32_t>(top_->out_strb), top_->out_last != 0}});
    }
  }

  void match_beats(unsigned resp) {
    while (!beats_.empty()) {
      OutRequest* request = nullptr;
      for (auto& r : requests_) {
        if (r.received < r.beats) {
          request = &r;
          break;
        }
      }
      if (request == nullptr) return;
      const auto& beat = beats_.front();
      const uint64_t base = request->addr + uint64_t{request->received} * kBusBytes;
      for (unsigned i = 0; i < kBusBytes; ++i) {
        if ((beat.second.first >> i) & 1u) memory_[base + i] = beat.first[i];
      }
      const bool last = ++request->received == request->beats;
      if (beat.second.second != last) protocol_error("output last flag does not match beats");
      if (last) {
        const uint64_t previous = responses_.empty() ? cycle : responses_.back().first;
        responses_.push_back({std::max(previous, cycle) + 1 + rng_.below(24), resp});
      }
      beats_.pop_front();
    }
    while (!requests_.empty() && requests_.front().received == requests_.front().beats) {
      requests_.pop_front();
    }
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle;
  }

  // Settle inputs, sample the handshakes of this cycle, then clock
  void step(unsigned resp) {
    top_->clk = 0;
    top_->eval();
    sample_output();
    if (top_->perf_busy) ++busy_cycles_;
    top_->clk = 1;
    top_->eval();
    ++cycle;
    match_beats(resp);
    serve_output(resp);
  }

  bool fail(const Case& c, const std::string& what) {
    ++failed;
    std::printf("FAIL %s: %s\n", c.name.c_str(), what.c_str());
    return false;
  }
};

void Bench::run(const Case& c) {
  // Stimulus and expected values from the model
  Job job;
  job.k = c.k;
  job.filler = c.filler;
  job.e = c.e != 0 ? c.e : 3 * (c.k + 4);
  pick_qpp(c.k, c.seed, job.f1, job.f2);
  job.algo = c.algo;
  job.scale = c.scale;
  job.stop = c.stop;
  job.crc = c.crc;
  job.it_min = c.it_min;
  job.it_max = c.it_max;
  Tables tables;

  DecoderInput input;
  ImageOptions options;
  options.seed = c.seed;
  options.crc_attach = c.crc_attach;
  options.noiseless = c.noiseless;
  options.ebn0_db = c.ebn0_db;
  const JobImages images = make_job_images(job, tables, options);
  if (c.saturated) {
    // Random full-scale values everywhere push every metric spread to its bound
    Rng rng(c.seed);
    input.k = c.k;
    for (auto* stream : {&input.sys, &input.par1, &input.par2}) {
      stream->resize(c.k);
      for (auto& v : *stream) v = rng.below(2) ? kChannelMax : -kChannelMax;
    }
    for (int t = 0; t < kTailSteps; ++t) {
      input.tail.sys1[t] = rng.below(2) ? kChannelMax : -kChannelMax;
      input.tail.par1[t] = rng.below(2) ? kChannelMax : -kChannelMax;
      input.tail.sys2[t] = rng.below(2) ? kChannelMax : -kChannelMax;
      input.tail.par2[t] = rng.below(2) ? kChannelMax : -kChannelMax;
    }
  } else {
    const std::vector<int8_t> llrs(images.in.begin(), images.in.end());
    input = rate_recover(job, llrs, {}, tables).input;
  }

  DecoderConfig config;
  config.k = c.k;
  config.f1 = job.f1;
  config.f2 = job.f2;
  config.num_siso = kNumSiso;
  config.algo = c.algo;
  config.scale = c.scale;
  config.it_min = c.it_min;
  config.it_max = c.it_max;
  config.stop = c.stop;
  config.crc = c.crc;
  config.crc_poly = c.crc == kCrcPoly1 ? tables.crc_poly1 : c.crc == kCrcPoly2 ? tables.crc_poly2 : 0;
  config.keep_extrinsics = true;
  const DecoderResult expected = decode_fixed(config, input);

  // The decoder may start the next half-iteration before its stop decision, so we
  // also keep the extrinsics of one half-iteration past the last
  DecoderConfig longer = config;
  longer.stop = kStopNone;
  longer.it_min = 0;
  longer.it_max = expected.iterations + 1;
  const std::vector<int8_t> speculative = decode_fixed(longer, input).extrinsics[2 * expected.iterations];

  const LaneGeometry geometry = lane_geometry(c.k, kNumSiso);
  const unsigned words = region_words(geometry, kNumSiso);
  if (stuck_) {
    fail(c, "not run, an earlier case left a handshake pending");
    return;
  }
  if (words > pool_words() || words >= (1u << kCbAddrW)) {
    fail(c, "region of " + std::to_string(words) + " words does not fit the code block pool");
    return;
  }
  const unsigned slot = static_cast<unsigned>(c.seed % kJobSlots);
  const uint64_t out_addr = 0x4000 + 64 * (c.seed % 16);

  // Allocate a region
  const uint64_t start = cycle;
  top_->alloc_valid = 1;
  top_->alloc_words = words;
  top_->cfg_pending = 1;
  unsigned base = 0;
  while (true) {
    top_->clk = 0;
    top_->eval();
    const bool granted = top_->alloc_ready;
    base = top_->alloc_base;
    tick();
    if (granted) break;
    if (cycle - start > 1000) {
      // Valid must not drop before its transfer, so every later case is skipped
      fail(c, "allocation of " + std::to_string(words) + " words never granted");
      stuck_ = true;
      return;
    }
  }
  top_->alloc_valid = 0;

  // Channel values, one write per stream and cycle
  const std::vector<int>* streams[3] = {&input.sys, &input.par1, &input.par2};
  for (unsigned x = 0; x < c.k; ++x) {
    const BankLocation location = bank_location(x, geometry, kNumSiso);
    uint32_t half = 0, bank = 0, data = 0;
    uint64_t addr = 0;
    for (unsigned s = 0; s < 3; ++s) {
      half |= location.half << s;
      bank |= location.bank << (4 * s);
      addr |= uint64_t{base + location.word} << ((kCbAddrW + 1) * s);
      data |= ((*streams[s])[x] & 0x3F) << (6 * s);
    }
    top_->fill_en = 7;
    top_->fill_half = half;
    top_->fill_bank = bank;
    top_->fill_addr = addr;
    top_->fill_data = data;
    tick();
  }
  top_->fill_en = 0;

  auto pack_tail = [](const int values[kTailSteps]) {
    uint32_t word = 0;
    for (int t = 0; t < kTailSteps; ++t) word |= (values[t] & 0x3F) << (6 * t);
    return word;
  };
  top_->tail_en = 1;
  top_->tail_slot = slot;
  top_->tail_sys1 = pack_tail(input.tail.sys1);
  top_->tail_par1 = pack_tail(input.tail.par1);
  top_->tail_sys2 = pack_tail(input.tail.sys2);
  top_->tail_par2 = pack_tail(input.tail.par2);
  tick();
  top_->tail_en = 0;

  // Block configuration with seeds computed from their definition
  const QppSeed seed = qpp_seed(c.k, job.f1, job.f2, geometry);
  uint64_t lane_q0 = 0, lane_c = 0;
  for (unsigned b = 0; b < 16; ++b) {
    lane_q0 |= uint64_t{seed.lane_q0[b]} << (4 * b);
    lane_c |= uint64_t{seed.lane_c[b]} << (4 * b);
  }
  top_->cfg_skip = 0;
  top_->cfg_slot = slot;
  top_->cfg_k = c.k;
  top_->cfg_p = geometry.p;
  top_->cfg_m = geometry.m;
  top_->cfg_windows = geometry.windows;
  top_->cfg_last_window_r4 = geometry.last_window_steps / 2;
  top_->cfg_f1 = job.f1;
  top_->cfg_f2 = job.f2;
  top_->cfg_lane_q0 = lane_q0;
  top_->cfg_lane_c = lane_c;
  top_->cfg_delta_q0 = seed.delta_q0;
  top_->cfg_delta_r0 = seed.delta_r0;
  top_->cfg_second_q = seed.second_q;
  top_->cfg_second_r = seed.second_r;
  top_->cfg_algo = c.algo;
  top_->cfg_scale = c.scale;
  top_->cfg_it_min = c.it_min;
  top_->cfg_it_max = c.it_max;
  top_->cfg_stop = c.stop;
  top_->cfg_crc = c.crc;
  top_->cfg_crc_poly = config.crc_poly;
  top_->cfg_cb_base = base;
  top_->cfg_out_addr = out_addr;
  if (c.fence_after < 0) top_->fence_mask = c.fence_mask;

  tracker = ExtTracker();
  tracker.active = true;
  tracker.k = c.k;
  tracker.geometry = geometry;
  tracker.count.assign(c.k, 0);
  tracker.value.assign(kMaxHalves, std::vector<int>(c.k, 0));
  tracker.writes.assign(kMaxHalves, 0);
  tracker.done_cycle.assign(kMaxHalves, 0);
  memory_.clear();
  requests_.clear();
  responses_.clear();
  beats_.clear();
  responses_sent_ = 0;
  protocol_errors_ = 0;
  busy_cycles_ = 0;

  // Offer, commit and run to the result
  top_->cfg_valid = 1;
  top_->cfg_pending = 0;
  serve_output(c.dma_resp);
  uint64_t commit_cycle = 0;
  bool committed = false, have_result = false, released = false;
  unsigned release_words = 0, responses_at_result = 0;
  unsigned iterations = 0, result_slot = 0;
  bool crc_checked = false, crc_pass = false, dma_error = false;
  unsigned dma_reason = 0;
  uint64_t result_cycle = 0;
  while (!(have_result && released && responses_.empty())) {
    if (cycle - start > kCaseCycleLimit) {
      fail(c, std::string("timeout, committed ") + (committed ? "yes" : "no") + ", result " +
                  (have_result ? "yes" : "no"));
      tracker.active = false;
      stuck_ = !committed;
      top_->cfg_valid = committed ? 0 : 1;
      return;
    }
    top_->clk = 0;
    top_->eval();
    if (top_->commit && top_->cfg_valid) {
      committed = true;
      commit_cycle = cycle;
    }
    if (top_->release_valid) {
      if (released) protocol_error("second release");
      released = true;
      release_words = top_->release_words;
    }
    if (top_->result_valid) {
      if (have_result) protocol_error("second result");
      have_result = true;
      result_cycle = cycle;
      if (trace_) std::printf("trace cycle %llu result\n", static_cast<unsigned long long>(cycle));
      iterations = top_->result_iterations;
      result_slot = top_->result_slot;
      crc_checked = top_->result_crc_checked;
      crc_pass = top_->result_crc_pass;
      dma_error = top_->result_dma_error;
      dma_reason = top_->result_dma_reason;
    }
    const bool drop_valid = top_->commit && top_->cfg_valid;
    const bool result_now = top_->result_valid;
    step(c.dma_resp);

    // A response in the same cycle as the result counts as before it
    if (result_now) responses_at_result = responses_sent_;
    if (drop_valid) top_->cfg_valid = 0;
    if (committed && c.fence_after >= 0 && cycle - commit_cycle == static_cast<uint64_t>(c.fence_after)) {
      top_->fence_mask = c.fence_mask;
    }
  }
  for (int i = 0; i < 40; ++i) step(c.dma_resp);
  tracker.active = false;
  top_->out_req_ready = 0;
  top_->out_ready = 0;

  // Results
  std::ostringstream problems;
  auto expect = [&](bool ok, const std::string& text) {
    if (!ok) problems << text << "; ";
  };
  const unsigned expected_responses = responses_sent_;
  expect(iterations == expected.iterations,
         "iterations expected " + std::to_string(expected.iterations) + " seen " + std::to_string(iterations));
  expect(crc_checked == expected.crc_checked, "crc_checked differs");
  expect(crc_pass == expected.crc_pass,
         std::string("crc_pass expected ") + (expected.crc_pass ? "1" : "0"));
  expect(result_slot == slot, "slot differs");
  const bool error_expected = c.dma_resp >= 2;
  expect(dma_error == error_expected, std::string("dma_error expected ") + (error_expected ? "1" : "0"));
  if (error_expected) {
    const unsigned reason = kDmaChannelOutput + (c.dma_resp == 3 ? 128 : 0);
    expect(dma_reason == reason, "dma_reason expected " + std::to_string(reason) + " seen " +
                                     std::to_string(dma_reason));
  }
  expect(release_words == words, "release of " + std::to_string(release_words) + " words, expected " +
                                      std::to_string(words));
  expect(responses_at_result == expected_responses && expected_responses > 0,
         "result before the last output response");
  expect(protocol_errors_ == 0, first_protocol_error_);

  // Output bytes
  unsigned byte_errors = 0, outside = 0;
  std::string first_byte;
  for (unsigned i = 0; i < c.k / 8; ++i) {
    const auto found = memory_.find(out_addr + i);
    const int seen = found == memory_.end() ? -1 : found->second;
    if (seen != expected.bytes[i]) {
      if (byte_errors++ == 0) {
        first_byte = "byte " + std::to_string(i) + " expected " + std::to_string(expected.bytes[i]) +
                     " seen " + std::to_string(seen);
      }
    }
  }
  for (const auto& entry : memory_) {
    if (entry.first < out_addr || entry.first >= out_addr + c.k / 8) ++outside;
  }
  if (!error_expected) expect(byte_errors == 0, std::to_string(byte_errors) + " output bytes differ, first " + first_byte);
  if (byte_errors != 0 && c.k <= 2048) {
    // Name the iteration whose decisions the output holds, if any
    std::vector<uint8_t> seen(c.k / 8, 0);
    for (unsigned i = 0; i < c.k / 8; ++i) {
      const auto found = memory_.find(out_addr + i);
      if (found != memory_.end()) seen[i] = found->second;
    }
    DecoderConfig probe = config;
    probe.stop = kStopNone;
    probe.keep_extrinsics = false;
    for (unsigned j = 1; j <= 15; ++j) {
      probe.it_max = j;
      if (decode_fixed(probe, input).bytes == seen) {
        expect(false, "output equals the model decisions after iteration " + std::to_string(j));
      }
    }
  }
  expect(outside == 0, std::to_string(outside) + " bytes written outside the output buffer");

  // Extrinsics of every half-iteration
  const unsigned halves = static_cast<unsigned>(expected.extrinsics.size());
  expect(tracker.stray == 0, tracker.first_stray);
  unsigned incomplete = 0, differing = 0;
  for (unsigned h = 0; h < kMaxHalves; ++h) {
    const unsigned count = tracker.writes[h];
    if (h == halves) {
      unsigned wrong = 0;
      for (unsigned x = 0; x < c.k; ++x) {
        if (tracker.count[x] > h && tracker.value[h][x] != speculative[x]) ++wrong;
      }
      expect(wrong == 0, std::to_string(wrong) + " extrinsics differ in the half-iteration after the last");
      continue;
    }
    if (h > halves) {
      expect(count == 0, "extrinsic writes in half-iteration " + std::to_string(h + 1) +
                             ", two past the last");
      continue;
    }
    if (h + 1 == halves && count == 0) continue;
    if (count != c.k) {
      if (incomplete++ == 0) {
        expect(false, "half-iteration " + std::to_string(h + 1) + " wrote " + std::to_string(count) +
                          " of " + std::to_string(c.k) + " positions");
      }
      continue;
    }
    unsigned mismatches = 0;
    std::string first;
    for (unsigned x = 0; x < c.k; ++x) {
      if (tracker.value[h][x] != expected.extrinsics[h][x]) {
        if (mismatches++ == 0) {
          first = "position " + std::to_string(x) + " expected " +
                  std::to_string(expected.extrinsics[h][x]) + " seen " +
                  std::to_string(tracker.value[h][x]);
        }
      }
    }
    if (mismatches != 0 && differing++ == 0) {
      expect(false, "half-iteration " + std::to_string(h + 1) + ": " + std::to_string(mismatches) +
                        " extrinsics differ, first " + first);
    }
  }

  if (incomplete > 1) expect(false, std::to_string(incomplete) + " half-iterations incomplete");
  if (differing > 1) expect(false, std::to_string(differing) + " half-iterations differ");

  // Fence acknowledge once idle
  if (c.fence_mask != 0) {
    expect((top_->fence_ack & c.fence_mask) == c.fence_mask, "fence_ack incomplete after the block");
  }
  top_->fence_mask = 0;
  for (int i = 0; i < 8; ++i) tick();

  // Half-iteration length from the completion of successive halves
  if (halves >= 4 && tracker.writes[2] == c.k && tracker.writes[halves - 2] == c.k) {
    const double span = static_cast<double>(tracker.done_cycle[halves - 2] - tracker.done_cycle[1]);
    const double per_half = span / (halves - 3);
    char text[200];
    std::snprintf(text, sizeof text,
                  "%s: K=%u P=%u, %.1f cycles per half-iteration, %llu busy cycles for %u halves, "
                  "commit to result %llu cycles",
                  c.name.c_str(), c.k, geometry.p, per_half,
                  static_cast<unsigned long long>(busy_cycles_), halves,
                  static_cast<unsigned long long>(result_cycle - commit_cycle));
    half_lengths.push_back(text);
  }

  const std::string text = problems.str();
  if (text.empty()) {
    ++passed;
    std::printf("PASS %s (K=%u P=%u, %u iterations)\n", c.name.c_str(), c.k, geometry.p,
                expected.iterations);
  } else {
    ++failed;
    std::printf("FAIL %s (K=%u P=%u f1=%u f2=%u algo=%u scale=%u stop=%u crc=%u it_min=%u "
                "it_max=%u seed=%llu): %s\n",
                c.name.c_str(), c.k, geometry.p, job.f1, job.f2, c.algo, c.scale, c.stop, c.crc,
                c.it_min, c.it_max, static_cast<unsigned long long>(c.seed), text.c_str());
  }
  std::fflush(stdout);
}

std::vector<Case> all_cases() {
  std::vector<Case> cases;
  auto add = [&](const std::string& group, const std::string& name, unsigned k) -> Case& {
    Case c;
    c.group = group;
    c.name = name;
    c.k = k;
    c.seed = 1000 + cases.size();
    cases.push_back(c);
    return cases.back();
  };

  // Sizes and lane counts
  add("k40", "k40", 40).it_max = 4;
  for (unsigned k = 64; k <= 120; k += 8) add("short", "short_k" + std::to_string(k), k);
  for (unsigned p = 2; p <= kNumSiso; ++p) {
    add("lanes", "lanes_p" + std::to_string(p), 32 * p);

    // Several windows per lane with the same P
    for (unsigned k = 96 * p; k <= 6144; k += 8) {
      if (lane_geometry(k, kNumSiso).p == p) {
        add("windows", "windows_p" + std::to_string(p), k).it_max = 3;
        break;
      }
    }
  }
  for (unsigned k : {6136u, 6120u, 6104u, 6040u, 6144u}) {
    Case& c = add("k" + std::to_string(k), "k" + std::to_string(k), k);
    c.it_max = 3;
    c.ebn0_db = 0.6;
  }

  // Algorithms and scales
  for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
    for (unsigned scale : {16u, 12u, 0u}) {
      Case& c = add("algo", std::string(algo ? "logmap" : "maxlog") + "_scale" + std::to_string(scale), 1024);
      c.algo = algo;
      c.scale = scale;
      c.it_max = 4;
      c.ebn0_db = 0.7;
    }
  }

  // Saturated worst-case inputs
  for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
    Case& c = add("saturated", std::string("saturated_") + (algo ? "logmap" : "maxlog"), 2048);
    c.algo = algo;
    c.saturated = true;
    c.it_max = 6;
    Case& d = add("saturated", std::string("strong_") + (algo ? "logmap" : "maxlog"), 512);
    d.algo = algo;
    d.noiseless = true;
    d.it_max = 5;
  }

  // Fencing leaves results bit-identical
  {
    Case& a = add("fence", "fence_half", 6144);
    a.fence_mask = kNumSiso > 1 ? (1u << (kNumSiso / 2)) - 1 : 0;
    a.it_max = 2;
    Case& b = add("fence", "fence_one_left", 2048);
    b.fence_mask = (1u << kNumSiso) - 2;
    b.it_max = 2;
    Case& m = add("fence", "fence_mid_block", 6144);
    const unsigned quarter = kNumSiso >= 4 ? kNumSiso / 4 : 1;
    m.fence_mask = ((1u << quarter) - 1) << (kNumSiso - quarter);
    m.fence_after = 300;
    m.it_max = 3;
    Case& u = add("fence", "fence_odd_lanes", 6120);
    u.fence_mask = 0x5;
    u.it_max = 2;
  }

  // CRC pass and fail with both polynomials
  for (unsigned poly : {kCrcPoly1, kCrcPoly2}) {
    const std::string tag = poly == kCrcPoly1 ? "poly1" : "poly2";
    Case& pass = add("crc", "crc_pass_" + tag, 1024);
    pass.crc = poly;
    pass.crc_attach = poly;
    pass.stop = kStopCrc;
    pass.it_max = 8;
    pass.ebn0_db = 1.2;
    Case& wrong = add("crc", "crc_fail_" + tag, 1024);
    wrong.crc = poly;
    wrong.crc_attach = poly == kCrcPoly1 ? kCrcPoly2 : kCrcPoly1;
    wrong.stop = kStopCrc;
    wrong.it_max = 4;
    wrong.ebn0_db = 1.2;
    Case& noisy = add("crc", "crc_noisy_" + tag, 6144);
    noisy.crc = poly;
    noisy.crc_attach = poly;
    noisy.stop = kStopEither;
    noisy.it_max = 5;
    noisy.ebn0_db = 0.5;
  }

  // Stop rules
  {
    Case& s = add("stability", "stability", 2048);
    s.stop = kStopStability;
    s.it_max = 10;
    s.ebn0_db = 1.0;
    Case& m = add("itmin", "it_min", 1024);
    m.crc = kCrcPoly2;
    m.crc_attach = kCrcPoly2;
    m.stop = kStopCrc;
    m.it_min = 5;
    m.it_max = 8;
    m.ebn0_db = 1.5;
    Case& f = add("itmin", "filler", 1024);
    f.filler = 40;
    f.crc = kCrcPoly1;
    f.crc_attach = kCrcPoly1;
    f.stop = kStopEither;
    f.it_max = 6;
    f.ebn0_db = 1.0;
  }

  // Output write errors
  {
    Case& s = add("dmaerr", "dma_slverr", 512);
    s.dma_resp = 2;
    s.it_max = 1;
    Case& d = add("dmaerr", "dma_decerr", 512);
    d.dma_resp = 3;
    d.it_max = 1;
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::set<std::string> wanted;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+cases=", 0) == 0) {
      std::stringstream list(arg.substr(7));
      std::string item;
      while (std::getline(list, item, ',')) {
        if (!item.empty()) wanted.insert(item);
      }
    }
  }

  Bench bench(context.get());
  for (const Case& c : all_cases()) {
    if (!wanted.empty() && !wanted.count("all") && !wanted.count(c.group) && !wanted.count(c.name)) {
      continue;
    }
    bench.run(c);
  }
  for (const auto& line : bench.half_lengths) std::printf("timing %s\n", line.c_str());
  std::printf("%d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed == 0 && bench.passed > 0 ? 0 : 1;
}
