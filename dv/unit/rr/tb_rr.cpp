// Unit testbench of mct_rate_recovery
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <limits>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <type_traits>
#include <vector>

#include "Vmct_rate_recovery.h"
#include "mct_model.h"
#include "rr_reference.h"
#include "verilated.h"

namespace {

constexpr int kBeatBytes = AXI_DATA_W / 8;
constexpr int kSiso = NUM_SISO;
#ifndef CB_ADDR_BITS
#define CB_ADDR_BITS 10
#endif
constexpr int kCbAddrBits = CB_ADDR_BITS;
constexpr int kChBits = 6;
constexpr int kMemBytes = 1 << 24;
constexpr int kRespSlvErr = 2;
constexpr int kRespDecErr = 3;
constexpr uint64_t kTimeout = 4000000;
// A hung design fails its run within seconds instead of running to kTimeout
constexpr uint64_t kStallLimit = 100000;
constexpr int kDmaShare = 96;
constexpr int kDmaBurst = 16;
constexpr int kDmaStall = 25;
constexpr int kPageBytes = 4096;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

const std::array<int, 32> kLtePermutation = {0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10,
                                             26, 6, 22, 14, 30, 1, 17, 9, 25, 5, 21,
                                             13, 29, 3, 19, 11, 27, 7, 23, 15, 31};

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  int below(int bound) { return bound > 0 ? static_cast<int>(next() % bound) : 0; }
  bool percent(int chance) { return below(100) < chance; }

 private:
  uint64_t state_;
};

// Bit access on Verilator wide values
template <typename T>
void set_bits(T& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int at = lsb + bit;
    uint32_t mask = 1u << (at % 32);
    if ((value >> bit) & 1) {
      wide[at / 32] |= mask;
    } else {
      wide[at / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get_bits(const T& wide, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(wide) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      int at = lsb + bit;
      value |= static_cast<uint64_t>((wide[at / 32] >> (at % 32)) & 1) << bit;
    }
    return value;
  }
}

struct ErrorPlan {
  int llr_beat = -1;   // beat of the job's LLR stream that fails
  int hin_beat = -1;
  int hout_request = -1;
  int resp = kRespSlvErr;
};

// The abort level of the job's slot rises once any of these is reached
struct AbortPlan {
  int after_cycles = -1;      // cycles after acceptance, 0 for the cycle after
  int after_llr_beats = -1;   // LLR beats of the job taken from the DMA
  int after_hout_beats = -1;  // HARQ-out data beats of the job sent
  int after_cb_cycles = -1;   // cycles with code block writes of the job
  bool after_tail = false;    // the tail write of the job
  bool offered = false;       // already while the job is offered, before it is taken
};

// A duo-binary job keeps N in params.k and E in params.e. The LTE-only fields of rr_job_t are
// driven with junk, which the unit must ignore.
struct DbSpec {
  bool on = false;
  mct::Puncturing punct;
  uint64_t junk = 0;
};

struct JobSpec {
  rr::Params params;
  DbSpec db;
  int group = 0;  // engines of the block's group, 0 for the group the context unit would choose
  uint64_t llr_addr = 0;
  uint64_t hin_addr = 0;
  uint64_t hout_addr = 0;
  int cb_base = 0;
  int slot = 0;
  ErrorPlan errors;
  AbortPlan abort;
  std::vector<int8_t> harq_in;  // expected HARQ-in contents, from the reference
  std::string name;
};

struct ReadBeat {
  std::vector<uint8_t> data;
  uint64_t ready_cycle;
  int resp;
  uint64_t addr = 0;
  bool last = false;
  int job = 0;
};

// Read side of the top-level DMA: requests wait here until a burst fits the client's buffer share
struct DmaPort {
  std::deque<ReadBeat> waiting;
  std::deque<ReadBeat> flight;
  int credit = kDmaShare;
};

struct WriteRequest {
  uint64_t addr;
  int beats;
  int received = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> strobe;
  uint64_t done_cycle = 0;
  int resp = 0;
  int job = 0;
};

struct Expect {
  JobSpec spec;
  rr::Result result;
  std::map<std::tuple<int, int, int, int>, int> writes;  // stream, half, bank, addr
  std::array<int, 12> tail{};
  int p = 1;
  int m = 40;
  int group = kSiso;
  std::vector<bool> hout_written;  // HARQ-out bytes sent with their strobe set
  int hout_written_count = 0;
  int hout_requests = 0;
  uint64_t accept_cycle = 0;
  uint64_t abort_cycle = kNever;  // first cycle the abort level is driven
  uint64_t error_cycle = kNever;  // first cycle an error response reaches the unit
  int llr_taken = 0;
  int llr_requested = 0;  // beats of each stream requested so far
  int hin_requested = 0;
  int hout_sent = 0;
  int cb_cycles = 0;
  bool tail_written = false;
  std::vector<uint8_t> hout_before;  // HARQ-out buffer at acceptance
};

class Bench {
 public:
  // With dma set, the memory behaves like the top level behind mct_axi_dma: one read data bus for
  // both clients, a buffer share per client, latency uniform from 0 to twice its mean and every channel
  // stalling
  // Holds the HARQ-out request and data channels for a number of cycles
  void hold_hout(int cycles) { hout_hold_ = cycles; }

  Bench(uint64_t seed, bool stalls, int latency, bool dma = false)
      : random_(seed), stalls_(stalls), latency_(latency), dma_(dma), memory_(kMemBytes, 0) {
    top_ = std::make_unique<Vmct_rate_recovery>(&context_);
    reset();
  }

  std::vector<uint8_t>& memory() { return memory_; }

  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    tick();
  }

  // Runs the jobs to completion and returns the number of failed checks
  int run(std::vector<JobSpec>& jobs, const std::string& label) {
    failures_ = 0;
    label_ = label;
    pending_.clear();
    for (auto& job : jobs) {
      resolve_group(job);
      pending_.push_back(job);
    }
    expected_.clear();
    llr_beats_.clear();
    hin_beats_.clear();
    writes_.clear();
    uint64_t start = cycle_;
    uint64_t last_finish = cycle_;
    size_t done = 0;
    while (done < jobs.size()) {
      if (cycle_ - start > kTimeout) {
        fail("timeout with " + std::to_string(jobs.size() - done) + " jobs open");
        break;
      }
      if (cycle_ - last_finish > kStallLimit) {
        fail("no job finished for " + std::to_string(kStallLimit) + " cycles with " +
             std::to_string(jobs.size() - done) + " jobs open");
        break;
      }
      int finished = step();
      if (finished > 0) last_finish = cycle_;
      done += finished;
    }
    return failures_;
  }

  std::vector<std::tuple<int, uint64_t, uint64_t, uint64_t>> timings;  // k, start to first write, deint, fill
  std::vector<uint64_t> done_cycles;
  int aborted_reports = 0;
  int partial_reports = 0;
  int errors_kept = 0;     // aborted jobs whose DMA error came first
  int errors_dropped = 0;  // aborted jobs whose DMA error came after the abort

 private:
  void fail(const std::string& message) {
    if (failures_ < 8) std::printf("  %s: %s\n", label_.c_str(), message.c_str());
    failures_++;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  static int lanes_of(int k) { return rr::lanes_for(k, kSiso); }

  // A block goes into every group of its region at the same words
  static void expect_row(Expect& expect, int stream, int half, int row, int sub, int value) {
    const rr::Place place = rr::place_of(row, sub, expect.p, expect.group);
    for (int base = 0; base < kSiso; base += expect.group) {
      expect.writes[{stream, half, base + place.bank, expect.spec.cb_base + place.word}] = value;
    }
  }

  // The group the context unit would give the block, unless the case names one
  static void resolve_group(JobSpec& spec) {
    if (spec.group) return;
    if (spec.db.on) {
      const mct::LaneGeometry geometry = mct::db_lane_geometry(spec.params.k, kSiso);
      spec.group = rr::group_for(rr::db_shape(geometry.p, geometry.m), kSiso);
    } else {
      spec.group = rr::group_for(rr::lte_shape(spec.params.k, kSiso), kSiso);
    }
  }

  // The unit reference must agree with the project model on every job it predicts
  void compare_model(const std::vector<int8_t>& llr, const Expect& expect) {
    const JobSpec& spec = expect.spec;
    const rr::Result& result = expect.result;
    const rr::Params& p = spec.params;
    mct::Job job;
    job.harq = p.harq;
    job.rv = p.rv;
    job.k = p.k;
    job.filler = p.filler;
    job.e = p.e;
    job.ncb = p.ncb;
    mct::Tables tables;
    for (int col = 0; col < 32; col++) tables.colperm[col] = static_cast<uint8_t>(p.colperm[col]);
    mct::RateRecoveryResult model = mct::rate_recover(job, llr, spec.harq_in, tables);
    int wrong = 0;
    for (size_t n = 0; n < result.buffer.size(); n++) wrong += model.soft.at(n) != result.buffer[n];
    const std::array<const std::vector<int>*, 3> streams = {&model.input.sys, &model.input.par1, &model.input.par2};
    for (int stream = 0; stream < 3; stream++) {
      for (int x = 0; x < p.k; x++) wrong += streams[stream]->at(x) != result.stream[stream][x];
    }
    const mct::TailLlrs& tail = model.input.tail;
    for (int t = 0; t < 3; t++) {
      wrong += tail.sys1[t] != expect.tail[t];
      wrong += tail.par1[t] != expect.tail[3 + t];
      wrong += tail.sys2[t] != expect.tail[6 + t];
      wrong += tail.par2[t] != expect.tail[9 + t];
    }
    if (wrong) fail("unit reference and model disagree on " + std::to_string(wrong) + " values");
  }

  // Duo-binary expectations come from the model's depuncturing and its layout of the mode
  Expect build_db_expect(const JobSpec& spec) {
    Expect expect;
    expect.spec = spec;
    const unsigned n = spec.params.k;
    std::vector<int8_t> llr(spec.params.e);
    for (int i = 0; i < spec.params.e; i++) llr[i] = static_cast<int8_t>(memory_[spec.llr_addr + i]);
    const mct::DbDecoderInput input = mct::db_rate_recover(n, spec.db.punct, llr);
    const mct::LaneGeometry geometry = mct::db_lane_geometry(n, kSiso);
    expect.p = geometry.p;
    expect.m = geometry.m;
    expect.group = spec.group;
    const std::array<std::array<const std::vector<int>*, 2>, 3> values = {
        {{&input.a, &input.b}, {&input.y1, &input.w1}, {&input.y2, &input.w2}}};
    int wrong = 0;
    for (unsigned j = 0; j < n; j++) {
      int sub = j / expect.m;
      int row = j - sub * expect.m;
      for (int stream = 0; stream < 3; stream++) {
        for (int half = 0; half < 2; half++) expect_row(expect, stream, half, row, sub, values[stream][half]->at(j));
      }
      // Group 0 of a G-engine layout is the model's layout for an array of G engines
      const rr::Place place = rr::place_of(row, sub, expect.p, expect.group);
      const mct::BankLocation at = mct::db_bank_location(j, geometry, expect.group);
      wrong += place.bank != static_cast<int>(at.bank) || place.word != static_cast<int>(at.word);
    }
    if (wrong) fail("unit reference and model disagree on " + std::to_string(wrong) + " couple places");
    return expect;
  }

  Expect build_expect(const JobSpec& spec) {
    if (spec.db.on) return build_db_expect(spec);
    Expect expect;
    expect.spec = spec;
    std::vector<int8_t> llr(spec.params.e);
    for (int i = 0; i < spec.params.e; i++) llr[i] = static_cast<int8_t>(memory_[spec.llr_addr + i]);
    std::vector<int8_t> harq_in = spec.harq_in;
    expect.result = rr::recover(spec.params, llr, harq_in);
    int k = spec.params.k;
    expect.p = lanes_of(k);
    expect.m = k / expect.p;
    expect.group = spec.group;
    for (int x = 0; x < k; x++) {
      int sub = x / expect.m;
      int offset = x - sub * expect.m;
      for (int stream = 0; stream < 3; stream++) {
        expect_row(expect, stream, offset % 2, offset / 2, sub, expect.result.stream[stream][x]);
      }
    }
    auto d = [&](int stream, int t) { return expect.result.stream[stream][k + t]; };
    // sys1, par1, sys2, par2, three steps each
    expect.tail = {d(0, 0), d(2, 0), d(1, 1), d(1, 0), d(0, 1), d(2, 1),
                   d(0, 2), d(2, 2), d(1, 3), d(1, 2), d(0, 3), d(2, 3)};
    expect.hout_written.assign(rr::kw_of(k), false);
    compare_model(llr, expect);
    return expect;
  }

  void drive_job() {
    if (pending_.empty()) {
      top_->ctx_rr_job_valid = 0;
      return;
    }
    const JobSpec& spec = pending_.front();
    const rr::Params& p = spec.params;
    // The context unit clears a slot's abort level when a new job takes the slot
    abort_bits_ &= ~(1u << spec.slot);
    if (spec.abort.offered) abort_bits_ |= 1u << spec.slot;
    if (spec.db.on) {
      drive_db_job(spec);
      return;
    }
    int rows = rr::rows_of(p.k);
    int k0 = rr::start_position(p.k, p.ncb, p.rv);
    if (k0 >= p.ncb) k0 -= p.ncb;
    int lanes = lanes_of(p.k);
    auto& job = top_->ctx_rr_job;
    for (int word = 0; word < static_cast<int>(sizeof(job) / 4); word++) job[word] = 0;
    int at = 0;
    set_bits(job, at, 40, spec.hout_addr);
    at += 40;
    set_bits(job, at, 40, spec.hin_addr);
    at += 40;
    set_bits(job, at, 40, spec.llr_addr);
    at += 40;
    set_bits(job, at, kCbAddrBits - 1, spec.cb_base);
    at += kCbAddrBits - 1;
    set_bits(job, at, 13, p.k / lanes);
    at += 13;
    set_bits(job, at, 2, rr::group_log_of(spec.group, kSiso));
    at += 2;
    set_bits(job, at, 5, lanes);
    at += 5;
    for (int col = 0; col < 32; col++) {
      set_bits(job, at, 5, p.colperm[col]);
      at += 5;
    }
    set_bits(job, at, 2, p.harq);
    at += 2;
    set_bits(job, at, 15, k0);
    at += 15;
    set_bits(job, at, 15, p.ncb);
    at += 15;
    set_bits(job, at, 8, rows);
    at += 8;
    set_bits(job, at, 2, p.rv);
    at += 2;
    set_bits(job, at, 20, p.e);
    at += 20;
    set_bits(job, at, 13, p.filler);
    at += 13;
    set_bits(job, at, 13, p.k);
    at += 13;
    set_bits(job, at, 3, spec.slot);
    top_->ctx_rr_job_valid = (stalls_ && !dma_) ? random_.percent(70) : 1;
  }

  // rr_job_t of a duo-binary job, with the fields that only LTE jobs use filled from the spec's junk
  void drive_db_job(const JobSpec& spec) {
    const rr::Params& p = spec.params;
    const mct::Puncturing& punct = spec.db.punct;
    const mct::LaneGeometry geometry = mct::db_lane_geometry(p.k, kSiso);
    int y_kept = 0;
    for (int j = 0; j < p.k; j++) y_kept += punct.keeps_y(j);
    Random junk(spec.db.junk);
    auto& job = top_->ctx_rr_job;
    for (int word = 0; word < static_cast<int>(sizeof(job) / 4); word++) job[word] = 0;
    int at = 0;
    set_bits(job, at, 40, junk.next());
    at += 40;
    set_bits(job, at, 40, junk.next());
    at += 40;
    set_bits(job, at, 40, spec.llr_addr);
    at += 40;
    set_bits(job, at, kCbAddrBits - 1, spec.cb_base);
    at += kCbAddrBits - 1;
    set_bits(job, at, 13, geometry.m);
    at += 13;
    set_bits(job, at, 2, rr::group_log_of(spec.group, kSiso));
    at += 2;
    set_bits(job, at, 5, geometry.p);
    at += 5;
    for (int col = 0; col < 32; col++) {
      set_bits(job, at, 5, junk.next());
      at += 5;
    }
    set_bits(job, at, 2, rr::kHarqNone);
    at += 2;
    set_bits(job, at, 15, junk.next());
    at += 15;
    set_bits(job, at, 15, junk.next());
    at += 15;
    set_bits(job, at, 8, junk.next());
    at += 8;
    set_bits(job, at, 2, 0);
    at += 2;
    set_bits(job, at, 20, p.e);
    at += 20;
    set_bits(job, at, 13, junk.next());
    at += 13;
    set_bits(job, at, 13, p.k);
    at += 13;
    set_bits(job, at, 3, spec.slot);
    at += 3;
    set_bits(job, at, 12, y_kept);
    at += 12;
    set_bits(job, at, 4, punct.w_period - 1);
    at += 4;
    set_bits(job, at, 4, punct.y_period - 1);
    at += 4;
    set_bits(job, at, 16, punct.w_pattern);
    at += 16;
    set_bits(job, at, 16, punct.y_pattern);
    at += 16;
    set_bits(job, at, 1, 1);
    top_->ctx_rr_job_valid = (stalls_ && !dma_) ? random_.percent(70) : 1;
  }

  // Read client model: requests are served from memory as seen at acceptance
  template <typename Req, typename Data>
  void read_client_drive(std::deque<ReadBeat>& beats, Req& req_ready, uint8_t& valid, Data& data,
                         uint8_t& last, uint8_t& resp, const DmaPort& port) {
    if (dma_) {
      req_ready = port.waiting.empty();
    } else {
      req_ready = stalls_ ? random_.percent(60) : 1;
    }
    valid = 0;
    bool stall = stalls_ && !dma_ && !random_.percent(80);
    if (!beats.empty() && beats.front().ready_cycle <= cycle_ && !stall) {
      valid = 1;
      for (int byte = 0; byte < kBeatBytes; byte++) set_bits(data, byte * 8, 8, beats.front().data[byte]);
      last = beats.front().last;
      resp = beats.front().resp;
    } else {
      last = 0;
      resp = 0;
    }
  }

  void accept_read(std::deque<ReadBeat>& beats, DmaPort& port, uint64_t addr, int count, int& job_beat,
                   int error_beat, int error_resp, int job) {
    if (addr % kBeatBytes != 0) fail("unaligned read request");
    if (count < 1) fail("read request of zero beats");
    uint64_t ready = cycle_ + latency_ + (stalls_ ? random_.below(30) : 0);
    for (int beat = 0; beat < count; beat++) {
      ReadBeat entry;
      entry.data.assign(memory_.begin() + addr + beat * kBeatBytes,
                        memory_.begin() + addr + (beat + 1) * kBeatBytes);
      entry.ready_cycle = ready;
      entry.resp = (job_beat == error_beat) ? error_resp : 0;
      entry.addr = addr + beat * kBeatBytes;
      entry.last = beat == count - 1;
      entry.job = job;
      job_beat++;
      (dma_ ? port.waiting : beats).push_back(entry);
    }
  }

  // One address and one read data transfer per cycle, each stalling a quarter of the time
  void dma_cycle() {
    std::array<DmaPort*, 2> ports = {&llr_port_, &hin_port_};
    std::array<std::deque<ReadBeat>*, 2> buffers = {&llr_beats_, &hin_beats_};
    if (random_.percent(100 - kDmaStall)) {
      for (int i = 0; i < 2; i++) {
        int client = (dma_turn_ + i) % 2;
        DmaPort& port = *ports[client];
        if (port.waiting.empty()) continue;
        int length = 1;
        while (length < kDmaBurst && length < static_cast<int>(port.waiting.size()) &&
               !port.waiting[length - 1].last && port.waiting[length].addr % kPageBytes != 0) {
          length++;
        }
        if (length > port.credit) continue;
        uint64_t ready = cycle_ + random_.below(2 * latency_ + 1);
        for (int beat = 0; beat < length; beat++) {
          port.waiting.front().ready_cycle = ready;
          port.flight.push_back(port.waiting.front());
          port.waiting.pop_front();
        }
        port.credit -= length;
        dma_turn_ = (client + 1) % 2;
        break;
      }
    }
    if (random_.percent(100 - kDmaStall)) {
      int pick = -1;
      for (int client = 0; client < 2; client++) {
        const auto& flight = ports[client]->flight;
        if (flight.empty() || flight.front().ready_cycle > cycle_) continue;
        if (pick < 0 || flight.front().ready_cycle < ports[pick]->flight.front().ready_cycle) pick = client;
      }
      if (pick >= 0) {
        ReadBeat entry = ports[pick]->flight.front();
        ports[pick]->flight.pop_front();
        entry.ready_cycle = cycle_ + 1;
        buffers[pick]->push_back(entry);
      }
    }
  }

  // HARQ-out requests belong to the oldest open job whose buffer they fall in and whose bytes
  // have not all been written yet
  Expect* hout_owner(uint64_t addr, int& index) {
    for (size_t i = 0; i < expected_.size(); i++) {
      Expect& expect = expected_[i];
      if (expect.spec.params.harq == rr::kHarqNone) continue;
      uint64_t base = expect.spec.hout_addr;
      int kw = rr::kw_of(expect.spec.params.k);
      if (addr < base || addr >= base + kw) continue;
      if (expect.hout_written_count == kw) continue;
      index = jobs_done_ + static_cast<int>(i);
      return &expect;
    }
    return nullptr;
  }

  int step() {
    int finished = 0;
    const uint64_t now = cycle_;
    Expect* current = expected_.empty() ? nullptr : &expected_.front();

    // Drive inputs
    if (dma_) dma_cycle();
    drive_job();
    top_->ctx_rr_abort = abort_bits_;
    read_client_drive(llr_beats_, top_->dma_rr_llr_req_ready, top_->dma_rr_llr_valid,
                      top_->dma_rr_llr_data, top_->dma_rr_llr_last, top_->dma_rr_llr_resp, llr_port_);
    read_client_drive(hin_beats_, top_->dma_rr_hin_req_ready, top_->dma_rr_hin_valid,
                      top_->dma_rr_hin_data, top_->dma_rr_hin_last, top_->dma_rr_hin_resp, hin_port_);
    if (hout_hold_ > 0) {
      hout_hold_--;
      top_->dma_rr_hout_req_ready = 0;
      top_->dma_rr_hout_ready = 0;
    } else if (dma_) {
      top_->dma_rr_hout_req_ready = random_.percent(100 - kDmaStall);
      top_->dma_rr_hout_ready = random_.percent(100 - kDmaStall);
    } else {
      top_->dma_rr_hout_req_ready = stalls_ ? random_.percent(60) : 1;
      top_->dma_rr_hout_ready = stalls_ ? random_.percent(70) : 1;
    }
    top_->dma_rr_hout_rsp_valid = 0;
    top_->dma_rr_hout_rsp_resp = 0;
    bool respond = !writes_.empty() && writes_.front().received == writes_.front().beats &&
                   writes_.front().done_cycle <= cycle_ && (!dma_ || random_.percent(100 - kDmaStall));
    if (respond) {
      top_->dma_rr_hout_rsp_valid = 1;
      top_->dma_rr_hout_rsp_resp = writes_.front().resp;
    }
    top_->eval();

    // Sample handshakes
    bool job_fire = top_->ctx_rr_job_valid && top_->rr_ctx_job_ready;
    bool llr_req = top_->rr_dma_llr_req_valid && top_->dma_rr_llr_req_ready;
    bool hin_req = top_->rr_dma_hin_req_valid && top_->dma_rr_hin_req_ready;
    bool llr_beat = top_->dma_rr_llr_valid && top_->rr_dma_llr_ready;
    bool hin_beat = top_->dma_rr_hin_valid && top_->rr_dma_hin_ready;
    bool hout_req = top_->rr_dma_hout_req_valid && top_->dma_rr_hout_req_ready;
    bool hout_beat = top_->rr_dma_hout_valid && top_->dma_rr_hout_ready;
    uint64_t llr_addr = top_->rr_dma_llr_req_addr;
    int llr_count = top_->rr_dma_llr_req_beats;
    uint64_t hin_addr = top_->rr_dma_hin_req_addr;
    int hin_count = top_->rr_dma_hin_req_beats;
    uint64_t hout_addr = top_->rr_dma_hout_req_addr;
    int hout_count = top_->rr_dma_hout_req_beats;
    std::vector<uint8_t> hout_data(kBeatBytes);
    for (int byte = 0; byte < kBeatBytes; byte++) hout_data[byte] = get_bits(top_->rr_dma_hout_data, byte * 8, 8);
    bool hout_last = top_->rr_dma_hout_last;
    uint64_t strobes = get_bits(top_->rr_dma_hout_strb, 0, kBeatBytes);
    bool done = top_->rr_ctx_done_valid;
    int done_word = top_->rr_ctx_done;
    bool llr_ready = top_->rr_dma_llr_ready;
    bool hin_ready = top_->rr_dma_hin_ready;
    std::array<bool, 3> req_valid = {static_cast<bool>(top_->rr_dma_llr_req_valid),
                                     static_cast<bool>(top_->rr_dma_hin_req_valid),
                                     static_cast<bool>(top_->rr_dma_hout_req_valid)};
    std::array<bool, 3> req_fire = {llr_req, hin_req, hout_req};
    for (int channel = 0; channel < 3; channel++) {
      if (req_valid[channel] && !req_waiting_[channel]) req_since_[channel] = now;
    }

    // Code block buffer writes of this cycle
    std::vector<std::tuple<int, int, int, int, int>> cb_writes;
    for (int stream = 0; stream < 3; stream++) {
      for (int half = 0; half < 2; half++) {
        for (int bank = 0; bank < kSiso; bank++) {
          int port = (stream * 2 + half) * kSiso + bank;
          if (get_bits(top_->rr_cb_wr_en, port, 1)) {
            int addr = get_bits(top_->rr_cb_wr_addr, port * kCbAddrBits, kCbAddrBits);
            int data = get_bits(top_->rr_cb_wr_data, port * kChBits, kChBits);
            if (data >= 32) data -= 64;
            cb_writes.emplace_back(stream, half, bank, addr, data);
          }
        }
      }
    }
    bool tail_write = top_->rr_cb_tail_wr_en;
    int tail_slot = top_->rr_cb_tail_wr_slot;
    std::array<int, 12> tail{};
    for (int i = 0; i < 12; i++) {
      int value = get_bits(top_->rr_cb_tail_wr_data, i * kChBits, kChBits);
      tail[i] = value >= 32 ? value - 64 : value;
    }

    tick();

    // Update the models
    if (job_fire) {
      expected_.push_back(build_expect(pending_.front()));
      expected_.back().spec = pending_.front();
      expected_.back().accept_cycle = now;
      if (pending_.front().abort.offered) expected_.back().abort_cycle = now;
      if (pending_.front().params.harq != rr::kHarqNone) {
        uint64_t base = pending_.front().hout_addr;
        expected_.back().hout_before.assign(memory_.begin() + base,
                                            memory_.begin() + base + rr::kw_of(pending_.front().params.k));
      }
      accept_cycle_.push_back(cycle_);
      pending_.pop_front();
      first_write_.push_back(0);
      current = &expected_.front();
    }
    // Read requests belong to the job whose buffer they fall in. Nothing new is requested for
    // a job once its abort level has been seen, and a request whose valid was raised before
    // then still goes out.
    int llr_owner = llr_req ? read_owner(llr_addr, false) : -1;
    int hin_owner = hin_req ? read_owner(hin_addr, true) : -1;
    for (int channel = 0; channel < 2; channel++) {
      int owner = channel == 0 ? llr_owner : hin_owner;
      if (!req_fire[channel]) continue;
      if (owner < 0) {
        fail(std::string(channel == 0 ? "LLR" : "HARQ-in") + " request outside every open job");
      } else if (req_since_[channel] > open_job(owner)->abort_cycle) {
        fail(std::string(channel == 0 ? "LLR" : "HARQ-in") + " request after the abort");
      }
    }
    for (int channel = 0; channel < 3; channel++) req_waiting_[channel] = req_valid[channel] && !req_fire[channel];

    // The read data of an aborted job is taken at once
    for (int stream = 0; stream < 2; stream++) {
      const auto& beats = stream == 0 ? llr_beats_ : hin_beats_;
      bool offered = stream == 0 ? top_->dma_rr_llr_valid : top_->dma_rr_hin_valid;
      bool ready = stream == 0 ? llr_ready : hin_ready;
      if (offered && !ready && !beats.empty()) {
        Expect* owner = open_job(beats.front().job);
        if (owner && owner->abort_cycle < now) fail("read data of an aborted job held back");
      }
    }
    if (llr_owner >= 0) {
      Expect& owner = *open_job(llr_owner);
      accept_read(llr_beats_, llr_port_, llr_addr, llr_count, owner.llr_requested, owner.spec.errors.llr_beat,
                  owner.spec.errors.resp, llr_owner);
    }
    if (hin_owner >= 0) {
      for (auto& write : writes_) {
        if (write.job < hin_owner) {
          fail("HARQ-in read issued before an earlier HARQ-out write response");
          break;
        }
      }
      Expect& owner = *open_job(hin_owner);
      accept_read(hin_beats_, hin_port_, hin_addr, hin_count, owner.hin_requested, owner.spec.errors.hin_beat,
                  owner.spec.errors.resp, hin_owner);
    }
    if (llr_beat) {
      Expect* owner = open_job(llr_beats_.front().job);
      if (owner) {
        owner->llr_taken++;
        if (llr_beats_.front().resp != 0) owner->error_cycle = std::min(owner->error_cycle, now);
      }
      llr_beats_.pop_front();
      llr_port_.credit++;
    }
    if (hin_beat) {
      Expect* owner = open_job(hin_beats_.front().job);
      if (owner && hin_beats_.front().resp != 0) owner->error_cycle = std::min(owner->error_cycle, now);
      hin_beats_.pop_front();
      hin_port_.credit++;
    }
    if (hout_req) {
      int index = 0;
      Expect* owner = hout_owner(hout_addr, index);
      if (!owner) {
        fail("HARQ-out request at " + std::to_string(hout_addr) + " outside every open job");
      } else {
        if (req_since_[2] > owner->abort_cycle) fail("HARQ-out request after the abort");
        WriteRequest request;
        request.addr = hout_addr;
        request.beats = hout_count;
        request.job = index;
        request.resp = (owner->hout_requests == owner->spec.errors.hout_request) ? owner->spec.errors.resp : 0;
        owner->hout_requests++;
        if (hout_addr + hout_count * kBeatBytes > owner->spec.hout_addr + owner->hout_written.size()) {
          fail("HARQ-out request beyond Kw");
        }
        if (hout_addr % kBeatBytes != 0) fail("unaligned HARQ-out request");
        writes_.push_back(request);
      }
    }
    if (hout_beat) {
      WriteRequest* target = nullptr;
      for (auto& write : writes_) {
        if (write.received < write.beats) {
          target = &write;
          break;
        }
      }
      if (!target) {
        fail("HARQ-out data beat without a request, job " + std::to_string(jobs_done_) + " cycle " +
             std::to_string(cycle_));
      } else {
        int index = target->job - jobs_done_;
        Expect* owner = (index >= 0 && index < static_cast<int>(expected_.size())) ? &expected_[index] : nullptr;
        uint64_t at = target->addr + target->received * kBeatBytes;
        if (owner) owner->hout_sent++;
        for (int byte = 0; byte < kBeatBytes; byte++) {
          target->data.push_back(hout_data[byte]);
          target->strobe.push_back((strobes >> byte) & 1);
          if (owner && ((strobes >> byte) & 1)) {
            uint64_t offset = at + byte - owner->spec.hout_addr;
            if (offset < owner->hout_written.size() && !owner->hout_written[offset]) {
              owner->hout_written[offset] = true;
              owner->hout_written_count++;
            }
          }
        }
        target->received++;
        if (hout_last != (target->received == target->beats)) fail("HARQ-out last flag misplaced");
        if (target->received == target->beats) {
          if (dma_) {
            target->done_cycle = cycle_ + random_.below(2 * latency_ + 1);
          } else {
            target->done_cycle = cycle_ + 10 + (stalls_ ? random_.below(40) : 0);
          }
        }
      }
    }
    if (respond) {
      WriteRequest& write = writes_.front();
      Expect* owner = open_job(write.job);
      if (owner && write.resp != 0) owner->error_cycle = std::min(owner->error_cycle, now);
      if (write.resp == 0) {
        for (size_t byte = 0; byte < write.data.size(); byte++) {
          if (write.strobe[byte]) memory_[write.addr + byte] = write.data[byte];
        }
      }
      writes_.pop_front();
    }

    if (current && !cb_writes.empty()) {
      last_write_cycle_ = cycle_;
      current->cb_cycles++;
      if (current->abort_cycle < now) fail("code block write after the abort");
    }
    if (current && tail_write && current->abort_cycle < now) fail("tail write after the abort");
    for (auto& write : cb_writes) {
      if (!current) {
        fail("code block write with no job open");
        break;
      }
      auto key = std::make_tuple(std::get<0>(write), std::get<1>(write), std::get<2>(write), std::get<3>(write));
      if (first_write_.front() == 0) first_write_.front() = cycle_;
      auto found = current->writes.find(key);
      if (found == current->writes.end()) {
        fail("unexpected code block write stream " + std::to_string(std::get<0>(write)) + " half " +
             std::to_string(std::get<1>(write)) + " bank " + std::to_string(std::get<2>(write)) + " addr " +
             std::to_string(std::get<3>(write)));
      } else {
        if (found->second != std::get<4>(write)) {
          fail("code block value stream " + std::to_string(std::get<0>(write)) + " bank " +
               std::to_string(std::get<2>(write)) + " addr " + std::to_string(std::get<3>(write)) + ": got " +
               std::to_string(std::get<4>(write)) + ", expected " + std::to_string(found->second));
        }
        current->writes.erase(found);
      }
    }
    if (tail_write) {
      if (!current) {
        fail("tail write with no job open");
      } else if (current->spec.db.on) {
        fail("tail write for a duo-binary job");
      } else {
        if (tail_slot != current->spec.slot) fail("tail slot");
        for (int i = 0; i < 12; i++) {
          if (tail[i] != current->tail[i]) {
            fail("tail value " + std::to_string(i) + ": got " + std::to_string(tail[i]) + ", expected " +
                 std::to_string(current->tail[i]));
          }
        }
        tail_cycle_ = cycle_;
        tail_seen_ = true;
        current->tail_written = true;
      }
    }

    if (done) {
      if (!current) {
        fail("done with no job open");
      } else {
        finish(*current, done_word, now);
        previous_first_write_ = first_write_.front();
        done_cycles.push_back(cycle_);
        expected_.pop_front();
        accept_cycle_.pop_front();
        first_write_.pop_front();
        jobs_done_++;
        finished = 1;
      }
    }

    // Abort levels rise from the next cycle
    for (auto& expect : expected_) {
      const AbortPlan& plan = expect.spec.abort;
      if (expect.abort_cycle != kNever) continue;
      bool trigger = (plan.after_cycles >= 0 && now >= expect.accept_cycle + plan.after_cycles) ||
                     (plan.after_llr_beats >= 0 && expect.llr_taken >= plan.after_llr_beats) ||
                     (plan.after_hout_beats >= 0 && expect.hout_sent >= plan.after_hout_beats) ||
                     (plan.after_cb_cycles >= 0 && expect.cb_cycles >= plan.after_cb_cycles) ||
                     (plan.after_tail && expect.tail_written);
      if (trigger) {
        expect.abort_cycle = now + 1;
        abort_bits_ |= 1u << expect.spec.slot;
      }
    }
    return finished;
  }

  // Index of the open job that a read request at addr belongs to, or -1. HARQ-in buffers may
  // be shared by a chain of jobs, which read them in job order.
  int read_owner(uint64_t addr, bool harq_in) {
    for (size_t i = 0; i < expected_.size(); i++) {
      const Expect& expect = expected_[i];
      const JobSpec& spec = expect.spec;
      if (harq_in) {
        if (spec.db.on || spec.params.harq != rr::kHarqCombine) continue;
        int kw = rr::kw_of(spec.params.k);
        int k0 = rr::start_position(spec.params.k, spec.params.ncb, spec.params.rv) % spec.params.ncb;
        int beats = kw / kBeatBytes + (k0 % kBeatBytes != 0);
        if (addr < spec.hin_addr || addr >= spec.hin_addr + kw || expect.hin_requested >= beats) continue;
      } else {
        int bytes = (spec.params.e + kBeatBytes - 1) / kBeatBytes * kBeatBytes;
        if (addr < spec.llr_addr || addr >= spec.llr_addr + bytes) continue;
      }
      return jobs_done_ + static_cast<int>(i);
    }
    return -1;
  }

  Expect* open_job(int index) {
    int at = index - jobs_done_;
    return (at >= 0 && at < static_cast<int>(expected_.size())) ? &expected_[at] : nullptr;
  }

  void finish(Expect& expect, int done_word, uint64_t now) {
    const JobSpec& spec = expect.spec;
    int slot = (done_word >> 11) & 7;
    int aborted = (done_word >> 10) & 1;
    int error = (done_word >> 9) & 1;
    int reason = (done_word >> 1) & 0xFF;
    int partial = done_word & 1;
    int index = jobs_done_;
    bool error_planned = spec.errors.llr_beat >= 0 || spec.errors.hin_beat >= 0 || spec.errors.hout_request >= 0;
    bool abort_seen = expect.abort_cycle < now;
    if (slot != spec.slot) fail("done slot " + std::to_string(slot) + ", expected " + std::to_string(spec.slot));
    if (aborted != (abort_seen ? 1 : 0)) fail("aborted flag " + std::to_string(aborted));

    // Reads and writes of the job are over before its report
    for (const auto* beats : {&llr_beats_, &hin_beats_, &llr_port_.waiting, &llr_port_.flight, &hin_port_.waiting,
                              &hin_port_.flight}) {
      for (const auto& beat : *beats) {
        if (beat.job == index) {
          fail("reported with read data still on its way");
          break;
        }
      }
    }
    for (const auto& write : writes_) {
      if (write.job == index) {
        fail("reported before every HARQ-out response");
        break;
      }
    }

    if (abort_seen) {
      finish_aborted(expect, error, reason, partial);
    } else if (!error_planned) {
      if (error) fail("unexpected DMA error, reason " + std::to_string(reason));
      if (partial) fail("unexpected harq_partial");
      if (!expect.writes.empty()) {
        fail(std::to_string(expect.writes.size()) + " code block positions never written");
      }
      if (!tail_seen_ && !spec.db.on) fail("no tail write");
      if (spec.params.harq != rr::kHarqNone) {
        int kw = rr::kw_of(spec.params.k);
        if (expect.hout_written_count != kw) {
          fail(std::to_string(kw - expect.hout_written_count) + " HARQ-out bytes never written");
        }
        check_hout_bytes(expect, false);
      }
      // A job taken while the one before it combines starts its own work when that job
      // moves on to its deinterleave
      uint64_t end = spec.db.on ? last_write_cycle_ : tail_cycle_;
      uint64_t start = std::max(accept_cycle_.front(), previous_first_write_);
      timings.emplace_back(spec.params.k, first_write_.front() - start, end - first_write_.front(), end - start);
    } else {
      int want = error_reason(spec);
      if (!error) fail("DMA error not reported");
      if (reason != want) fail("DMA reason " + std::to_string(reason) + ", expected " + std::to_string(want));
      // HARQ-out may already have begun when a read fails, because it streams from the combine pass
      bool began = expect.hout_requests > 0;
      if (partial != ((want % 128 == 3 || began) ? 1 : 0)) fail("harq_partial " + std::to_string(partial));
    }
    tail_seen_ = false;
  }

  static int error_reason(const JobSpec& spec) {
    int channel = spec.errors.llr_beat >= 0 ? 1 : spec.errors.hin_beat >= 0 ? 2 : 3;
    return channel + (spec.errors.resp == kRespDecErr ? 128 : 0);
  }

  // An aborted job keeps an error that came before its abort, and its HARQ-out is partial when
  // writing began and not every byte went out with its strobe set
  void finish_aborted(Expect& expect, int error, int reason, int partial) {
    const JobSpec& spec = expect.spec;
    bool error_first = expect.error_cycle <= expect.abort_cycle;
    if (expect.error_cycle != kNever) (error_first ? errors_kept : errors_dropped)++;
    if (error != (error_first ? 1 : 0)) fail("DMA error flag " + std::to_string(error) + " on an aborted job");
    if (error_first && reason != error_reason(spec)) fail("DMA reason " + std::to_string(reason));
    bool began = expect.hout_requests > 0;
    bool complete = spec.params.harq != rr::kHarqNone && expect.hout_written_count == rr::kw_of(spec.params.k);
    bool want = began && (error_first || !complete);
    if (partial != (want ? 1 : 0)) {
      fail("harq_partial " + std::to_string(partial) + " after " + std::to_string(expect.hout_sent) +
           " HARQ-out beats");
    }
    if (spec.params.harq != rr::kHarqNone && expect.error_cycle == kNever) check_hout_bytes(expect, true);
    aborted_reports++;
    if (partial) partial_reports++;
  }

  // Written HARQ-out bytes hold the reference values; with keep_rest, bytes never written hold
  // what they held when the job was accepted
  void check_hout_bytes(const Expect& expect, bool keep_rest) {
    const JobSpec& spec = expect.spec;
    int kw = rr::kw_of(spec.params.k);
    int wrong = 0;
    for (int n = 0; n < kw; n++) {
      int8_t got = static_cast<int8_t>(memory_[spec.hout_addr + n]);
      int8_t want = expect.result.buffer[n];
      if (keep_rest && !expect.hout_written[n]) want = static_cast<int8_t>(expect.hout_before[n]);
      if (got != want) {
        if (wrong < 3) {
          fail("HARQ-out byte " + std::to_string(n) + ": got " + std::to_string(got) + ", expected " +
               std::to_string(want));
        }
        wrong++;
      }
    }
    if (wrong > 3) fail(std::to_string(wrong) + " HARQ-out bytes wrong");
  }

  Random random_;
  int hout_hold_ = 0;
  uint32_t abort_bits_ = 0;
  std::array<uint64_t, 3> req_since_{};  // LLR, HARQ-in, HARQ-out: cycle the pending valid rose
  std::array<bool, 3> req_waiting_{};
  bool stalls_;
  int latency_;
  bool dma_;
  std::vector<uint8_t> memory_;
  VerilatedContext context_;
  std::unique_ptr<Vmct_rate_recovery> top_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  std::string label_;
  std::deque<JobSpec> pending_;
  std::deque<Expect> expected_;
  std::deque<uint64_t> accept_cycle_;
  std::deque<uint64_t> first_write_;
  uint64_t previous_first_write_ = 0;
  std::deque<ReadBeat> llr_beats_;
  std::deque<ReadBeat> hin_beats_;
  DmaPort llr_port_;
  DmaPort hin_port_;
  int dma_turn_ = 0;
  std::deque<WriteRequest> writes_;
  int jobs_done_ = 0;
  uint64_t tail_cycle_ = 0;
  uint64_t last_write_cycle_ = 0;
  bool tail_seen_ = false;
};

// Job construction
struct Layout {
  uint64_t next = 0x10000;
  uint64_t take(int bytes) {
    uint64_t at = next;
    next += (bytes + 4095) / 4096 * 4096 + 4096;
    return at;
  }
};

class Cases {
 public:
  Cases(Bench& bench, Random& random) : bench_(bench), random_(random) {}

  JobSpec make(int k, int e, int rv, int harq, int filler = 0, int ncb = 0) {
    JobSpec spec;
    spec.params.k = k;
    spec.params.e = e;
    spec.params.rv = rv;
    spec.params.harq = harq;
    spec.params.filler = filler;
    spec.params.ncb = ncb ? ncb : rr::kw_of(k);
    spec.params.colperm = kLtePermutation;
    spec.slot = slot_++ % 8;
    spec.cb_base = random_.below(416);
    spec.llr_addr = layout_.take(e);
    spec.hin_addr = layout_.take(rr::kw_of(k));
    spec.hout_addr = layout_.take(rr::kw_of(k));
    fill_llr(spec, 127);
    fill_harq_in(spec, 127);
    return spec;
  }

  JobSpec make_db(int n, int y_pattern, int y_period, int w_pattern, int w_period) {
    JobSpec spec;
    spec.db.on = true;
    spec.db.punct.y_pattern = y_pattern;
    spec.db.punct.y_period = y_period;
    spec.db.punct.w_pattern = w_pattern;
    spec.db.punct.w_period = w_period;
    spec.db.junk = random_.next();
    spec.params.k = n;
    spec.params.e = static_cast<int>(mct::db_coded_length(n, spec.db.punct));
    spec.params.harq = rr::kHarqNone;
    spec.slot = slot_++ % 8;
    spec.cb_base = random_.below(416);
    spec.llr_addr = layout_.take(spec.params.e);
    fill_llr(spec, 127);
    return spec;
  }

  void fill_llr(JobSpec& spec, int range) {
    for (int i = 0; i < spec.params.e; i++) {
      bench_.memory()[spec.llr_addr + i] = static_cast<uint8_t>(random_.below(2 * range + 2) - range - 1);
    }
  }

  void fill_harq_in(JobSpec& spec, int range) {
    int kw = rr::kw_of(spec.params.k);
    spec.harq_in.resize(kw);
    for (int n = 0; n < kw; n++) {
      int8_t value = static_cast<int8_t>(random_.below(2 * range + 2) - range - 1);
      bench_.memory()[spec.hin_addr + n] = static_cast<uint8_t>(value);
      spec.harq_in[n] = value;
    }
  }

  void random_permutation(JobSpec& spec) {
    for (int col = 0; col < 32; col++) spec.params.colperm[col] = col;
    for (int col = 31; col > 0; col--) std::swap(spec.params.colperm[col], spec.params.colperm[random_.below(col + 1)]);
  }

  Layout& layout() { return layout_; }

 private:
  Bench& bench_;
  Random& random_;
  Layout layout_;
  int slot_ = 0;
};

int passed = 0;
int failed = 0;

void report(const std::string& name, int failures) {
  if (failures == 0) {
    std::printf("PASS %s\n", name.c_str());
    passed++;
  } else {
    std::printf("FAIL %s (%d checks)\n", name.c_str(), failures);
    failed++;
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only;
  for (int arg = 1; arg < argc; arg++) {
    if (argv[arg][0] != '+') only = argv[arg];
  }
  Random random(0x5EED0001);
  Bench bench(7, true, 24);
  Cases cases(bench, random);

  auto run = [&](const std::string& name, std::vector<JobSpec> jobs) {
    if (!only.empty() && name.find(only) == std::string::npos) return;
    report(name, bench.run(jobs, name));
  };

  // Small and large blocks, every redundancy version
  run("k40_rv0", {cases.make(40, 132, 0, rr::kHarqNone)});
  run("k48_rv1_store", {cases.make(48, 160, 1, rr::kHarqStore)});
  run("k56_rv2_combine", {cases.make(56, 180, 2, rr::kHarqCombine)});
  run("k64_rv3_store", {cases.make(64, 204, 3, rr::kHarqStore)});
  run("k1024_rv0to3", {cases.make(1024, 3084, 0, rr::kHarqCombine), cases.make(1024, 3084, 1, rr::kHarqStore),
                       cases.make(1024, 2000, 2, rr::kHarqNone), cases.make(1024, 3500, 3, rr::kHarqCombine)});
  run("k6120", {cases.make(6120, 18372, 0, rr::kHarqNone)});
  run("k6136", {cases.make(6136, 18420, 1, rr::kHarqStore)});
  run("k6144", {cases.make(6144, 18444, 2, rr::kHarqCombine)});

  // Heavy puncturing from rv 3 wraps the circular buffer
  run("rv3_puncture", {cases.make(6144, 6152, 3, rr::kHarqStore), cases.make(1024, 1032, 3, rr::kHarqCombine),
                       cases.make(40, 40, 3, rr::kHarqNone)});

  // Repetition beyond Kw, several passes
  run("repetition", {cases.make(40, 1000, 1, rr::kHarqCombine), cases.make(1024, 8000, 3, rr::kHarqStore),
                     cases.make(512, 4000, 0, rr::kHarqNone)});

  // Filler bits
  run("filler", {cases.make(1024, 3100, 0, rr::kHarqStore, 40), cases.make(6144, 18444, 1, rr::kHarqNone, 200),
                 cases.make(40, 140, 2, rr::kHarqCombine, 8), cases.make(2048, 6000, 3, rr::kHarqCombine, 1000)});

  // Short Ncb after a full one
  {
    int kw = rr::kw_of(1024);
    run("short_ncb_after_full", {cases.make(1024, 3100, 0, rr::kHarqStore), cases.make(1024, 3100, 1, rr::kHarqStore, 0, 1500),
                                 cases.make(1024, 1500, 2, rr::kHarqCombine, 16, 1024),
                                 cases.make(40, 300, 3, rr::kHarqStore, 0, 49), cases.make(1024, 2000, 0, rr::kHarqStore, 0, kw)});
  }

  // Combining at saturation
  {
    auto first = cases.make(1024, 5000, 0, rr::kHarqCombine);
    for (int i = 0; i < first.params.e; i++) bench.memory()[first.llr_addr + i] = (i % 3) ? 0x7F : 0x80;
    for (int n = 0; n < static_cast<int>(first.harq_in.size()); n++) {
      int8_t value = (n % 5 == 0) ? -128 : (n % 2 ? 120 : -120);
      first.harq_in[n] = value;
      bench.memory()[first.hin_addr + n] = static_cast<uint8_t>(value);
    }
    auto second = cases.make(6144, 20000, 2, rr::kHarqCombine);
    cases.fill_llr(second, 40);
    for (int n = 0; n < static_cast<int>(second.harq_in.size()); n++) {
      second.harq_in[n] = static_cast<int8_t>(n % 2 ? 127 : -127);
      bench.memory()[second.hin_addr + n] = static_cast<uint8_t>(second.harq_in[n]);
    }
    run("combine_saturation", {first, second});
  }

  // HARQ-in bytes of -128 are read as -127, both where an LLR is added and where none is
  {
    auto a = cases.make(1024, 2000, 0, rr::kHarqCombine);
    auto b = cases.make(40, 300, 2, rr::kHarqCombine, 8);
    for (auto* spec : {&a, &b}) {
      for (int n = 0; n < static_cast<int>(spec->harq_in.size()); n++) {
        int8_t value = (n % 3 == 0) ? -128 : spec->harq_in[n];
        spec->harq_in[n] = value;
        bench.memory()[spec->hin_addr + n] = static_cast<uint8_t>(value);
      }
    }
    for (int i = 0; i < b.params.e; i++) bench.memory()[b.llr_addr + i] = static_cast<uint8_t>(i % 7 - 3);
    run("harq_in_minus_128", {a, b});
  }

  // Chained HARQ: each job combines into the previous job's output in place
  {
    std::vector<JobSpec> chain;
    auto first = cases.make(2048, 6156, 0, rr::kHarqStore);
    chain.push_back(first);
    uint64_t buffer = first.hout_addr;
    for (int rv = 1; rv < 4; rv++) {
      auto next = cases.make(2048, 3000 + 1000 * rv, rv, rr::kHarqCombine);
      next.hin_addr = buffer;
      next.hout_addr = buffer;
      chain.push_back(next);
    }
    // Expected HARQ-in of each job is the reference output of the one before
    std::vector<int8_t> previous;
    for (size_t i = 0; i < chain.size(); i++) {
      std::vector<int8_t> llr(chain[i].params.e);
      for (int j = 0; j < chain[i].params.e; j++) llr[j] = static_cast<int8_t>(bench.memory()[chain[i].llr_addr + j]);
      if (i > 0) chain[i].harq_in = previous;
      previous = rr::recover(chain[i].params, llr, chain[i].harq_in).buffer;
    }
    run("harq_chain", chain);
  }

  // Software column permutation
  {
    auto a = cases.make(1024, 3084, 1, rr::kHarqCombine, 24);
    cases.random_permutation(a);
    auto b = cases.make(6144, 18444, 3, rr::kHarqStore);
    cases.random_permutation(b);
    auto c = cases.make(40, 200, 0, rr::kHarqNone, 16);
    cases.random_permutation(c);
    run("column_permutation", {a, b, c});
  }

  // DMA errors, each followed by a clean job
  {
    auto a = cases.make(1024, 3084, 0, rr::kHarqCombine);
    a.errors.llr_beat = 20;
    auto b = cases.make(1024, 3084, 1, rr::kHarqCombine);
    b.errors.hin_beat = 5;
    b.errors.resp = kRespDecErr;
    auto c = cases.make(2048, 6156, 2, rr::kHarqStore);
    c.errors.hout_request = 2;
    auto d = cases.make(1024, 3084, 3, rr::kHarqCombine);
    run("dma_errors", {a, cases.make(512, 1600, 0, rr::kHarqStore), b, c, d});
  }

  // A HARQ-out error on the last request of a repeating job, whose HARQ-out pass
  // outlasts its hand-over to the deinterleave
  {
    auto a = cases.make(6144, 40000, 1, rr::kHarqStore);
    const int hout_beats = (rr::kw_of(6144) + kBeatBytes - 1) / kBeatBytes;
    a.errors.hout_request = (hout_beats + 15) / 16 - 1;
    run("late_hout_error", {a, cases.make(1024, 3084, 0, rr::kHarqCombine)});
  }

  // HARQ-out held back until the job has moved on to its deinterleave, then its
  // first request fails
  {
    auto a = cases.make(40, 200, 0, rr::kHarqStore);
    a.errors.hout_request = 0;
    bench.hold_hout(4000);
    run("held_hout_error", {a, cases.make(48, 160, 1, rr::kHarqNone)});
    bench.hold_hout(0);
  }

  // The held case again on a job that streams its few HARQ-out beats from the combine
  // pass, so its first request goes out only after the hand-over
  {
    auto a = cases.make(40, 120, 0, rr::kHarqStore);
    a.errors.hout_request = 0;
    bench.hold_hout(4000);
    run("held_stream_hout_error", {a, cases.make(48, 160, 1, rr::kHarqNone)});
    bench.hold_hout(0);
  }

  // Aborts. Each names the number of aborted reports it must see, and the jobs around the
  // aborted ones must come out bit-exact.
  auto run_aborts = [&](const std::string& name, std::vector<JobSpec> jobs, int aborted, int partial) {
    if (!only.empty() && name.find(only) == std::string::npos) return;
    int before = bench.aborted_reports;
    int partial_before = bench.partial_reports;
    int failures = bench.run(jobs, name);
    if (bench.aborted_reports - before < aborted) {
      std::printf("  %s: %d aborted reports, expected %d\n", name.c_str(), bench.aborted_reports - before, aborted);
      failures++;
    }
    if (bench.partial_reports - partial_before < partial) {
      std::printf("  %s: %d partial reports, expected %d\n", name.c_str(), bench.partial_reports - partial_before,
                  partial);
      failures++;
    }
    report(name, failures);
  };

  // Accepted and not started, alone and behind a job that is deinterleaving
  {
    auto a = cases.make(1024, 3084, 0, rr::kHarqCombine);
    a.abort.after_cycles = 0;
    auto c = cases.make(2048, 6156, 1, rr::kHarqStore);
    c.abort.after_cycles = 0;
    run_aborts("abort_accepted", {a, cases.make(1024, 3084, 1, rr::kHarqCombine), cases.make(6144, 18444, 0, rr::kHarqStore),
                                  c, cases.make(512, 1600, 2, rr::kHarqCombine)},
               2, 0);
  }

  // In the combine pass, streaming HARQ-out or not, and in a HARQ-out pass of its own
  {
    auto a = cases.make(2048, 6156, 0, rr::kHarqCombine);
    a.abort.after_llr_beats = 40;
    auto b = cases.make(2048, 3000, 1, rr::kHarqStore);
    b.abort.after_hout_beats = 20;
    auto c = cases.make(1024, 8000, 2, rr::kHarqStore);
    c.abort.after_hout_beats = 30;
    auto d = cases.make(6144, 9000, 0, rr::kHarqNone);
    d.abort.after_llr_beats = 100;
    run_aborts("abort_combine", {a, cases.make(1024, 3084, 3, rr::kHarqCombine), b, cases.make(40, 132, 0, rr::kHarqStore),
                                 c, d, cases.make(6144, 18444, 2, rr::kHarqCombine)},
               4, 3);
  }

  // In the deinterleave, while the next job combines, and after the tail while HARQ-out
  // responses are still owed
  {
    auto a = cases.make(6144, 18444, 0, rr::kHarqCombine);
    a.abort.after_cb_cycles = 3;
    auto b = cases.make(6144, 40000, 1, rr::kHarqStore);
    b.abort.after_tail = true;
    run_aborts("abort_deinterleave", {a, cases.make(6144, 18444, 1, rr::kHarqCombine), b,
                                      cases.make(1024, 3084, 0, rr::kHarqCombine)},
               2, 0);
  }

  // Both jobs in flight: the back one in its deinterleave and the front one just accepted
  {
    auto a = cases.make(6144, 18444, 2, rr::kHarqStore);
    a.abort.after_cb_cycles = 5;
    auto b = cases.make(2048, 6156, 3, rr::kHarqCombine);
    b.abort.after_cycles = 0;
    run_aborts("abort_both", {a, b, cases.make(2048, 6156, 0, rr::kHarqCombine)}, 2, 0);
  }

  // Aborted while it is offered, so the level is already up when the job is taken
  {
    auto a = cases.make(1024, 3084, 2, rr::kHarqCombine);
    a.abort.offered = true;
    run_aborts("abort_offered", {cases.make(2048, 6156, 1, rr::kHarqStore), a, cases.make(1024, 3084, 0, rr::kHarqCombine)},
               1, 0);
  }

  // A DMA error before the abort is kept, and a HARQ-out error whose response comes after
  // it is not
  {
    auto a = cases.make(1024, 3084, 0, rr::kHarqCombine);
    a.errors.llr_beat = 5;
    a.abort.after_llr_beats = 12;
    auto b = cases.make(6144, 40000, 1, rr::kHarqStore);
    b.errors.hout_request = 2;
    b.abort.after_hout_beats = 40;
    int kept = bench.errors_kept;
    int dropped = bench.errors_dropped;
    run_aborts("abort_and_error", {a, cases.make(512, 1600, 0, rr::kHarqStore), b,
                                   cases.make(1024, 3084, 3, rr::kHarqCombine)},
               2, 1);
    if (only.empty() || std::string("abort_and_error").find(only) != std::string::npos) {
      int failures = (bench.errors_kept - kept < 1) + (bench.errors_dropped - dropped < 1);
      if (failures) std::printf("  abort_and_error: the error did not come once before and once after an abort\n");
      report("abort_and_error_order", failures);
    }
  }

  // Design review R15: an abort part way through HARQ-out of a job whose HARQ-in and
  // HARQ-out buffers are the same leaves a mix of old and new bytes, so the report must
  // flag the buffer as partial
  {
    auto a = cases.make(6144, 18444, 0, rr::kHarqCombine);
    a.hout_addr = a.hin_addr;
    a.abort.after_hout_beats = 300;
    auto b = cases.make(6144, 30000, 2, rr::kHarqCombine);
    b.hout_addr = b.hin_addr;
    b.abort.after_hout_beats = 300;
    run_aborts("abort_r15_partial", {a, b, cases.make(6144, 18444, 1, rr::kHarqCombine)}, 2, 2);
  }

  // A held HARQ-out stream aborted after the hand-over, so its first request goes out with
  // the job already in the back
  {
    auto a = cases.make(40, 120, 0, rr::kHarqStore);
    a.abort.after_tail = true;
    bench.hold_hout(4000);
    // The narrow bus has more HARQ-out beats than the walk may queue, so there the
    // requests go out before the hand-over and the stream can finish
    run_aborts("abort_held_stream", {a, cases.make(48, 160, 1, rr::kHarqNone)}, 1, kBeatBytes == 32 ? 1 : 0);
    bench.hold_hout(0);
  }

  // Random jobs, some aborted at a random point
  {
    std::vector<JobSpec> jobs;
    int planned = 0;
    for (int i = 0; i < 24; i++) {
      int k = 40 + 8 * random.below((6144 - 40) / 8 + 1);
      if (i % 4 == 0) k = 40 + 8 * random.below(40);
      int kw = rr::kw_of(k);
      int e = k + random.below(random.percent(20) ? 3 * kw : kw);
      auto job = cases.make(k, e, random.below(4), random.below(3));
      if (random.percent(40)) {
        planned++;
        switch (random.below(5)) {
          case 0: job.abort.after_cycles = random.below(400); break;
          case 1: job.abort.after_llr_beats = random.below((e + kBeatBytes - 1) / kBeatBytes); break;
          case 2: job.abort.after_hout_beats = random.below(kw / kBeatBytes + 1); break;
          case 3: job.abort.after_cb_cycles = random.below(8); break;
          default: job.abort.after_tail = true; break;
        }
      }
      jobs.push_back(job);
    }
    run_aborts("abort_random", jobs, planned / 2, 0);
  }

  // Random jobs
  {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 24; i++) {
      int k = 40 + 8 * random.below((6144 - 40) / 8 + 1);
      if (i % 4 == 0) k = 40 + 8 * random.below(40);
      int kw = rr::kw_of(k);
      int ncb = random.percent(50) ? kw : k + random.below(kw - k + 1);
      int e = k + random.below(random.percent(20) ? 3 * kw : kw);
      int harq = random.below(3);
      int filler = random.percent(30) ? random.below(std::min(k, 500)) : 0;
      auto job = cases.make(k, e, random.below(4), harq, filler, ncb);
      if (random.percent(30)) cases.random_permutation(job);
      jobs.push_back(job);
    }
    run("random_jobs", jobs);
  }

  // Cycle counts without backpressure
  if (only.empty() || only == "timing") {
    Bench quiet(11, false, 24);
    Cases timed(quiet, random);
    std::vector<JobSpec> jobs = {timed.make(6144, 18444, 0, rr::kHarqNone), timed.make(6120, 18372, 0, rr::kHarqNone),
                                 timed.make(4600, 13812, 0, rr::kHarqNone), timed.make(6144, 18444, 0, rr::kHarqCombine)};
    int failures = quiet.run(jobs, "timing");
    for (size_t i = 0; i < quiet.timings.size(); i++) {
      auto [k, first, deint, fill] = quiet.timings[i];
      std::printf("  K=%d harq=%d: start to first write %llu, deinterleave %llu, fill %llu cycles\n", k,
                  jobs[i].params.harq, static_cast<unsigned long long>(first),
                  static_cast<unsigned long long>(deint), static_cast<unsigned long long>(fill));
    }
    if (quiet.timings.size() == 4) {
      double base = static_cast<double>(std::get<3>(quiet.timings[0]));
      for (int i = 1; i < 3; i++) {
        double ratio = std::get<3>(quiet.timings[i]) / base;
        std::printf("  fill ratio K=%d to K=6144: %.3f\n", std::get<0>(quiet.timings[i]), ratio);
        if (ratio > 1.4) failures++;
      }
    } else {
      failures++;
    }
    report("timing", failures);
  }

  // Back-to-back K=6144 combine jobs behind the top-level memory, a measurement that never fails
  if (only.empty() || only == "throughput") {
    Bench loaded(13, true, 100, true);
    Cases timed(loaded, random);
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 10; i++) jobs.push_back(timed.make(6144, 18444, i % 4, rr::kHarqCombine));
    int failures = loaded.run(jobs, "throughput");
    const auto& done = loaded.done_cycles;
    if (done.size() == jobs.size()) {
      double interval = static_cast<double>(done.back() - done.front()) / (done.size() - 1);
      std::printf("  K=6144 harq=combine back to back, 100-cycle memory with 25%% stalls: %.0f cycles per job\n",
                  interval);
    }
    report("throughput", failures);
  }

  // Duo-binary jobs. They come last and draw from their own generator, so the LTE cases
  // above see the same stimulus as before the mode existed.
  Random db_random(0x5EED0DB1);
  Cases db(bench, db_random);
  struct Rate {
    const char* name;
    int y_pattern, y_period, w_pattern, w_period;
  };
  const std::array<Rate, 7> rates = {{{"1_3", 1, 1, 1, 1},
                                      {"2_5", 1, 1, 1, 2},
                                      {"1_2", 1, 1, 0, 1},
                                      {"2_3", 1, 2, 0, 1},
                                      {"3_4", 1, 3, 0, 1},
                                      {"4_5", 1, 4, 0, 1},
                                      {"6_7", 1, 6, 0, 1}}};
  auto db_rate = [&](int n, const Rate& rate) {
    return db.make_db(n, rate.y_pattern, rate.y_period, rate.w_pattern, rate.w_period);
  };
  auto db_random_n = [&]() {
    int n;
    do {
      n = 4 * (6 + db_random.below(595));
    } while (n % 7 == 0);
    return n;
  };
  auto db_random_job = [&](int n) {
    int y_period = 1 + db_random.below(16);
    int w_period = 1 + db_random.below(16);
    return db.make_db(n, db_random.below(1 << y_period), y_period, db_random.below(1 << w_period), w_period);
  };

  // Sizes from the smallest to the deepest of either build, at rate 1/3
  for (int n : {24, 36, 48, 212, 752, 864, 2368, 2384, 2400}) {
    run("db_n" + std::to_string(n), {db_rate(n, rates[0])});
  }

  // Every standard rate, each on a few sizes back to back
  for (const Rate& rate : rates) {
    run(std::string("db_rate_") + rate.name,
        {db_rate(24, rate), db_rate(752, rate), db_rate(212, rate), db_rate(2400, rate), db_rate(100, rate)});
  }

  // Edge patterns: nothing kept, one couple of sixteen, everything kept with a long period
  run("db_patterns_edge", {db.make_db(752, 0, 1, 0, 1), db.make_db(2400, 0x8000, 16, 0x0001, 16),
                           db.make_db(24, 0xFFFF, 16, 0x7FFF, 15), db.make_db(212, 0, 16, 0x5555, 16),
                           db.make_db(864, 0x0002, 2, 0, 7)});

  // Random patterns and sizes
  {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 16; i++) jobs.push_back(db_random_job(db_random_n()));
    run("db_random_patterns", jobs);
  }

  // LLRs beyond the channel width saturate to -31..31
  {
    auto a = db_rate(752, rates[0]);
    for (int i = 0; i < a.params.e; i++) {
      const int values[] = {-128, 127, -32, 32, -31, 31, 0, -1};
      bench.memory()[a.llr_addr + i] = static_cast<uint8_t>(values[i % 8]);
    }
    run("db_saturation", {a, db_rate(2400, rates[1])});
  }

  // Duo-binary and LTE jobs mixed, so each code follows the other through both stages
  run("db_mixed", {db_rate(752, rates[0]), db.make(6144, 18444, 0, rr::kHarqCombine), db_rate(2400, rates[2]),
                   db.make(40, 132, 1, rr::kHarqStore), db_random_job(212), db_random_job(2368),
                   db.make(1024, 3084, 2, rr::kHarqNone), db_rate(24, rates[6])});

  // A read error on the LLR stream, SLVERR and DECERR, each followed by a clean job
  {
    auto a = db_rate(2400, rates[0]);
    a.errors.llr_beat = 30;
    auto b = db_rate(752, rates[3]);
    b.errors.llr_beat = 0;
    b.errors.resp = kRespDecErr;
    auto c = db_rate(24, rates[0]);
    c.errors.llr_beat = (c.params.e + kBeatBytes - 1) / kBeatBytes - 1;
    run("db_dma_errors", {a, db_rate(752, rates[1]), b, db.make(1024, 3084, 0, rr::kHarqCombine), c,
                          db_rate(864, rates[2])});
  }

  // Aborts before the stream, during it, in the deinterleave and while offered
  {
    auto a = db_rate(2400, rates[0]);
    a.abort.after_cycles = 0;
    auto b = db_rate(2400, rates[1]);
    b.abort.after_llr_beats = 50;
    auto c = db_rate(2368, rates[0]);
    c.abort.after_cb_cycles = 4;
    auto d = db_rate(752, rates[2]);
    d.abort.offered = true;
    run_aborts("db_aborts", {a, db_rate(752, rates[0]), b, c, db.make(6144, 18444, 1, rr::kHarqCombine), d,
                             db_rate(2400, rates[4])},
               4, 0);
  }

  // Random duo-binary and LTE jobs, some aborted
  {
    std::vector<JobSpec> jobs;
    int planned = 0;
    for (int i = 0; i < 20; i++) {
      JobSpec job;
      if (db_random.percent(70)) {
        job = db_random_job(db_random_n());
      } else {
        int k = 40 + 8 * db_random.below((6144 - 40) / 8 + 1);
        job = db.make(k, k + db_random.below(rr::kw_of(k)), db_random.below(4), db_random.below(3));
      }
      if (db_random.percent(25)) {
        planned++;
        switch (db_random.below(3)) {
          case 0: job.abort.after_cycles = db_random.below(300); break;
          case 1: job.abort.after_llr_beats = db_random.below((job.params.e + kBeatBytes - 1) / kBeatBytes); break;
          default: job.abort.after_cb_cycles = db_random.below(8); break;
        }
      }
      jobs.push_back(job);
    }
    run_aborts("db_random_aborts", jobs, planned / 2, 0);
  }

  // Packed blocks on groups below the whole array. These draw from their own generator too.
  Random pack_random(0x5EED0A11);
  Cases pack(bench, pack_random);
  const int segment = kSiso / rr::pack_segments(kSiso);
  auto in_group = [](JobSpec spec, int group) {
    spec.group = group;
    return spec;
  };

  // Sizes around the group limits, each in the group the context unit would choose
  run("pack_lte", {pack.make(128, 396, 0, rr::kHarqNone), pack.make(256, 780, 1, rr::kHarqStore),
                   pack.make(64, 204, 2, rr::kHarqCombine), pack.make(40, 132, 3, rr::kHarqNone),
                   pack.make(96, 300, 0, rr::kHarqStore, 16), pack.make(1544, 4644, 1, rr::kHarqCombine),
                   pack.make(512, 1500, 2, rr::kHarqNone), pack.make(200, 1000, 3, rr::kHarqCombine, 8)});

  // Every group size a block fits, smallest to whole array
  {
    std::vector<JobSpec> jobs;
    for (int k : {40, 64, 128, 256}) {
      for (int group = segment; group <= kSiso; group *= 2) {
        if (group >= rr::lanes_for(k, kSiso)) jobs.push_back(in_group(pack.make(k, 3 * k + 12, k % 4, k % 3), group));
      }
    }
    run("pack_every_group", jobs);
  }

  // Duo-binary blocks of 24 to 64 couples, and a few more
  {
    std::vector<JobSpec> jobs;
    for (int n : {24, 32, 36, 40, 44, 48, 52, 64}) {
      const Rate& rate = rates[n % rates.size()];
      jobs.push_back(pack.make_db(n, rate.y_pattern, rate.y_period, rate.w_pattern, rate.w_period));
    }
    jobs.push_back(pack.make_db(100, 1, 1, 1, 1));
    jobs.push_back(pack.make_db(212, 1, 2, 0, 1));
    for (int group = segment; group <= kSiso; group *= 2) jobs.push_back(in_group(pack.make_db(64, 1, 1, 1, 1), group));
    run("pack_db", jobs);
  }

  // Whole-array and packed blocks of both codes in turn, so each layout follows the other
  run("pack_mixed", {pack.make(6144, 18444, 0, rr::kHarqCombine), pack.make(128, 396, 1, rr::kHarqNone),
                     pack.make_db(2400, 1, 1, 1, 1), pack.make_db(48, 1, 1, 0, 1), pack.make(64, 204, 2, rr::kHarqStore),
                     pack.make(1024, 3084, 3, rr::kHarqNone), pack.make_db(32, 1, 3, 0, 1),
                     pack.make(128, 396, 0, rr::kHarqCombine), pack.make_db(752, 1, 1, 1, 1)});

  // Random small blocks in any group they fit
  {
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 24; i++) {
      JobSpec job;
      int p;
      if (pack_random.percent(35)) {
        int n;
        do {
          n = 4 * (6 + pack_random.below(60));
        } while (n % 7 == 0);
        int y_period = 1 + pack_random.below(16);
        int w_period = 1 + pack_random.below(16);
        job = pack.make_db(n, pack_random.below(1 << y_period), y_period, pack_random.below(1 << w_period), w_period);
        p = static_cast<int>(mct::db_lane_geometry(n, kSiso).p);
      } else {
        int k = 40 + 8 * pack_random.below(200);
        int kw = rr::kw_of(k);
        int filler = pack_random.percent(30) ? pack_random.below(std::min(k, 200)) : 0;
        job = pack.make(k, k + pack_random.below(kw), pack_random.below(4), pack_random.below(3), filler);
        p = rr::lanes_for(k, kSiso);
      }
      std::vector<int> groups;
      for (int group = segment; group <= kSiso; group *= 2) {
        if (group >= p) groups.push_back(group);
      }
      if (pack_random.percent(70)) job.group = groups[pack_random.below(static_cast<int>(groups.size()))];
      jobs.push_back(job);
    }
    run("pack_random", jobs);
  }

  // A stream of the smallest packed blocks behind the top-level memory, measured once the
  // stream has settled. Four K = 128 groups of the large build need a block every 140 cycles,
  // and the small build's packing target of 0.18 bits a clock needs a K = 64 block every 355.
  if (only.empty() || only == "pack_stream") {
    const int k = kSiso >= 16 ? 128 : 64;
    const double limit = kSiso >= 16 ? 140.0 : 64 / 0.18;
    Random stream_random(0x5EED0A12);
    Bench loaded(19, true, 100, true);
    Cases timed(loaded, stream_random);
    std::vector<JobSpec> jobs;
    for (int i = 0; i < 40; i++) jobs.push_back(timed.make(k, 3 * k + 12, 0, rr::kHarqNone));
    int failures = loaded.run(jobs, "pack_stream");
    const auto& done = loaded.done_cycles;
    const size_t settled = 8;
    if (done.size() == jobs.size()) {
      double interval = static_cast<double>(done.back() - done[settled]) / (done.size() - 1 - settled);
      std::printf("  K=%d E=%d harq=none stream, 100-cycle memory with 25%% stalls: %.1f cycles per job "
                  "(%.2f bits a clock), limit %.1f\n",
                  k, 3 * k + 12, interval, k / interval, limit);
      if (interval > limit) failures++;
    } else {
      failures++;
    }
    report("pack_stream", failures);
  }

  // Back-to-back duo-binary jobs behind the top-level memory. Each must take no longer than
  // three iterations of the array at its half-iteration target of M + L + 14 cycles.
  if (only.empty() || only == "db_throughput") {
    int failures = 0;
    for (const Rate& rate : {rates[0], rates[2], rates[6]}) {
      for (int n : {2400, 752, 212}) {
        Bench loaded(17, true, 100, true);
        Cases timed(loaded, db_random);
        std::vector<JobSpec> jobs;
        for (int i = 0; i < 8; i++) jobs.push_back(timed.make_db(n, rate.y_pattern, rate.y_period, rate.w_pattern,
                                                                 rate.w_period));
        failures += loaded.run(jobs, "db_throughput");
        const auto& done = loaded.done_cycles;
        if (done.size() != jobs.size()) continue;
        double interval = static_cast<double>(done.back() - done.front()) / (done.size() - 1);
        const mct::LaneGeometry geometry = mct::db_lane_geometry(n, kSiso);
        int half = geometry.m + geometry.last_window_steps + 14;
        std::printf("  N=%d rate %s, P=%u: %.0f cycles per job, half-iteration %d cycles\n", n, rate.name, geometry.p,
                    interval, half);
        if (interval > 6 * half) {
          std::printf("  N=%d rate %s: slower than three iterations of the array\n", n, rate.name);
          failures++;
        }
      }
    }
    report("db_throughput", failures);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
