// Verilator testbench of mct_desc_ctx against ctx_reference.h and, for duo-binary
// descriptors, the reference model
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <limits>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vmct_desc_ctx.h"
#include "ctx_reference.h"
#include "mct_model.h"
#include "verilated.h"

#if !defined(NUM_SISO)
#error "NUM_SISO, NUM_QUEUES and AXI_DATA_W come from the build parameters"
#endif

namespace {

constexpr unsigned kSiso = NUM_SISO;
constexpr unsigned kQueues = NUM_QUEUES;
constexpr unsigned kDataW = AXI_DATA_W;
constexpr unsigned kBeats = 512 / kDataW;
constexpr unsigned kJobSlots = 8;
constexpr uint32_t kPoly1 = 0x864CFB, kPoly2 = 0x800063;

// Code block pool of the build: two of the largest regions plus an eighth of one
unsigned pool_words() {
  static unsigned words = 0;
  if (words == 0) {
    unsigned most = 0;
    for (unsigned k = 40; k <= 6144; k += 8) most = std::max(most, ctx_ref::derive(kSiso, k, 1, 0, 0, 0).cb_words);
    words = 2 * most + most / 8;
  }
  return words;
}

// Bit access on Verilator ports of any width
uint64_t get_bits(uint64_t value, unsigned lsb, unsigned width) {
  return (value >> lsb) & (width >= 64 ? ~0ull : (1ull << width) - 1);
}
template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, unsigned lsb, unsigned width) {
  uint64_t result = 0;
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    if ((value[bit / 32] >> (bit % 32)) & 1) result |= 1ull << i;
  }
  return result;
}
template <typename T>
void set_bits(T& target, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = (width >= 64 ? ~0ull : (1ull << width) - 1) << lsb;
  target = static_cast<T>((static_cast<uint64_t>(target) & ~mask) | ((value << lsb) & mask));
}
template <std::size_t N>
void set_bits(VlWide<N>& target, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      target[bit / 32] |= mask;
    else
      target[bit / 32] &= ~mask;
  }
}

// Field positions of a packed struct, declared from the most significant field down
// Cycles with jobs outstanding and no completion before a test counts as hung
constexpr uint64_t kHangCycles = 100000;

// Thrown by the cycle watchdog to end a hung test
struct Hang : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char*, unsigned>> fields) {
    unsigned total = 0;
    for (const auto& field : fields) total += field.second;
    unsigned top = total;
    for (const auto& field : fields) {
      top -= field.second;
      lsb_[field.first] = top;
    }
    width_ = total;
  }
  unsigned lsb(const std::string& name) const { return lsb_.at(name); }
  unsigned width() const { return width_; }

 private:
  std::map<std::string, unsigned> lsb_;
  unsigned width_ = 0;
};

const Layout kDecCfg({{"code", 1}, {"arp_lane_q0", 64}, {"arp_increment_q", 16},
                      {"arp_increment_r", 48}, {"skip", 1}, {"slot", 3}, {"k", 13}, {"p", 5}, {"group_log", 2}, {"m", 13}, {"windows", 8},
                      {"last_window_r4", 5}, {"f1", 13}, {"f2", 13}, {"lane_q0", 64},
                      {"lane_c", 64}, {"delta_q0", 4}, {"delta_r0", 13}, {"second_q", 4},
                      {"second_r", 13}, {"algo", 1}, {"scale", 5}, {"it_min", 4},
                      {"it_max", 4}, {"stop", 2}, {"crc", 2}, {"crc_poly", 24},
                      {"cb_base", 11}, {"out_addr", 40}});
const Layout kRrResult({{"slot", 3}, {"aborted", 1}, {"dma_error", 1}, {"dma_reason", 8},
                        {"harq_partial", 1}});
const Layout kDecResult({{"slot", 3}, {"aborted", 1}, {"iterations", 4}, {"crc_checked", 1},
                         {"crc_pass", 1}, {"dma_error", 1}, {"dma_reason", 8}});
const Layout kEncJob({{"code", 1}, {"arp_lane_q0", 64}, {"arp_increment_q", 16},
                      {"arp_increment_r", 48}, {"n_mod7", 3}, {"y_pattern", 16},
                      {"w_pattern", 16}, {"y_period", 4}, {"w_period", 4}, {"y_kept", 12},
                      {"slot", 1}, {"k", 13}, {"filler", 13}, {"f1", 13}, {"f2", 13},
                      {"e", 20}, {"rv", 2}, {"ncb", 15}, {"colperm", 160}, {"in_addr", 40},
                      {"out_addr", 40}});
const Layout kEncResult({{"slot", 1}, {"aborted", 1}, {"dma_error", 1}, {"dma_reason", 8}});
const Layout kRrJob({{"code", 1}, {"y_pattern", 16}, {"w_pattern", 16}, {"y_period", 4},
                     {"w_period", 4}, {"y_kept", 12}, {"slot", 3}, {"k", 13}, {"filler", 13}, {"e", 20}, {"rv", 2},
                     {"rows", 8}, {"ncb", 15}, {"k0", 15}, {"harq", 2}, {"colperm", 160},
                     {"p", 5}, {"group_log", 2}, {"m", 13}, {"cb_base", 11}, {"llr_addr", 40},
                     {"harq_in_addr", 40}, {"harq_out_addr", 40}});

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

enum JobClass { kDecodeJob, kEncodeJob, kErrorHead, kFlushedHead };

// Expected values of a duo-binary job, every one from the reference model
struct DbExpected {
  mct::Job job;
  mct::LaneGeometry geometry;
  unsigned increment[4] = {}, increment_q[4] = {}, increment_r[4] = {};
  unsigned lane_q0[16] = {};
  unsigned y_kept = 0, n_mod7 = 0, region_words = 0;
  bool seed_form = true;  // every lane starts at remainder 1, as the address unit assumes
};

mct::DescriptorWords model_words(const ctx_ref::Words& words) {
  mct::DescriptorWords model{};
  std::copy(words.begin(), words.end(), model.begin());
  return model;
}

bool code_bit(const ctx_ref::Descriptor& desc) { return (desc.pack()[0] >> 13) & 1; }

DbExpected db_expected(const ctx_ref::Descriptor& desc) {
  DbExpected expected;
  expected.job = mct::unpack_descriptor(model_words(desc.pack()));
  const unsigned n = expected.job.k;
  expected.geometry = mct::db_lane_geometry(n, kSiso);
  const unsigned p = expected.geometry.p, m = expected.geometry.m;
  const mct::ArpParams params = mct::arp_params(expected.job);
  for (unsigned c = 0; c < 4; c++) {
    expected.increment[c] = (mct::arp(params, c + 1) + n - mct::arp(params, c)) % n;
    expected.increment_q[c] = expected.increment[c] / m;
    expected.increment_r[c] = expected.increment[c] % m;
  }
  for (unsigned lane = 0; lane < p; lane++) {
    const unsigned start = mct::arp(params, lane * m);
    expected.lane_q0[lane] = start / m;
    expected.seed_form = expected.seed_form && start % m == 1;
  }
  const mct::Puncturing punct = mct::puncturing(expected.job);
  for (unsigned j = 0; j < n; j++) expected.y_kept += punct.keeps_y(j);
  expected.n_mod7 = n % 7;
  expected.region_words =
      ctx_ref::group_of(kSiso, p, m, expected.geometry.windows, 2 * m).region_words;
  return expected;
}

struct Job {
  unsigned queue = 0, sq_index = 0;
  ctx_ref::Descriptor desc;
  bool db = false;  // validated and run as a duo-binary job
  bool fetch_error = false;
  unsigned reason = 0;
  JobClass cls = kErrorHead;
  // Filled when the job is accepted and as it moves on
  uint32_t poly = 0;
  std::array<unsigned, 32> colperm{};
  unsigned cb_base = 0, slot = 0;
  uint64_t accept_cycle = kNever, abort_cycle = kNever, take_cycle = kNever;
  uint64_t commit_cycle = kNever;
  bool asked = false;  // asked for a region, or offered to the encoder
  bool rr_error = false, dec_error = false, harq_partial = false;
  bool rr_aborted = false, dec_aborted = false, enc_aborted = false, enc_error = false;
  unsigned rr_reason = 0, dec_reason = 0, enc_reason = 0, iterations = 0;
  bool crc_pass = false, crc_checked = false;
};
using JobPtr = std::shared_ptr<Job>;

// Where an aborted job was when its abort arrived
enum AbortStage {
  kStageWaiting,
  kStageRr,
  kStageShadow,
  kStageDecoder,
  kStageRetiring,
  kStageEncode,
  kStages
};
const char* const kStageNames[kStages] = {"waiting", "rate recovery", "shadow",
                                          "active",  "retiring",      "encode"};

struct Stats {
  int passed = 0, failed = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    assertion_errors_ = Verilated::threadContextp()->errorCount();
    dut_ = std::make_unique<Vmct_desc_ctx>();
    colperm_ = lte_colperm();
    poly1_ = kPoly1;
    poly2_ = kPoly2;
  }

  // Test knobs
  int print_limit = 20;
  int dma_ready_percent = 80;
  int rr_ready_percent = 60;
  int alloc_ready_percent = 80;
  int cpl_ready_percent = 70;
  int commit_percent = 50;
  int enc_ready_percent = 60;
  unsigned rr_latency = 40, dec_latency = 60, enc_latency = 40;
  unsigned accept_block = 0;  // queues the queue manager does not accept from
  bool dec_hold = false;      // decoder keeps its results back
  unsigned dec_blocks = 2;    // blocks the decoder holds at once, retiring ones included
  bool dec_any_order = false; // any block whose time has come may report first
  bool enc_hold = false;      // encoder takes no job
  bool change_tables = false;

  void reset() {
    dut_->rst_n = 0;
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    for (unsigned q = 0; q < kQueues; q++) {
      set_bits(dut_->regs_ctx_sq_base, 40 * q, 40, ring_base(q));
      set_bits(dut_->regs_ctx_sq_size_log2, 4 * q, 4, ring_log2_[q]);
      set_bits(dut_->regs_ctx_sq_tail, 13 * q, 13, 0);
    }
    dut_->regs_ctx_enable = (1u << kQueues) - 1;
    dut_->regs_ctx_sq_clear = 0;
    dut_->regs_ctx_abort = 0;
    dut_->regs_ctx_flush = 0;
    dut_->regs_ctx_accept_flush = 0;
    drive_tables();
  }

  void set_ring_log2(unsigned q, unsigned log2) {
    ring_log2_[q] = log2;
    set_bits(dut_->regs_ctx_sq_size_log2, 4 * q, 4, log2);
  }

  // Writes a descriptor into the ring of queue q and rings the doorbell
  bool submit(unsigned q, const ctx_ref::Descriptor& desc, bool fetch_error = false) {
    const unsigned size = 1u << ring_log2_[q];
    const unsigned used = (tail_[q] - head_seen_[q]) & (2 * size - 1);
    if (used >= size) return false;
    auto job = std::make_shared<Job>();
    job->queue = q;
    job->sq_index = tail_[q] & (size - 1);
    job->desc = desc;
    job->fetch_error = fetch_error;
    const auto words = desc.pack();
    job->db = code_bit(desc);
    if (fetch_error) {
      job->reason = 0;
    } else if (code_bit(desc)) {
      job->reason = mct::validate_descriptor(model_words(words), true);
    } else {
      job->reason = ctx_ref::validate(words);
    }
    job->cls = fetch_error || job->reason ? kErrorHead : desc.op == 1 ? kEncodeJob : kDecodeJob;
    const uint64_t addr = ring_base(q) + 64ull * job->sq_index;
    memory_[addr] = words;
    if (fetch_error)
      error_addr_.insert(addr);
    else
      error_addr_.erase(addr);
    submitted_[q].push_back(job);
    tail_[q] = (tail_[q] + 1) & (2 * size - 1);
    set_bits(dut_->regs_ctx_sq_tail, 13 * q, 13, tail_[q]);
    return true;
  }

  // Abort pulse for queue q in the next cycle
  void abort(unsigned q) { abort_next_ |= 1u << q; }

  // Flush of queue q: abort, then flush acceptances for every descriptor in the ring
  void start_flush(unsigned q) {
    abort(q);
    flushing_ |= 1u << q;
  }
  void end_flush(unsigned q) { flushing_ &= ~(1u << q); }
  bool queue_drained(unsigned q) const { return submitted_[q].empty() && accepted_[q].empty(); }

  unsigned outstanding() const {
    unsigned total = 0;
    for (unsigned q = 0; q < kQueues; q++) total += submitted_[q].size() + accepted_[q].size();
    return total;
  }
  unsigned outstanding(unsigned q) const { return submitted_[q].size() + accepted_[q].size(); }
  unsigned completed(unsigned q) const { return completed_per_queue_[q]; }
  bool head_valid(unsigned q) const { return get_bits(dut_->ctx_regs_head_valid, q, 1); }
  unsigned abort_stage_count(AbortStage stage) const { return stage_count_[stage]; }
  unsigned early_stops() const { return early_stops_; }
  unsigned full_runs() const { return full_runs_; }
  unsigned status_count(unsigned status) const { return status_count_[status & 7]; }
  unsigned db_decode_ok() const { return db_decode_ok_; }
  unsigned region_checks() const { return region_checks_; }
  unsigned group_checks() const { return group_checks_; }

  // Runs until every submitted job completed or the watchdog fires
  bool run_until_drained(uint64_t limit) {
    uint64_t start = cycle_;
    while (outstanding() && cycle_ - start < limit) step();
    for (int i = 0; i < 20; i++) step();
    if (outstanding()) fail("watchdog: " + std::to_string(outstanding()) + " jobs left");
    // Aborted jobs can complete before the decoder has released them
    for (int i = 0; i < 2000 && !dut_->ctx_regs_idle; i++) step();
    if (!dut_->ctx_regs_idle) fail("idle low 2000 cycles after the last completion");
    return outstanding() == 0;
  }

  // Runs until the condition holds, failing with the message after the limit
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    const uint64_t start = cycle_;
    while (!done()) {
      if (cycle_ - start >= limit) {
        fail("timeout: " + what);
        return false;
      }
      step();
    }
    return true;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    observe();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
    const int errors = Verilated::threadContextp()->errorCount();
    if (errors != assertion_errors_) {
      fail("assertion failed");
      assertion_errors_ = errors;
    }
    if (completed_ != progress_count_ || outstanding() == 0) {
      progress_count_ = completed_;
      progress_cycle_ = cycle_;
    } else if (cycle_ - progress_cycle_ > kHangCycles) {
      fail("watchdog: no completion for " + std::to_string(kHangCycles) + " cycles with " +
           std::to_string(outstanding()) + " jobs outstanding");
      throw Hang("hang");
    }
  }

  void fail(const std::string& message) {
    if (failures_ < print_limit)
      std::printf("  cycle %llu: %s\n", (unsigned long long)cycle_, message.c_str());
    failures_++;
  }
  int failures() const { return failures_; }
  unsigned completed() const { return completed_; }
  uint64_t cycle() const { return cycle_; }

  std::function<void(Job&)> on_rr_job;   // decide rr errors for a job
  std::function<void(Job&)> on_dec_job;  // decide the decoder report for a job
  std::function<void(Job&)> on_enc_job;  // decide encoder errors for a job

 private:
  static std::array<unsigned, 32> lte_colperm() {
    return {0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
            1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31};
  }
  static uint64_t ring_base(unsigned q) { return 0x10000000ull + 0x100000ull * q; }

  void drive_tables() {
    set_bits(dut_->regs_ctx_crc_poly1, 0, 24, poly1_);
    set_bits(dut_->regs_ctx_crc_poly2, 0, 24, poly2_);
    for (unsigned c = 0; c < 32; c++) set_bits(dut_->regs_ctx_colperm, 5 * c, 5, colperm_[c]);
  }

  void drive() {
    // Live tables move now and then
    if (change_tables && rng_() % 50 == 0) {
      poly1_ = rng_() & 0xFFFFFF;
      poly2_ = rng_() & 0xFFFFFF;
      for (unsigned c = 0; c < 32; c++) colperm_[c] = rng_() % 32;
      drive_tables();
    }

    // Abort pulses and flush levels
    dut_->regs_ctx_abort = abort_next_;
    abort_next_ = 0;
    flush_before_ = dut_->regs_ctx_flush;
    dut_->regs_ctx_flush = flushing_;

    // Queue manager: a flush acceptance, or one eligible head, round-robin
    dut_->regs_ctx_accept_valid = 0;
    dut_->regs_ctx_accept_flush = 0;
    for (unsigned offset = 0; offset < kQueues; offset++) {
      const unsigned q = (rr_queue_ + offset) % kQueues;
      const unsigned bit = 1u << q;
      if (flushing_ & bit) {
        if (!(flush_before_ & bit) || get_bits(dut_->ctx_regs_fetch_busy, q, 1)) continue;
        if (submitted_[q].empty() || rng_() % 3 == 0) continue;
        dut_->regs_ctx_accept_valid = 1;
        dut_->regs_ctx_accept_flush = 1;
      } else {
        if ((accept_block & bit) || !get_bits(dut_->ctx_regs_head_valid, q, 1)) continue;
        const unsigned cls = get_bits(dut_->ctx_regs_head_class, 2 * q, 2);
        if (cls == 0 && !dut_->ctx_regs_room_decode) continue;
        if (cls == 1 && !dut_->ctx_regs_room_encode) continue;
        if (rng_() % 4 == 0) continue;
        dut_->regs_ctx_accept_valid = 1;
      }
      dut_->regs_ctx_accept_queue = q;
      rr_queue_ = (q + 1) % kQueues;
      break;
    }

    // Descriptor DMA client
    dut_->dma_ctx_desc_req_ready = percent(dma_ready_percent);
    dut_->dma_ctx_desc_valid = 0;
    if (!beats_.empty() && beats_.front().due <= cycle_) {
      const Beat& beat = beats_.front();
      dut_->dma_ctx_desc_valid = 1;
      for (unsigned i = 0; i < kDataW / 32; i++) {
        set_bits(dut_->dma_ctx_desc_data, 32 * i, 32, beat.words[i]);
      }
      dut_->dma_ctx_desc_last = beat.last;
      dut_->dma_ctx_desc_resp = beat.resp;
    }

    // Region allocation and rate recovery, one job at a time
    dut_->cb_ctx_alloc_ready = percent(alloc_ready_percent);
    dut_->cb_ctx_alloc_base = cb_next_;
    dut_->rr_ctx_job_ready = percent(rr_ready_percent);
    dut_->rr_ctx_done_valid = 0;
    if (!rr_busy_.empty()) {
      Job& job = *rr_busy_.front().job;
      // Rate recovery stops an aborted job at its next burst boundary
      if (get_bits(dut_->ctx_rr_abort, job.slot, 1) && !job.rr_aborted) {
        job.rr_aborted = true;
        if (job.abort_cycle >= job.take_cycle) job.harq_partial = job.desc.harq && rng_() % 2;
        rr_busy_.front().due = std::min(rr_busy_.front().due, cycle_ + 1 + rng_() % 4);
      }
      if (rr_busy_.front().due <= cycle_) {
        dut_->rr_ctx_done_valid = 1;
        uint32_t done = 0;
        set_bits(done, kRrResult.lsb("slot"), 3, job.slot);
        set_bits(done, kRrResult.lsb("aborted"), 1, job.rr_aborted);
        set_bits(done, kRrResult.lsb("dma_error"), 1, job.rr_error);
        set_bits(done, kRrResult.lsb("dma_reason"), 8, job.rr_reason);
        set_bits(done, kRrResult.lsb("harq_partial"), 1, job.harq_partial);
        dut_->rr_ctx_done = done;
      }
    }

    // Decoder: the front block retires, the one behind it is active
    dut_->dec_ctx_commit = 0;
    if (dut_->ctx_dec_cfg_valid && dec_busy_.size() < dec_blocks && percent(commit_percent)) {
      dut_->dec_ctx_commit = 1;
    }
    for (auto& busy : dec_busy_) {
      Job& job = *busy.job;
      // An abort in the last cycles of a block finds it retiring, and it completes normally
      const bool retiring = busy.due <= cycle_ + kRetireCycles;
      if (get_bits(dut_->ctx_dec_abort, job.slot, 1) && !job.dec_aborted && !retiring) {
        job.dec_aborted = true;
        job.iterations = 0;
        job.crc_pass = job.crc_checked = false;
        job.dec_error = false;
        busy.due = cycle_ + 1 + rng_() % 4;
      }
    }
    for (size_t i = 1; i < dec_busy_.size() && !dec_any_order; i++) {
      dec_busy_[i].due = std::max(dec_busy_[i].due, dec_busy_[i - 1].due);
    }
    dut_->dec_ctx_result_valid = 0;
    dec_report_ = 0;
    if (dec_any_order) {
      std::vector<size_t> ready;
      for (size_t i = 0; i < dec_busy_.size(); i++) {
        if (dec_busy_[i].due <= cycle_) ready.push_back(i);
      }
      if (!ready.empty()) dec_report_ = ready[rng_() % ready.size()];
    }
    if (!dec_hold && !dec_busy_.empty() && dec_busy_[dec_report_].due <= cycle_) {
      const Job& job = *dec_busy_[dec_report_].job;
      dut_->dec_ctx_result_valid = 1;
      uint32_t result = 0;
      set_bits(result, kDecResult.lsb("slot"), 3, job.slot);
      set_bits(result, kDecResult.lsb("aborted"), 1, job.dec_aborted);
      set_bits(result, kDecResult.lsb("iterations"), 4, job.iterations);
      set_bits(result, kDecResult.lsb("crc_checked"), 1, job.crc_checked);
      set_bits(result, kDecResult.lsb("crc_pass"), 1, job.crc_pass);
      set_bits(result, kDecResult.lsb("dma_error"), 1, job.dec_error);
      set_bits(result, kDecResult.lsb("dma_reason"), 8, job.dec_reason);
      dut_->dec_ctx_result = result;
    }

    // Encoder, one job at a time
    dut_->enc_ctx_job_ready = !enc_hold && enc_busy_.empty() && percent(enc_ready_percent);
    dut_->enc_ctx_done_valid = 0;
    if (!enc_busy_.empty()) {
      Job& job = *enc_busy_.front().job;
      if (get_bits(dut_->ctx_enc_abort, job.slot, 1) && !job.enc_aborted &&
          enc_busy_.front().due > cycle_ + kRetireCycles) {
        job.enc_aborted = true;
        job.enc_error = false;
        enc_busy_.front().due = cycle_ + 1 + rng_() % 4;
      }
      if (enc_busy_.front().due <= cycle_) {
        dut_->enc_ctx_done_valid = 1;
        uint32_t done = 0;
        set_bits(done, kEncResult.lsb("slot"), 1, job.slot);
        set_bits(done, kEncResult.lsb("aborted"), 1, job.enc_aborted);
        set_bits(done, kEncResult.lsb("dma_error"), 1, job.enc_error);
        set_bits(done, kEncResult.lsb("dma_reason"), 8, job.enc_reason);
        dut_->enc_ctx_done = done;
      }
    }

    dut_->ctx_regs_cpl_ready = percent(cpl_ready_percent);
  }

  void observe() {
    // Idle reflects the state before this cycle's handshakes
    if (dut_->ctx_regs_idle && (!rr_busy_.empty() || !dec_busy_.empty() || !enc_busy_.empty() ||
                                !commit_wait_.empty() || !rr_wait_.empty() || outstanding_jobs())) {
      fail("idle while a job is in the block");
    }

    // Acceptance
    if (dut_->regs_ctx_accept_valid) {
      const unsigned q = dut_->regs_ctx_accept_queue;
      const unsigned cls = get_bits(dut_->ctx_regs_head_class, 2 * q, 2);
      if (submitted_[q].empty()) {
        fail("acceptance on queue " + std::to_string(q) + " without a descriptor");
      } else {
        JobPtr job = submitted_[q].front();
        submitted_[q].pop_front();
        if (dut_->regs_ctx_accept_flush) {
          job->cls = kFlushedHead;
        } else {
          const unsigned expect = job->cls == kDecodeJob ? 0 : job->cls == kEncodeJob ? 1 : 2;
          if (cls != expect) {
            std::string words;
            for (uint32_t word : job->desc.pack()) words += " " + hex(word);
            fail("queue " + std::to_string(q) + " head class " + std::to_string(cls) +
                 ", expected " + std::to_string(expect) + ", reason " +
                 std::to_string(job->reason) + ", words" + words);
          }
        }
        job->poly = job->desc.crc == 1 ? poly1_ : job->desc.crc == 2 ? poly2_ : 0;
        job->colperm = colperm_;
        job->accept_cycle = cycle_;
        accepted_[q].push_back(job);
        head_seen_[q] = (head_seen_[q] + 1) & ((2u << ring_log2_[q]) - 1);
        if (job->cls == kDecodeJob) hand_.push_back(job);
        if (job->cls == kEncodeJob) enc_hand_.push_back(job);
      }
    }

    // An abort reaches every decode and encode job of the queue accepted so far
    for (unsigned q = 0; q < kQueues; q++) {
      if (!get_bits(dut_->regs_ctx_abort, q, 1)) continue;
      for (auto& job : accepted_[q]) {
        if (job->cls != kDecodeJob && job->cls != kEncodeJob) continue;
        if (job->abort_cycle != kNever) continue;
        job->abort_cycle = cycle_;
        count_stage(*job);
      }
    }

    // Head index follows acceptance
    for (unsigned q = 0; q < kQueues; q++) {
      const unsigned head = get_bits(dut_->ctx_regs_sq_head, 13 * q, 13);
      if (head != head_seen_[q] && !dut_->regs_ctx_accept_valid) {
        fail("sq_head of queue " + std::to_string(q) + " is " + std::to_string(head) +
             ", expected " + std::to_string(head_seen_[q]));
      }
    }

    // No descriptor read starts for a flushing queue
    if (dut_->ctx_dma_desc_req_valid && !desc_request_seen_) {
      const uint64_t addr = dut_->ctx_dma_desc_req_addr;
      for (unsigned q = 0; q < kQueues; q++) {
        if (addr >= ring_base(q) && addr < ring_base(q + 1) && (flush_before_ & (1u << q))) {
          fail("descriptor read of flushing queue " + std::to_string(q));
        }
      }
    }
    desc_request_seen_ = dut_->ctx_dma_desc_req_valid && !dut_->dma_ctx_desc_req_ready;

    // Descriptor requests and beats
    if (dut_->ctx_dma_desc_req_valid && dut_->dma_ctx_desc_req_ready) {
      const uint64_t addr = dut_->ctx_dma_desc_req_addr;
      if (dut_->ctx_dma_desc_req_beats != kBeats) fail("descriptor read of wrong length");
      if (addr % 64) fail("unaligned descriptor read");
      const auto found = memory_.find(addr);
      if (found == memory_.end()) fail("descriptor read of unwritten address " + hex(addr));
      const ctx_ref::Words words = found == memory_.end() ? ctx_ref::Words{} : found->second;
      const bool error = error_addr_.count(addr) != 0;
      const uint64_t due = std::max(cycle_ + 4 + rng_() % 30, last_due_);
      last_due_ = due;
      const unsigned error_beat = rng_() % kBeats;
      for (unsigned b = 0; b < kBeats; b++) {
        Beat beat;
        for (unsigned i = 0; i < kDataW / 32; i++) beat.words[i] = words[b * (kDataW / 32) + i];
        beat.last = b == kBeats - 1;
        beat.resp = (error && b == error_beat) ? (rng_() % 2 ? 2 : 3) : 0;
        beat.due = due + b;
        beats_.push_back(beat);
      }
    }
    if (dut_->dma_ctx_desc_valid && dut_->ctx_dma_desc_ready) beats_.pop_front();

    // A decode job aborted before it asks for a region never asks
    while (!hand_.empty() && !hand_.front()->asked && hand_.front()->abort_cycle < cycle_) {
      hand_.pop_front();
    }
    if (dut_->ctx_cb_alloc_valid) {
      if (hand_.empty()) {
        fail("allocation without a decode job");
      } else {
        hand_.front()->asked = true;
      }
    }
    if (dut_->ctx_cb_alloc_valid && dut_->cb_ctx_alloc_ready && !hand_.empty()) {
      Job& job = *hand_.front();
      const unsigned words = group_of(job).region;
      if (dut_->ctx_cb_alloc_words != words) {
        fail("alloc words " + std::to_string(dut_->ctx_cb_alloc_words) + ", expected " +
             std::to_string(words) + " for " + (job.db ? "N=" : "K=") + std::to_string(job.desc.k));
      }
      region_checks_++;
      job.cb_base = cb_next_;
      cb_next_ = (cb_next_ + 37) % pool_words();
      rr_wait_.push_back(hand_.front());
      hand_.pop_front();
    }

    // Rate recovery hand-over
    if (dut_->ctx_rr_job_valid && dut_->rr_ctx_job_ready) {
      if (rr_wait_.empty()) {
        fail("rate recovery job without an allocation");
      } else {
        JobPtr job = rr_wait_.front();
        rr_wait_.pop_front();
        check_rr_job(*job);
        job->slot = get_bits(dut_->ctx_rr_job, kRrJob.lsb("slot"), 3);
        job->take_cycle = cycle_;
        if (on_rr_job) on_rr_job(*job);
        const uint64_t due = std::max(cycle_ + 3 + rng_() % rr_latency, rr_last_due_);
        rr_last_due_ = due;
        rr_busy_.push_back({job, due});
        commit_wait_.push_back(job);
      }
    }
    if (dut_->rr_ctx_done_valid) rr_busy_.pop_front();

    // Decoder commit and results
    if (dut_->dec_ctx_commit) {
      if (commit_wait_.empty()) {
        fail("commit without a decode job");
      } else {
        JobPtr job = commit_wait_.front();
        commit_wait_.pop_front();
        check_dec_cfg(*job);
        job->commit_cycle = cycle_;
        if (on_dec_job) on_dec_job(*job);
        if (get_bits(dut_->ctx_dec_abort, job->slot, 1) || job->rr_error || job->rr_aborted) {
          // Skipped: released and reported at once
          job->dec_aborted = get_bits(dut_->ctx_dec_abort, job->slot, 1);
          job->iterations = 0;
          job->crc_pass = job->crc_checked = false;
          job->dec_error = false;
        }
        const uint64_t due = std::max(cycle_ + 2 + rng_() % dec_latency, dec_last_due_);
        dec_last_due_ = due;
        dec_busy_.push_back({job, due});
      }
    }
    if (dut_->dec_ctx_result_valid) dec_busy_.erase(dec_busy_.begin() + dec_report_);

    // Encoder hand-over
    while (!enc_hand_.empty() && !enc_hand_.front()->asked &&
           aborted_before(*enc_hand_.front(), cycle_ - 1) && !dut_->ctx_enc_job_valid) {
      enc_hand_.pop_front();
    }
    if (dut_->ctx_enc_job_valid) {
      if (enc_hand_.empty()) {
        fail("encode job offered without an accepted encode job");
      } else if (!enc_hand_.front()->asked) {
        Job& job = *enc_hand_.front();
        job.asked = true;
        if (aborted_before(job, cycle_ - 1)) fail("encode job offered after its abort");
      }
    }
    if (dut_->ctx_enc_job_valid && dut_->enc_ctx_job_ready && !enc_hand_.empty()) {
      JobPtr job = enc_hand_.front();
      enc_hand_.pop_front();
      check_enc_job(*job);
      job->slot = get_bits(dut_->ctx_enc_job, kEncJob.lsb("slot"), 1);
      job->take_cycle = cycle_;
      if (on_enc_job) on_enc_job(*job);
      enc_busy_.push_back({job, cycle_ + 3 + rng_() % enc_latency});
    }
    if (dut_->enc_ctx_done_valid) enc_busy_.pop_front();

    // Completions
    if (dut_->ctx_regs_cpl_valid && dut_->ctx_regs_cpl_ready) {
      const unsigned q = dut_->ctx_regs_cpl_queue;
      if (q >= kQueues || accepted_[q].empty()) {
        fail("completion for queue " + std::to_string(q) + " with nothing accepted");
      } else {
        check_completion(*accepted_[q].front());
        accepted_[q].pop_front();
        completed_++;
        completed_per_queue_[q]++;
      }
    }
  }

  bool outstanding_jobs() const {
    for (unsigned q = 0; q < kQueues; q++) {
      if (!accepted_[q].empty()) return true;
    }
    return false;
  }

  static bool aborted_before(const Job& job, uint64_t cycle) {
    return job.abort_cycle != kNever && job.abort_cycle < cycle;
  }

  void count_stage(const Job& job) {
    if (job.cls == kEncodeJob) {
      stage_count_[kStageEncode]++;
    } else if (job.take_cycle == kNever) {
      stage_count_[kStageWaiting]++;
    } else if (job.commit_cycle == kNever) {
      bool in_rr = false;
      for (const auto& busy : rr_busy_) in_rr |= busy.job.get() == &job;
      stage_count_[in_rr ? kStageRr : kStageShadow]++;
    } else {
      for (const auto& busy : dec_busy_) {
        if (busy.job.get() != &job) continue;
        stage_count_[busy.due <= cycle_ + kRetireCycles ? kStageRetiring : kStageDecoder]++;
      }
    }
  }

  // Group and region of a decode block by the model's rule
  static mct::GroupChoice group_of(const Job& job) {
    return mct::group_size(job.db ? mct::kCodeDuoBinary : mct::kCodeLte, job.desc.k, kSiso);
  }

  ctx_ref::Derived derive(const Job& job) const {
    return ctx_ref::derive(kSiso, job.desc.k, job.desc.f1, job.desc.f2, job.desc.ncb,
                           job.desc.rv);
  }

  void expect_field(const char* what, uint64_t seen, uint64_t expected, const Job& job) {
    if (seen == expected) return;
    fail(std::string(what) + " " + std::to_string(seen) + ", expected " +
         std::to_string(expected) + " (queue " + std::to_string(job.queue) + " slot " +
         std::to_string(job.sq_index) + " K=" + std::to_string(job.desc.k) + ")");
  }

  // Duo-binary fields of a job struct: zero for an LTE job
  template <typename Value>
  void check_db_fields(const char* unit, const Value& v, const Layout& layout, const Job& job,
                       const DbExpected* db) {
    auto name = [&](const char* field) { return std::string(unit) + " " + field; };
    auto field = [&](const char* field_name, unsigned width) {
      return get_bits(v, layout.lsb(field_name), width);
    };
    expect_field(name("code").c_str(), field("code", 1), db != nullptr, job);
    expect_field(name("y_pattern").c_str(), field("y_pattern", 16), db ? db->job.y_pattern : 0,
                 job);
    expect_field(name("w_pattern").c_str(), field("w_pattern", 16), db ? db->job.w_pattern : 0,
                 job);
    expect_field(name("y_period").c_str(), field("y_period", 4), db ? db->job.y_period - 1 : 0,
                 job);
    expect_field(name("w_period").c_str(), field("w_period", 4), db ? db->job.w_period - 1 : 0,
                 job);
    expect_field(name("y_kept").c_str(), field("y_kept", 12), db ? db->y_kept : 0, job);
  }

  void check_rr_job(const Job& job) {
    const auto& v = dut_->ctx_rr_job;
    auto field = [&](const char* name, unsigned width) {
      return get_bits(v, kRrJob.lsb(name), width);
    };
    if (job.db) {
      // Rate recovery ignores filler, rv, rows, ncb, k0, colperm and the HARQ addresses here
      const DbExpected db = db_expected(job.desc);
      check_db_fields("rr", v, kRrJob, job, &db);
      group_checks_++;
      expect_field("rr k", field("k", 13), db.job.k, job);
      expect_field("rr e", field("e", 20), db.job.e, job);
      expect_field("rr harq", field("harq", 2), 0, job);
      expect_field("rr p", field("p", 5), db.geometry.p, job);
      expect_field("rr group_log", field("group_log", 2), group_of(job).group_log, job);
      expect_field("rr m", field("m", 13), db.geometry.m, job);
      expect_field("rr cb_base", field("cb_base", 11), job.cb_base, job);
      expect_field("rr llr_addr", field("llr_addr", 40), job.desc.in, job);
      return;
    }
    const auto d = derive(job);
    group_checks_++;
    check_db_fields("rr", v, kRrJob, job, nullptr);
    expect_field("rr k", field("k", 13), job.desc.k, job);
    expect_field("rr filler", field("filler", 13), job.desc.filler, job);
    expect_field("rr e", field("e", 20), job.desc.e, job);
    expect_field("rr rv", field("rv", 2), job.desc.rv, job);
    expect_field("rr rows", field("rows", 8), d.rows, job);
    expect_field("rr ncb", field("ncb", 15), d.ncb, job);
    expect_field("rr k0", field("k0", 15), d.k0, job);
    expect_field("rr harq", field("harq", 2), job.desc.harq, job);
    for (unsigned c = 0; c < 32; c++) {
      expect_field("rr colperm", get_bits(v, kRrJob.lsb("colperm") + 5 * c, 5), job.colperm[c],
                   job);
    }
    expect_field("rr p", field("p", 5), d.p, job);
    expect_field("rr group_log", field("group_log", 2), group_of(job).group_log, job);
    expect_field("rr m", field("m", 13), d.m, job);
    expect_field("rr cb_base", field("cb_base", 11), job.cb_base, job);
    expect_field("rr llr_addr", field("llr_addr", 40), job.desc.in, job);
    expect_field("rr harq_in_addr", field("harq_in_addr", 40), job.desc.harq_in, job);
    expect_field("rr harq_out_addr", field("harq_out_addr", 40), job.desc.harq_out, job);
  }

  // The ARP seed of a job struct, lane by lane and class by class
  template <typename Value>
  void check_arp(const char* unit, const Value& v, const Layout& layout, const Job& job,
                 const unsigned* lane_q0, const unsigned* increment_q,
                 const unsigned* increment_r) {
    const std::string prefix(unit);
    for (unsigned lane = 0; lane < 16; lane++) {
      expect_field((prefix + " arp lane_q0[" + std::to_string(lane) + "]").c_str(),
                   get_bits(v, layout.lsb("arp_lane_q0") + 4 * lane, 4), lane_q0[lane], job);
    }
    for (unsigned c = 0; c < 4; c++) {
      expect_field((prefix + " arp increment_q[" + std::to_string(c) + "]").c_str(),
                   get_bits(v, layout.lsb("arp_increment_q") + 4 * c, 4), increment_q[c], job);
      expect_field((prefix + " arp increment_r[" + std::to_string(c) + "]").c_str(),
                   get_bits(v, layout.lsb("arp_increment_r") + 12 * c, 12), increment_r[c], job);
    }
  }

  void check_enc_job(const Job& job) {
    const auto& v = dut_->ctx_enc_job;
    auto field = [&](const char* name, unsigned width) {
      return get_bits(v, kEncJob.lsb(name), width);
    };
    const unsigned zero[16] = {};
    if (job.db) {
      // The encoder's seed walks the whole block as one lane: P = 1 and M = N
      const DbExpected db = db_expected(job.desc);
      check_db_fields("enc", v, kEncJob, job, &db);
      check_arp("enc", v, kEncJob, job, zero, zero, db.increment);
      expect_field("enc n_mod7", field("n_mod7", 3), db.n_mod7, job);
      expect_field("enc e", field("e", 20), db.job.e, job);
    } else {
      check_db_fields("enc", v, kEncJob, job, nullptr);
      check_arp("enc", v, kEncJob, job, zero, zero, zero);
      expect_field("enc n_mod7", field("n_mod7", 3), 0, job);
      expect_field("enc e", field("e", 20), job.desc.e, job);
    }
    expect_field("enc k", field("k", 13), job.desc.k, job);
    expect_field("enc filler", field("filler", 13), job.desc.filler, job);
    expect_field("enc f1", field("f1", 13), job.desc.f1, job);
    expect_field("enc f2", field("f2", 13), job.desc.f2, job);
    expect_field("enc rv", field("rv", 2), job.desc.rv, job);
    expect_field("enc ncb", field("ncb", 15), job.desc.ncb, job);
    for (unsigned c = 0; c < 32; c++) {
      expect_field("enc colperm", get_bits(v, kEncJob.lsb("colperm") + 5 * c, 5),
                   job.colperm[c], job);
    }
    expect_field("enc in_addr", field("in_addr", 40), job.desc.in, job);
    expect_field("enc out_addr", field("out_addr", 40), job.desc.out, job);
  }

  void check_dec_cfg(const Job& job) {
    const auto& v = dut_->ctx_dec_cfg;
    auto field = [&](const char* name, unsigned width) {
      return get_bits(v, kDecCfg.lsb(name), width);
    };
    // An abort between the shadow load and the commit may leave skip clear
    const bool must_skip = job.rr_error || job.rr_aborted;
    const bool may_skip = must_skip || job.abort_cycle < cycle_;
    const unsigned skip = field("skip", 1);
    if ((must_skip && !skip) || (!may_skip && skip)) expect_field("cfg skip", skip, must_skip, job);
    expect_field("cfg code", field("code", 1), job.db, job);
    group_checks_++;
    expect_field("cfg k", field("k", 13), job.desc.k, job);
    expect_field("cfg f1", field("f1", 13), job.desc.f1, job);
    expect_field("cfg f2", field("f2", 13), job.desc.f2, job);
    if (job.db) {
      // The QPP seed of a duo-binary block is not used
      const DbExpected db = db_expected(job.desc);
      if (!db.seed_form) fail("a lane of the model's ARP does not start at remainder 1");
      expect_field("cfg p", field("p", 5), db.geometry.p, job);
      expect_field("cfg group_log", field("group_log", 2), group_of(job).group_log, job);
      expect_field("cfg m", field("m", 13), db.geometry.m, job);
      expect_field("cfg windows", field("windows", 8), db.geometry.windows, job);
      expect_field("cfg last_window_r4", field("last_window_r4", 5),
                   db.geometry.last_window_steps, job);
      check_arp("cfg", v, kDecCfg, job, db.lane_q0, db.increment_q, db.increment_r);
    } else {
      const auto d = derive(job);
      const unsigned zero[16] = {};
      check_arp("cfg", v, kDecCfg, job, zero, zero, zero);
      expect_field("cfg p", field("p", 5), d.p, job);
      expect_field("cfg group_log", field("group_log", 2), group_of(job).group_log, job);
      expect_field("cfg m", field("m", 13), d.m, job);
      expect_field("cfg windows", field("windows", 8), d.windows, job);
      expect_field("cfg last_window_r4", field("last_window_r4", 5), d.last_window_r4, job);
      for (unsigned b = 0; b < d.p; b++) {
        expect_field("cfg lane_q0", get_bits(v, kDecCfg.lsb("lane_q0") + 4 * b, 4),
                     d.lane_q0[b], job);
        expect_field("cfg lane_c", get_bits(v, kDecCfg.lsb("lane_c") + 4 * b, 4), d.lane_c[b],
                     job);
      }
      expect_field("cfg delta_q0", field("delta_q0", 4), d.delta_q0, job);
      expect_field("cfg delta_r0", field("delta_r0", 13), d.delta_r0, job);
      expect_field("cfg second_q", field("second_q", 4), d.second_q, job);
      expect_field("cfg second_r", field("second_r", 13), d.second_r, job);
    }
    expect_field("cfg algo", field("algo", 1), job.desc.algo, job);
    expect_field("cfg scale", field("scale", 5), job.desc.scale, job);
    expect_field("cfg it_min", field("it_min", 4), job.desc.it_min, job);
    expect_field("cfg it_max", field("it_max", 4), job.desc.it_max, job);
    expect_field("cfg stop", field("stop", 2), job.desc.stop, job);
    expect_field("cfg crc", field("crc", 2), job.desc.crc, job);
    expect_field("cfg crc_poly", field("crc_poly", 24), job.poly, job);
    expect_field("cfg cb_base", field("cb_base", 11), job.cb_base, job);
    expect_field("cfg out_addr", field("out_addr", 40), job.desc.out, job);
  }

  // Completion record from the rules of the completion record and of abort and flush
  void check_completion(const Job& job) {
    const auto& v = dut_->ctx_regs_cpl;
    unsigned status = 0, reason = 0, tag = job.desc.tag, k = job.desc.k;
    unsigned iterations = 0, crc_pass = 0, crc_checked = 0, harq_partial = 0;
    unsigned early_stop = 0, encode = 0;
    if (job.cls == kFlushedHead) {
      status = 3;
      tag = 0;
      k = 0;
    } else if (job.fetch_error) {
      status = 5;
      tag = 0;
      k = 0;
    } else if (job.reason) {
      status = 1;
      reason = job.reason;
      encode = job.desc.op == 1;
    } else if (job.cls == kEncodeJob) {
      encode = 1;
      if (job.abort_cycle < job.take_cycle) {
        status = 2;
      } else if (job.enc_error) {
        status = 4;
        reason = job.enc_reason;
      } else {
        status = job.enc_aborted ? 2 : 0;
      }
    } else if (job.abort_cycle < job.take_cycle) {
      // Aborted before rate recovery took it, so it moved no data
      status = 2;
    } else if (job.abort_cycle < job.commit_cycle) {
      // Aborted in rate recovery or in a shadow slot: rate recovery's report decides
      status = job.rr_error ? 4 : 2;
      reason = job.rr_error ? job.rr_reason : 0;
      harq_partial = job.harq_partial;
    } else {
      harq_partial = job.harq_partial;
      if (job.rr_error) {
        status = 4;
        reason = job.rr_reason;
      } else if (job.dec_error) {
        status = 4;
        reason = job.dec_reason;
      } else {
        status = job.dec_aborted ? 2 : 0;
      }
      // The decode result stands in an OK record and in a DMA_ERROR record of the output write
      if (status == 0 || (status == 4 && !job.rr_error)) {
        iterations = job.iterations;
        crc_pass = job.crc_pass;
        crc_checked = job.crc_checked;
        early_stop = job.iterations < job.desc.it_max;
      }
    }
    status_count_[status & 7]++;
    if (status == 0 && job.cls == kDecodeJob) (early_stop ? early_stops_ : full_runs_)++;
    // The code beside the record is the job's, and LTE for a head that never ran
    const bool ran = job.cls == kDecodeJob || job.cls == kEncodeJob;
    if (status == 0 && job.cls == kDecodeJob && job.db) db_decode_ok_++;
    expect_field("cpl code", dut_->ctx_regs_cpl_code, ran && job.db, job);
    expect_field("cpl status", get_bits(v, 0, 8), status, job);
    expect_field("cpl reason", get_bits(v, 8, 8), reason, job);
    expect_field("cpl tag", get_bits(v, 16, 16), tag, job);
    expect_field("cpl sq_index", get_bits(v, 32, 16), job.sq_index, job);
    expect_field("cpl iterations", get_bits(v, 48, 4), iterations, job);
    expect_field("cpl crc_pass", get_bits(v, 52, 1), crc_pass, job);
    expect_field("cpl crc_checked", get_bits(v, 53, 1), crc_checked, job);
    expect_field("cpl harq_partial", get_bits(v, 54, 1), harq_partial, job);
    expect_field("cpl early_stop", get_bits(v, 55, 1), early_stop, job);
    expect_field("cpl encode", get_bits(v, 56, 1), encode, job);
    expect_field("cpl reserved 1", get_bits(v, 57, 7), 0, job);
    expect_field("cpl k", get_bits(v, 64, 13), k, job);
    expect_field("cpl reserved 2", get_bits(v, 77, 51), 0, job);
  }

  bool percent(int chance) { return static_cast<int>(rng_() % 100) < chance; }
  static std::string hex(uint64_t value) {
    char text[32];
    std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
    return text;
  }

  struct Beat {
    uint32_t words[8] = {};
    bool last = false;
    unsigned resp = 0;
    uint64_t due = 0;
  };
  struct Busy {
    JobPtr job;
    uint64_t due;
  };
  static constexpr uint64_t kRetireCycles = 6;

  std::mt19937_64 rng_;
  std::unique_ptr<Vmct_desc_ctx> dut_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int assertion_errors_ = 0;
  unsigned completed_ = 0;
  unsigned progress_count_ = 0;
  uint64_t progress_cycle_ = 0;
  unsigned completed_per_queue_[8] = {};
  unsigned stage_count_[kStages] = {};
  unsigned status_count_[8] = {};
  unsigned early_stops_ = 0, full_runs_ = 0;
  unsigned db_decode_ok_ = 0;
  unsigned region_checks_ = 0, group_checks_ = 0;
  unsigned ring_log2_[8] = {4, 4, 4, 4, 4, 4, 4, 4};
  unsigned tail_[8] = {}, head_seen_[8] = {};
  unsigned rr_queue_ = 0;
  unsigned abort_next_ = 0, flushing_ = 0, flush_before_ = 0;
  bool desc_request_seen_ = false;
  std::deque<JobPtr> submitted_[8], accepted_[8];
  std::deque<JobPtr> hand_, rr_wait_, commit_wait_, enc_hand_;
  std::map<uint64_t, ctx_ref::Words> memory_;
  std::set<uint64_t> error_addr_;
  std::deque<Beat> beats_;
  uint64_t last_due_ = 0, rr_last_due_ = 0, dec_last_due_ = 0;
  unsigned cb_next_ = 0;
  std::deque<Busy> rr_busy_, dec_busy_, enc_busy_;
  size_t dec_report_ = 0;
  uint32_t poly1_, poly2_;
  std::array<unsigned, 32> colperm_;
};

// Descriptor generators

// The small build's region can outgrow the code block pool, so general tests stay below that
bool region_fits(unsigned k) {
  return ctx_ref::derive(kSiso, k, 1, 0, 0, 0).cb_words <= pool_words();
}

template <typename Rng>
unsigned random_k(Rng& rng) {
  unsigned k;
  do {
    k = 8 * (5 + rng() % 764);
  } while (!region_fits(k));
  return k;
}

std::vector<unsigned> prime_factors(unsigned k) {
  std::vector<unsigned> primes;
  for (unsigned p = 2; p * p <= k; p++) {
    if (k % p) continue;
    primes.push_back(p);
    while (k % p == 0) k /= p;
  }
  if (k > 1) primes.push_back(k);
  return primes;
}

template <typename Rng>
void valid_pair(Rng& rng, unsigned k, unsigned& f1, unsigned& f2) {
  do {
    f1 = (rng() % (k / 2)) * 2 + 1;
  } while (std::gcd(f1, k) != 1);
  unsigned radical = 1;
  for (unsigned p : prime_factors(k)) radical *= p;
  const unsigned step = radical % 2 ? 2 * radical : radical;
  f2 = (rng() % (k / step + 1)) * step;
  if (f2 >= k) f2 = 0;
}

template <typename Rng>
ctx_ref::Descriptor valid_decode(Rng& rng, unsigned k, unsigned tag) {
  ctx_ref::Descriptor d;
  d.op = 0;
  d.k = k;
  valid_pair(rng, k, d.f1, d.f2);
  d.tag = tag;
  d.algo = rng() % 2;
  d.crc = rng() % 3;
  d.stop = rng() % 4;
  d.harq = rng() % 3;
  d.rv = rng() % 4;
  d.filler = rng() % 4 == 0 ? (rng() % 8) * 8 : 0;
  d.e = k + rng() % (3 * k + 200);
  const unsigned kw = ctx_ref::kw_of(k);
  d.ncb = rng() % 2 ? 0 : k + rng() % (kw - k + 1);
  d.scale = rng() % 17;
  d.it_max = 1 + rng() % 15;
  d.it_min = rng() % (d.it_max + 1);
  d.in = (rng() % 0x1000000) * 64;
  d.harq_in = (rng() % 0x1000000) * 64;
  d.harq_out = (rng() % 0x1000000) * 64;
  d.out = (rng() % 0x1000000) * 64;
  return d;
}

// One descriptor for every validation reason, in rule order
template <typename Rng>
ctx_ref::Descriptor invalid_for(Rng& rng, unsigned reason, unsigned tag) {
  ctx_ref::Descriptor d = valid_decode(rng, random_k(rng), tag);
  switch (reason) {
    case ctx_ref::kOp: d.op = 2 + rng() % 14; break;
    case ctx_ref::kKRange: d.k = rng() % 2 ? 6152 : 44; break;
    case ctx_ref::kF1Even: d.f1 &= ~1u; break;
    case ctx_ref::kF2Odd: d.f2 |= 1; break;
    case ctx_ref::kFRange: d.f1 = d.k + 1; break;
    case ctx_ref::kQppNotPerm: d.k = 6136; d.f1 = 1; d.f2 = 2; break;
    case ctx_ref::kEBelowK: d.e = d.k - 1; break;
    case ctx_ref::kReserved: {
      const unsigned pick = rng() % 4;
      if (pick == 0) d.crc = 3;
      else if (pick == 1) d.harq = 3;
      else if (pick == 2) d.rsvd[5] = 1u << (rng() % 32);
      else d.rsvd[9] = 1u << (8 + rng() % 24);
      break;
    }
    case ctx_ref::kFiller: d.filler = d.k; break;
    case ctx_ref::kNcb: d.ncb = d.k - 8; break;
    case ctx_ref::kIter: d.it_max = 0; break;
    case ctx_ref::kScale: d.scale = 17 + rng() % 15; break;
    case ctx_ref::kAlign: d.out |= 8; break;
  }
  return d;
}

// Duo-binary descriptors, built as model jobs

ctx_ref::Descriptor to_desc(const mct::Job& job, const ctx_ref::Words& extra = {}) {
  const mct::DescriptorWords words = mct::pack_descriptor(job);
  ctx_ref::Words raw{};
  for (unsigned i = 0; i < 16; i++) raw[i] = words[i] | extra[i];
  return ctx_ref::unpack(raw);
}

// N a multiple of 4 from 24 to 2,400 and not of 7
template <typename Rng>
unsigned random_n(Rng& rng) {
  unsigned n;
  do {
    n = 4 * (6 + rng() % 595);
  } while (n % 7 == 0);
  return n;
}

// The four class values of the specification, (P0·c + Q(c) + 1) mod 4
bool classes_distinct(const mct::Job& job) {
  const unsigned n = job.k;
  const unsigned q[4] = {0, n / 2 + job.f2, job.p2, n / 2 + job.p3};
  unsigned seen = 0;
  for (unsigned c = 0; c < 4; c++) seen |= 1u << ((job.f1 * c + q[c] + 1) % 4);
  return seen == 0xF;
}

template <typename Rng>
void pick_classes(Rng& rng, mct::Job& job) {
  do {
    job.f2 = rng() % job.k;
    job.p2 = rng() % job.k;
    job.p3 = rng() % job.k;
  } while (!classes_distinct(job));
}

template <typename Rng>
void pick_arp(Rng& rng, mct::Job& job) {
  do {
    job.f1 = rng() % job.k;
  } while (std::gcd(job.f1, job.k / 4) != 1);
  pick_classes(rng, job);
}

// The code rates of the specification's table, with E at N = 752
struct DbRate {
  const char* name;
  uint32_t word14, word15;
  unsigned e_752;
};
const DbRate kDbRates[] = {{"1/3", 0x00010001, 0x00, 4512}, {"2/5", 0x00010001, 0x10, 3760},
                           {"1/2", 0x00000001, 0x00, 3008}, {"2/3", 0x00000001, 0x01, 2256},
                           {"3/4", 0x00000001, 0x02, 2006}, {"4/5", 0x00000001, 0x03, 1880},
                           {"6/7", 0x00000001, 0x05, 1756}};

void set_rate(mct::Job& job, const DbRate& rate) {
  job.y_pattern = rate.word14 & 0xFFFF;
  job.w_pattern = rate.word14 >> 16;
  job.y_period = (rate.word15 & 0xF) + 1;
  job.w_period = ((rate.word15 >> 4) & 0xF) + 1;
  job.e = mct::db_coded_length(job.k, mct::puncturing(job));
}

template <typename Rng>
void random_patterns(Rng& rng, mct::Job& job) {
  if (rng() % 3 == 0) {
    set_rate(job, kDbRates[rng() % 7]);
    return;
  }
  job.y_period = 1 + rng() % 16;
  job.w_period = 1 + rng() % 16;
  job.y_pattern = rng() & ((1u << job.y_period) - 1);
  job.w_pattern = rng() & ((1u << job.w_period) - 1);
  job.e = mct::db_coded_length(job.k, mct::puncturing(job));
}

template <typename Rng>
mct::Job valid_db_job(Rng& rng, unsigned n, bool encode, unsigned tag) {
  mct::Job job;
  job.code = mct::kCodeDuoBinary;
  job.op = encode ? mct::kOpEncode : mct::kOpDecode;
  job.k = n;
  job.tag = tag;
  pick_arp(rng, job);
  random_patterns(rng, job);
  job.algo = rng() % 2;
  job.crc = rng() % 3;
  job.stop = rng() % 4;
  job.scale = rng() % 17;
  job.it_max = 1 + rng() % 15;
  job.it_min = rng() % (job.it_max + 1);
  job.in_addr = (rng() % 0x1000000) * 64;
  job.out_addr = (rng() % 0x1000000) * 64;
  // The mode never uses the HARQ addresses, so they need no alignment
  job.harq_in_addr = rng() % 0x40000000;
  job.harq_out_addr = rng() % 0x40000000;
  if (encode) {
    job.it_max = rng() % 16;
    job.it_min = rng() % 16;
    job.scale = rng() % 32;
    job.harq = rng() % 3;
  }
  return job;
}

// Rules of a duo-binary descriptor in the order of checking
const unsigned kDbOrder[] = {mct::kReasonOp,         mct::kReasonDbN,     mct::kReasonDbPRange,
                             mct::kReasonArpNotPerm, mct::kReasonDbPattern, mct::kReasonDbE,
                             mct::kReasonReserved,   mct::kReasonDbMode,  mct::kReasonIter,
                             mct::kReasonScale,      mct::kReasonAlign};
constexpr unsigned kDbRules = sizeof(kDbOrder) / sizeof(kDbOrder[0]);

bool decode_only(unsigned reason) {
  return reason == mct::kReasonIter || reason == mct::kReasonScale;
}

// Breaks one rule of a job, leaving the rules before it as they were where it can
template <typename Rng>
void break_db_rule(Rng& rng, unsigned reason, mct::Job& job, ctx_ref::Words& extra) {
  switch (reason) {
    case mct::kReasonOp: job.op = 2 + rng() % 14; break;
    case mct::kReasonDbN: {
      static const unsigned sizes[] = {28, 56, 2380, 2404, 2408, 20, 26, 1002, 0, 8188};
      job.k = sizes[rng() % 10];
      break;
    }
    case mct::kReasonDbPRange: {
      unsigned* fields[] = {&job.f1, &job.f2, &job.p2, &job.p3};
      *fields[rng() % 4] = job.k + rng() % (8192 - job.k);
      break;
    }
    case mct::kReasonArpNotPerm: {
      if (rng() % 2) {
        // Class 2 onto the residue of class 0
        job.p2 = (job.p2 & ~3u) | ((4 - (2 * job.f1) % 4) % 4);
        if (job.p2 >= job.k) job.p2 -= 4;
      } else {
        // P0 shares a prime with N/4, or is 0
        unsigned prime = 2;
        while ((job.k / 4) % prime) prime++;
        job.f1 = rng() % 4 == 0 ? 0 : prime * (1 + rng() % ((job.k - 1) / prime));
        pick_classes(rng, job);
      }
      break;
    }
    case mct::kReasonDbPattern: {
      const bool y = rng() % 2;
      unsigned& period = y ? job.y_period : job.w_period;
      unsigned& pattern = y ? job.y_pattern : job.w_pattern;
      if (period == 16) {
        period = 1 + rng() % 15;
        pattern &= (1u << period) - 1;
        job.e = mct::db_coded_length(job.k, mct::puncturing(job));
      }
      pattern |= 1u << (period + rng() % (16 - period));
      break;
    }
    case mct::kReasonDbE: {
      static const int deltas[] = {-2, -1, 1, 2, 4, 64};
      job.e = static_cast<unsigned>(static_cast<int>(job.e) + deltas[rng() % 6]);
      break;
    }
    case mct::kReasonReserved: {
      static const std::pair<unsigned, uint32_t> masks[] = {
          {0, 0x0000C000}, {1, 0xE000E000}, {2, 0xE000E000},  {3, 0xFFF00000},
          {4, 0x00E08000}, {5, 0xE000E000}, {7, 0xFFFFFF00},  {9, 0xFFFFFF00},
          {11, 0xFFFFFF00}, {13, 0xFFFFFF00}, {15, 0xFFFFFF00}};
      const unsigned pick = rng() % 13;
      if (pick == 11) {
        job.crc = 3;
      } else if (pick == 12) {
        job.harq = 3;
      } else {
        const auto& [word, mask] = masks[pick];
        unsigned bit;
        do {
          bit = rng() % 32;
        } while (!((mask >> bit) & 1));
        extra[word] |= 1u << bit;
      }
      break;
    }
    case mct::kReasonDbMode: {
      const unsigned pick = rng() % (job.op == mct::kOpDecode ? 4 : 3);
      if (pick == 0) job.rv = 1 + rng() % 3;
      if (pick == 1) job.filler = 1 + rng() % 8191;
      if (pick == 2) job.ncb = 1 + rng() % 32767;
      if (pick == 3) job.harq = 1 + rng() % 2;
      break;
    }
    case mct::kReasonIter:
      if (rng() % 2 || job.it_max == 15) {
        job.it_max = 0;
      } else {
        job.it_min = job.it_max + 1 + rng() % (15 - job.it_max);
      }
      break;
    case mct::kReasonScale: job.scale = 17 + rng() % 15; break;
    case mct::kReasonAlign:
      if (rng() % 2) {
        job.in_addr |= 1u << (rng() % 6);
      } else {
        job.out_addr |= 1u << (rng() % 6);
      }
      break;
  }
}

// Test bodies
using Test = std::function<void(Bench&, std::mt19937_64&)>;

void fill(Bench& bench, std::mt19937_64& rng, unsigned count,
          const std::function<ctx_ref::Descriptor(unsigned)>& make,
          const std::function<bool(unsigned)>& fetch_error = nullptr) {
  unsigned sent = 0;
  uint64_t stalled = 0;
  while (sent < count) {
    const unsigned q = rng() % kQueues;
    const bool error = fetch_error && fetch_error(sent);
    if (bench.submit(q, make(sent), error)) {
      sent++;
      stalled = 0;
    } else if (++stalled > 100000) {
      // Every ring stayed full for 100,000 cycles, so nothing is completing
      bench.fail("watchdog: no ring space for 100000 cycles, " + std::to_string(count - sent) +
                 " descriptors not submitted");
      break;
    }
    bench.step();
  }
  bench.run_until_drained(400000);
}

void test_reasons(Bench& bench, std::mt19937_64& rng) {
  std::vector<unsigned> reasons;
  for (unsigned round = 0; round < 6; round++)
    for (unsigned reason = 1; reason <= 13; reason++) reasons.push_back(reason);
  fill(bench, rng, reasons.size(),
       [&](unsigned i) { return invalid_for(rng, reasons[i], 0x100 + i); });
}

// A HARQ address must be aligned only where the job uses it
void test_harq_alignment(Bench& bench, std::mt19937_64& rng) {
  fill(bench, rng, 72, [&](unsigned i) {
    ctx_ref::Descriptor d = valid_decode(rng, random_k(rng), 0x600 + i);
    d.harq = i % 3;
    if ((i / 3) % 2) {
      d.harq_in |= 8 << (rng() % 3);
    } else {
      d.harq_out |= 8 << (rng() % 3);
    }
    return d;
  });
}

void test_qpp_pairs(Bench& bench, std::mt19937_64& rng) {
  // Valid pairs for random K, and pairs that break only the QPP rule where K allows it
  fill(bench, rng, 200, [&](unsigned i) {
    ctx_ref::Descriptor d = valid_decode(rng, random_k(rng), 0x400 + i);
    const unsigned odd_prime = prime_factors(d.k).back();
    if (i % 2 && odd_prime > 2) {
      if (rng() % 2)
        d.f2 = 2;
      else
        d.f1 = odd_prime;
    }
    return d;
  });
}

void test_random_words(Bench& bench, std::mt19937_64& rng) {
  fill(bench, rng, 150, [&](unsigned i) {
    ctx_ref::Descriptor d = valid_decode(rng, random_k(rng), 0x800 + i);
    // Flip a few random bits of the fields that validation reads
    for (unsigned flips = rng() % 3; flips > 0; flips--) {
      const unsigned word = rng() % 16;
      d.rsvd[word] ^= 1u << (rng() % 32);
    }
    if (rng() % 2) d.op = rng() % 3;
    return ctx_ref::unpack(d.pack());
  });
}

std::vector<unsigned> every_k(bool fitting) {
  std::vector<unsigned> sizes;
  for (unsigned k = 40; k <= 6144; k += 8) {
    if (region_fits(k) == fitting) sizes.push_back(k);
  }
  return sizes;
}

void test_every_k(Bench& bench, std::mt19937_64& rng) {
  const auto sizes = every_k(true);
  fill(bench, rng, sizes.size(), [&](unsigned i) { return valid_decode(rng, sizes[i], i); });
}

// Only in a build whose code block pool is too small for its largest regions
void test_every_k_beyond_pool(Bench& bench, std::mt19937_64& rng) {
  const auto sizes = every_k(false);
  fill(bench, rng, sizes.size(), [&](unsigned i) { return valid_decode(rng, sizes[i], i); });
}

void test_fetch_errors(Bench& bench, std::mt19937_64& rng) {
  fill(
      bench, rng, 120,
      [&](unsigned i) { return valid_decode(rng, random_k(rng), 0x1000 + i); },
      [&](unsigned) { return rng() % 3 == 0; });
}

void test_dma_errors(Bench& bench, std::mt19937_64& rng) {
  bench.on_rr_job = [&](Job& job) {
    if (rng() % 3 == 0) {
      job.rr_error = true;
      job.rr_reason = (1 + rng() % 3) | (rng() % 2 ? 128 : 0);
      job.harq_partial = rng() % 2;
    }
  };
  bench.on_dec_job = [&](Job& job) {
    job.iterations = 1 + rng() % job.desc.it_max;
    job.crc_checked = job.desc.crc != 0;
    job.crc_pass = job.crc_checked && rng() % 2;
    if (rng() % 4 == 0) {
      job.dec_error = true;
      job.dec_reason = 4 | (rng() % 2 ? 128 : 0);
    }
  };
  fill(bench, rng, 150,
       [&](unsigned i) { return valid_decode(rng, random_k(rng), 0x2000 + i); });
}

void test_tables(Bench& bench, std::mt19937_64& rng) {
  bench.change_tables = true;
  fill(bench, rng, 150,
       [&](unsigned i) { return valid_decode(rng, random_k(rng), 0x3000 + i); });
}

void test_mixed_backpressure(Bench& bench, std::mt19937_64& rng) {
  bench.dma_ready_percent = 20;
  bench.rr_ready_percent = 10;
  bench.cpl_ready_percent = 15;
  bench.commit_percent = 10;
  bench.alloc_ready_percent = 30;
  bench.on_dec_job = [&](Job& job) { job.iterations = 1 + rng() % job.desc.it_max; };
  for (unsigned q = 0; q < kQueues; q++) bench.set_ring_log2(q, q % 3);
  fill(
      bench, rng, 300,
      [&](unsigned i) {
        if (rng() % 3 == 0) return invalid_for(rng, 1 + rng() % 13, 0x4000 + i);
        return valid_decode(rng, rng() % 2 ? 40 + 8 * (rng() % 10) : random_k(rng), 0x4000 + i);
      },
      [&](unsigned) { return rng() % 10 == 0; });
}

template <typename Rng>
ctx_ref::Descriptor valid_encode(Rng& rng, unsigned k, unsigned tag) {
  ctx_ref::Descriptor d = valid_decode(rng, k, tag);
  d.op = 1;
  // Fields that only a decode job uses are not checked for encode jobs
  d.it_max = rng() % 16;
  d.it_min = rng() % 16;
  d.scale = rng() % 32;
  d.harq_in |= rng() % 64;
  d.harq_out |= rng() % 64;
  return d;
}

// Decode results with iterations up to it_max, so both early stops and full runs occur
void decode_reports(Bench& bench, std::mt19937_64& rng) {
  bench.on_dec_job = [&](Job& job) {
    job.iterations = 1 + rng() % job.desc.it_max;
    job.crc_checked = job.desc.crc != 0;
    job.crc_pass = job.crc_checked && rng() % 2;
  };
}

void test_encode_jobs(Bench& bench, std::mt19937_64& rng) {
  bench.change_tables = true;
  bench.on_enc_job = [&](Job& job) {
    if (rng() % 5 == 0) {
      job.enc_error = true;
      job.enc_reason = (5 + rng() % 2) | (rng() % 2 ? 128 : 0);
    }
  };
  decode_reports(bench, rng);
  fill(bench, rng, 200, [&](unsigned i) {
    if (rng() % 8 == 0) {
      ctx_ref::Descriptor d = invalid_for(rng, 1 + rng() % 10, 0x5000 + i);
      if (d.op == 0) d.op = 1;
      return d;
    }
    return rng() % 2 ? valid_encode(rng, random_k(rng), 0x5000 + i)
                     : valid_decode(rng, random_k(rng), 0x5000 + i);
  });
  if (bench.status_count(4) == 0) bench.fail("no encode DMA error was reported");
}

// An encode head waiting for the encoder holds back only its own queue
void test_encode_beside_decode(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.enc_hold = true;
  for (unsigned i = 0; i < 3; i++) bench.submit(0, valid_encode(rng, random_k(rng), 0x5800 + i));
  for (unsigned i = 0; i < 4; i++) bench.submit(1, valid_decode(rng, random_k(rng), 0x5900 + i));
  bench.run_until([&] { return bench.completed(1) == 4; }, 20000,
                  "decodes of queue 1 behind a held encoder");
  if (bench.completed(0) != 0) bench.fail("encode job completed while the encoder held it");
  bench.enc_hold = false;
  bench.run_until_drained(20000);
}

// A refused and an unreadable head of queue 1 complete while queue 0 still decodes
void test_error_beside_decode(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.dec_hold = true;
  bench.submit(0, valid_decode(rng, random_k(rng), 0x6100));
  bench.run(400);
  bench.submit(1, invalid_for(rng, ctx_ref::kKRange, 0x6101));
  bench.submit(1, valid_decode(rng, random_k(rng), 0x6102), true);
  bench.run_until([&] { return bench.completed(1) == 2; }, 500,
                  "queue 1 completions while queue 0 decodes");
  if (bench.outstanding(0) == 0) bench.fail("queue 0 finished before the test could hold it");
  bench.dec_hold = false;
  bench.run_until_drained(20000);
}

// Jobs aborted while waiting for rate recovery complete at once
void test_abort_waiting(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.rr_ready_percent = 0;
  bench.submit(0, valid_decode(rng, random_k(rng), 0x6200));
  bench.run(300);
  for (unsigned i = 0; i < 3; i++) bench.submit(1, valid_decode(rng, random_k(rng), 0x6210 + i));
  bench.run(300);
  bench.abort(1);
  bench.run_until([&] { return bench.completed(1) == 3; }, 60, "aborted waiting jobs");
  if (bench.status_count(2) != 3) bench.fail("waiting jobs did not complete ABORTED");
  if (bench.outstanding(0) == 0) bench.fail("queue 0 finished before the abort");
  bench.rr_ready_percent = 60;
  bench.run_until_drained(20000);
}

// A job aborted in rate recovery completes with the rate recovery report, before any commit
void test_abort_in_rr(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.commit_percent = 0;
  bench.rr_latency = 400;
  bench.rr_ready_percent = 100;
  for (unsigned i = 0; i < 2; i++) bench.submit(1, valid_decode(rng, random_k(rng), 0x6240 + i));
  bench.run(200);
  bench.abort(1);
  bench.run_until([&] { return bench.completed(1) == 2; }, 100, "jobs aborted in rate recovery");
  if (bench.abort_stage_count(kStageRr) == 0) bench.fail("no job was in rate recovery");
  if (bench.status_count(2) != 2) bench.fail("jobs in rate recovery did not complete ABORTED");
  bench.commit_percent = 50;
  bench.run_until_drained(20000);
}

// Encode jobs aborted while the encoder takes nothing complete at once
void test_abort_encode(Bench& bench, std::mt19937_64& rng) {
  bench.enc_hold = true;
  for (unsigned i = 0; i < 2; i++) bench.submit(1, valid_encode(rng, random_k(rng), 0x6280 + i));
  bench.run(300);
  bench.abort(1);
  bench.run_until([&] { return bench.completed(1) == 2; }, 60, "aborted encode jobs");
  if (bench.status_count(2) != 2) bench.fail("encode jobs did not complete ABORTED");
  bench.enc_hold = false;
  for (unsigned i = 0; i < 2; i++) bench.submit(1, valid_encode(rng, random_k(rng), 0x6290 + i));
  bench.run_until_drained(20000);
  if (bench.status_count(0) != 2) bench.fail("encode jobs after the abort did not complete OK");
}

// Jobs aborted in the shadow slots complete while the decoder commits nothing
void test_abort_shadow(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.commit_percent = 0;
  bench.rr_latency = 4;
  for (unsigned i = 0; i < 2; i++) bench.submit(2, valid_decode(rng, random_k(rng), 0x6300 + i));
  bench.run(1500);
  bench.abort(2);
  bench.run_until([&] { return bench.completed(2) == 2; }, 60, "aborted shadow jobs");
  if (bench.abort_stage_count(kStageShadow) != 2) bench.fail("jobs were not in the shadow slots");
  bench.commit_percent = 50;
  bench.run_until_drained(20000);
}

// Random aborts over every stage of decode and encode jobs
void test_abort_stages(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.rr_latency = 150;
  bench.dec_latency = 150;
  bench.enc_latency = 150;
  bench.on_rr_job = [&](Job& job) {
    if (rng() % 8 == 0) {
      job.rr_error = true;
      job.rr_reason = 1 + rng() % 3;
      job.harq_partial = rng() % 2;
    }
  };
  unsigned sent = 0;
  while (sent < 600) {
    const unsigned q = rng() % kQueues;
    const unsigned tag = 0x7000 + sent;
    if (bench.submit(q, rng() % 4 ? valid_decode(rng, random_k(rng), tag)
                                  : valid_encode(rng, random_k(rng), tag))) {
      sent++;
    }
    if (rng() % 40 == 0) bench.abort(rng() % kQueues);
    bench.step();
  }
  bench.run_until_drained(400000);
  for (unsigned stage = 0; stage < kStages; stage++) {
    if (bench.abort_stage_count(AbortStage(stage)) == 0) {
      bench.fail(std::string("no abort landed in stage ") + kStageNames[stage]);
    }
  }
}

// Flush of a queue with accepted jobs, a held head and a read in flight
void test_flush(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.dec_latency = 300;
  for (unsigned i = 0; i < 2; i++) bench.submit(2, valid_decode(rng, random_k(rng), 0x6400 + i));
  bench.run_until([&] { return bench.outstanding(2) == 2 && !bench.head_valid(2); }, 3000,
                  "acceptance of the first jobs");
  bench.run(200);
  bench.accept_block = 1u << 2;
  for (unsigned i = 0; i < 4; i++) {
    bench.submit(2, i == 1 ? invalid_for(rng, 1 + rng() % 13, 0x6410 + i)
                           : valid_decode(rng, random_k(rng), 0x6410 + i));
  }
  bench.run_until([&] { return bench.head_valid(2); }, 3000, "held head of queue 2");
  bench.start_flush(2);
  bench.run(20);
  bench.submit(2, valid_decode(rng, random_k(rng), 0x6420));
  bench.run_until([&] { return bench.queue_drained(2); }, 20000, "flush of queue 2");
  bench.end_flush(2);
  if (bench.status_count(3) != 5) bench.fail("flush did not complete five descriptors FLUSHED");

  // A flush that starts while the head read is in flight
  bench.accept_block = 0;
  bench.submit(3 % kQueues, valid_decode(rng, random_k(rng), 0x6430));
  bench.submit(3 % kQueues, invalid_for(rng, 1 + rng() % 13, 0x6431), true);
  bench.step();
  bench.step();
  bench.start_flush(3 % kQueues);
  bench.run_until([&] { return bench.queue_drained(3 % kQueues); }, 20000, "flush of queue 3");
  bench.end_flush(3 % kQueues);

  // The queue runs again after its flush
  for (unsigned i = 0; i < 3; i++) bench.submit(2, valid_decode(rng, random_k(rng), 0x6440 + i));
  bench.run_until_drained(20000);
}

// Flushes of random queues while every other queue keeps running
void test_flush_random(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.rr_latency = 100;
  bench.dec_latency = 100;
  unsigned flushing = 0, flushes = 0, sent = 0;
  while (sent < 600) {
    const unsigned q = rng() % kQueues;
    const unsigned tag = 0x7800 + sent;
    const bool skip = (flushing >> q) & 1 && rng() % 2;
    if (!skip) {
      ctx_ref::Descriptor d = rng() % 4 ? valid_decode(rng, random_k(rng), tag)
                                        : valid_encode(rng, random_k(rng), tag);
      if (rng() % 8 == 0) d = invalid_for(rng, 1 + rng() % 13, tag);
      if (bench.submit(q, d, rng() % 16 == 0)) sent++;
    }
    if (rng() % 150 == 0) {
      const unsigned target = rng() % kQueues;
      if (!((flushing >> target) & 1)) {
        bench.start_flush(target);
        flushing |= 1u << target;
        flushes++;
      }
    }
    bench.step();
    for (unsigned queue = 0; queue < kQueues; queue++) {
      if ((flushing >> queue) & 1 && bench.queue_drained(queue)) {
        bench.end_flush(queue);
        flushing &= ~(1u << queue);
      }
    }
  }
  bench.run_until(
      [&] {
        for (unsigned queue = 0; queue < kQueues; queue++) {
          if ((flushing >> queue) & 1 && bench.queue_drained(queue)) {
            bench.end_flush(queue);
            flushing &= ~(1u << queue);
          }
        }
        return flushing == 0;
      },
      100000, "the last flushes");
  bench.run_until_drained(100000);
  if (flushes < 3 || bench.status_count(3) == 0) bench.fail("too few flushes ran");
}

void test_early_stop(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  fill(bench, rng, 120, [&](unsigned i) { return valid_decode(rng, random_k(rng), 0x6500 + i); });
  if (bench.early_stops() == 0 || bench.full_runs() == 0) {
    bench.fail("no mix of early stops and full runs");
  }
}


// Checks that the model gives a descriptor the reason the test built it for
void expect_model(Bench& bench, const ctx_ref::Descriptor& desc, unsigned reason,
                  const std::string& what) {
  const unsigned model = mct::validate_descriptor(model_words(desc.pack()), true);
  if (model != reason) {
    bench.fail(what + ": the model gives reason " + std::to_string(model) + ", expected " +
               std::to_string(reason));
  }
}

// Every rule of the duo-binary order alone, and every neighbouring pair of rules
void test_db_reasons(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  std::vector<ctx_ref::Descriptor> cases;
  auto add = [&](std::vector<unsigned> rules) {
    bool encode = rng() % 2;
    for (unsigned rule : rules) encode = encode && !decode_only(rule);
    mct::Job job = valid_db_job(rng, random_n(rng), encode, 0x9000 + cases.size());
    ctx_ref::Words extra{};
    for (auto rule = rules.rbegin(); rule != rules.rend(); ++rule) {
      break_db_rule(rng, *rule, job, extra);
    }
    cases.push_back(to_desc(job, extra));
    std::string what = "rules";
    for (unsigned rule : rules) what += " " + std::to_string(rule);
    expect_model(bench, cases.back(), rules.empty() ? 0 : rules.front(), what);
  };
  for (unsigned round = 0; round < 6; round++) {
    for (unsigned i = 0; i < kDbRules; i++) {
      add({kDbOrder[i]});
      if (i + 1 < kDbRules) add({kDbOrder[i], kDbOrder[i + 1]});
    }
    add({});
  }
  fill(bench, rng, cases.size(), [&](unsigned i) { return cases[i]; });
}

// The sizes and parameter sets of the design review, and the deepest and largest blocks
void test_db_sizes(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  struct Size {
    unsigned n, reason;
    int p0, p1, p2, p3;  // -1 draws a valid value
  };
  const Size sizes[] = {
      {24, 0, -1, -1, -1, -1},     {28, 14, -1, -1, -1, -1},   {56, 14, 3, -1, -1, -1},
      {36, 0, 2, 1, 2, 3},         {48, 0, 13, 24, 0, 24},     {212, 0, -1, -1, -1, -1},
      {752, 0, -1, -1, -1, -1},    {864, 0, -1, -1, -1, -1},   {2368, 0, -1, -1, -1, -1},
      {2380, 14, -1, -1, -1, -1},  {2384, 0, -1, -1, -1, -1},  {2400, 0, -1, -1, -1, -1},
      {2404, 14, -1, -1, -1, -1},  {36, 16, 3, 1, 2, 3},       {36, 16, 2, 1, 0, 3},
      {48, 16, 13, 24, 2, 24}};
  std::vector<ctx_ref::Descriptor> cases;
  for (const Size& size : sizes) {
    for (unsigned variant = 0; variant < 6; variant++) {
      mct::Job job = valid_db_job(rng, size.n % 7 && size.n <= 2400 ? size.n : 24,
                                  variant % 2, 0xA000 + cases.size());
      job.k = size.n;
      if (size.p0 >= 0) job.f1 = size.p0;
      if (size.p1 >= 0) {
        job.f2 = size.p1;
        job.p2 = size.p2;
        job.p3 = size.p3;
      }
      job.e = mct::db_coded_length(job.k, mct::puncturing(job));
      cases.push_back(to_desc(job));
      expect_model(bench, cases.back(), size.reason, "N=" + std::to_string(size.n));
    }
  }

  // Lane counts that the specification gives as examples
  auto lanes = [](unsigned n) { return mct::db_lane_geometry(n, kSiso).p; };
  if (lanes(752) != 4 || lanes(212) != 1) bench.fail("model lanes for N=752 or N=212");
  if (kSiso == 16 && (lanes(864) != 12 || lanes(2400) != 15 || lanes(2368) != 16)) {
    bench.fail("model lanes for N=864, 2,400 or 2,368 in the large build");
  }
  if (kSiso == 4 && lanes(2384) != 4) bench.fail("model lanes for N=2,384 in the small build");

  fill(bench, rng, cases.size(), [&](unsigned i) { return cases[i]; });
}

// Group size and region of every legal K and N against the model's rule. Each block is seen three
// times: the region request, the rate recovery job and the decoder configuration.
void test_group_rule(Bench& bench, std::mt19937_64& rng) {
  std::vector<ctx_ref::Descriptor> cases;
  std::map<unsigned, unsigned> per_group;
  for (unsigned k : every_k(true)) {
    cases.push_back(valid_decode(rng, k, cases.size()));
    per_group[mct::group_size(mct::kCodeLte, k, kSiso).g]++;
  }
  for (unsigned n = mct::kDbMinCouples; n <= mct::kDbMaxCouples; n += 4) {
    if (n % 7 == 0) continue;
    cases.push_back(to_desc(valid_db_job(rng, n, false, cases.size())));
    per_group[mct::group_size(mct::kCodeDuoBinary, n, kSiso).g]++;
  }
  fill(bench, rng, cases.size(), [&](unsigned i) { return cases[i]; });

  std::string spread;
  for (const auto& [g, count] : per_group) spread += " G=" + std::to_string(g) + ": " + std::to_string(count);
  std::printf("  group rule over %zu blocks,%s\n", cases.size(), spread.c_str());
  if (per_group.size() < 2) bench.fail("every block took one group size, so packing is never asked for");
  if (bench.region_checks() != cases.size() || bench.group_checks() != 2 * cases.size()) {
    bench.fail("group rule checked " + std::to_string(bench.region_checks()) + " regions and " +
               std::to_string(bench.group_checks()) + " group fields for " + std::to_string(cases.size()) +
               " blocks");
  }
}

// Packed blocks end in any order, so the decoder reports up to five blocks by slot as each ends,
// with aborts and rate recovery errors among them
void test_results_any_order(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.dec_blocks = 5;
  bench.dec_any_order = true;
  bench.dec_latency = 400;
  bench.commit_percent = 80;
  bench.on_rr_job = [&](Job& job) {
    if (rng() % 12 == 0) {
      job.rr_error = true;
      job.rr_reason = 1 + rng() % 3;
    }
  };
  unsigned sent = 0;
  while (sent < 300) {
    const unsigned q = rng() % kQueues;
    const unsigned tag = 0x7000 + sent;
    const ctx_ref::Descriptor d = rng() % 3 ? valid_decode(rng, random_k(rng), tag)
                                            : to_desc(valid_db_job(rng, random_n(rng), false, tag));
    if (bench.submit(q, d)) sent++;
    if (rng() % 150 == 0) bench.abort(rng() % kQueues);
    bench.step();
  }
  bench.run_until_drained(400000);
}

// Every N that is a multiple of 4 from 24 to 2,400, as a decode and as an encode job
void test_db_every_n(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  std::vector<ctx_ref::Descriptor> cases;
  for (unsigned n = 24; n <= 2400; n += 4) {
    for (unsigned encode = 0; encode < 2; encode++) {
      mct::Job job = valid_db_job(rng, n % 7 ? n : 24, encode, 0xE000 + cases.size());
      if (n % 7 == 0) {
        job.k = n;
        job.e = mct::db_coded_length(n, mct::puncturing(job));
      }
      cases.push_back(to_desc(job));
      expect_model(bench, cases.back(), n % 7 ? 0 : mct::kReasonDbN, "N=" + std::to_string(n));
    }
  }
  fill(bench, rng, cases.size(), [&](unsigned i) { return cases[i]; });
}

// Every code rate of the specification's table, with its E, one E off and random sizes
void test_db_rates(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  std::vector<ctx_ref::Descriptor> cases;
  for (const DbRate& rate : kDbRates) {
    for (unsigned variant = 0; variant < 8; variant++) {
      const unsigned n = variant < 4 ? 752 : random_n(rng);
      mct::Job job = valid_db_job(rng, n, variant % 2, 0xB000 + cases.size());
      set_rate(job, rate);
      if (n == 752 && job.e != rate.e_752) {
        bench.fail(std::string("model E at rate ") + rate.name + " is " + std::to_string(job.e));
      }
      if (variant == 3) job.e += 2;
      cases.push_back(to_desc(job));
      expect_model(bench, cases.back(), variant == 3 ? mct::kReasonDbE : 0,
                   std::string("rate ") + rate.name);
    }
  }
  fill(bench, rng, cases.size(), [&](unsigned i) { return cases[i]; });
}

// Valid duo-binary descriptors with a few random bits flipped, the code bit included
void test_db_random_words(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  fill(bench, rng, 200, [&](unsigned i) {
    const mct::Job job = valid_db_job(rng, random_n(rng), rng() % 3 == 0, 0xC000 + i);
    ctx_ref::Words extra{};
    ctx_ref::Words words = to_desc(job).pack();
    for (unsigned flips = rng() % 3; flips > 0; flips--) words[rng() % 16] ^= 1u << (rng() % 32);
    if (rng() % 8 == 0) words[0] ^= 1u << 13;
    return ctx_ref::unpack(words);
  });
}

// Duo-binary and LTE jobs of both ops side by side, with aborts, errors and table changes
void test_db_mixed(Bench& bench, std::mt19937_64& rng) {
  decode_reports(bench, rng);
  bench.change_tables = true;
  bench.rr_latency = 120;
  bench.dec_latency = 120;
  bench.enc_latency = 120;
  bench.on_rr_job = [&](Job& job) {
    if (rng() % 10 == 0) {
      job.rr_error = true;
      job.rr_reason = 1 + rng() % 3;
    }
  };
  unsigned sent = 0;
  while (sent < 400) {
    const unsigned q = rng() % kQueues;
    const unsigned tag = 0xD000 + sent;
    ctx_ref::Descriptor d;
    const unsigned pick = rng() % 8;
    if (pick < 4) {
      d = to_desc(valid_db_job(rng, random_n(rng), pick == 3, tag));
    } else if (pick == 4) {
      mct::Job job = valid_db_job(rng, random_n(rng), rng() % 2, tag);
      ctx_ref::Words extra{};
      unsigned rule;
      do {
        rule = kDbOrder[rng() % kDbRules];
      } while (job.op == mct::kOpEncode && decode_only(rule));
      break_db_rule(rng, rule, job, extra);
      d = to_desc(job, extra);
    } else {
      d = pick == 5 ? valid_encode(rng, random_k(rng), tag) : valid_decode(rng, random_k(rng), tag);
    }
    if (bench.submit(q, d)) sent++;
    if (rng() % 60 == 0) bench.abort(rng() % kQueues);
    bench.step();
  }
  bench.run_until_drained(400000);
  if (bench.db_decode_ok() == 0) {
    bench.fail("no duo-binary decode completed with status OK");
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->errorLimit(1000000);
  std::vector<std::pair<const char*, Test>> tests = {
      {"reasons", test_reasons},
      {"qpp_pairs", test_qpp_pairs},
      {"harq_alignment", test_harq_alignment},
      {"random_words", test_random_words},
      {"every_k", test_every_k},
      {"fetch_errors", test_fetch_errors},
      {"dma_errors", test_dma_errors},
      {"tables", test_tables},
      {"mixed_backpressure", test_mixed_backpressure},
      {"encode_jobs", test_encode_jobs},
      {"encode_beside_decode", test_encode_beside_decode},
      {"error_beside_decode", test_error_beside_decode},
      {"abort_waiting", test_abort_waiting},
      {"abort_in_rr", test_abort_in_rr},
      {"abort_encode", test_abort_encode},
      {"abort_shadow", test_abort_shadow},
      {"abort_stages", test_abort_stages},
      {"flush", test_flush},
      {"flush_random", test_flush_random},
      {"early_stop", test_early_stop},
      {"db_reasons", test_db_reasons},
      {"db_sizes", test_db_sizes},
      {"db_every_n", test_db_every_n},
      {"db_rates", test_db_rates},
      {"db_random_words", test_db_random_words},
      {"db_mixed", test_db_mixed},
      {"group_rule", test_group_rule},
      {"results_any_order", test_results_any_order},
  };
  if (!every_k(false).empty()) tests.push_back({"every_k_beyond_pool", test_every_k_beyond_pool});
  const char* only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : nullptr;
  Stats stats;
  uint64_t seed = 1;
  for (const auto& [name, body] : tests) {
    seed++;
    if (only) {
      // A trailing * selects the tests with that prefix
      const std::string pattern(only);
      const bool prefix = !pattern.empty() && pattern.back() == '*';
      const std::string stem = prefix ? pattern.substr(0, pattern.size() - 1) : pattern;
      if (prefix ? std::string(name).rfind(stem, 0) != 0 : stem != name) continue;
    }
    std::mt19937_64 rng(seed * 7919);
    Bench bench(seed);
    if (std::getenv("CTX_TB_PRINT_ALL")) bench.print_limit = 1 << 30;
    bench.reset();
    try {
      body(bench, rng);
    } catch (const Hang&) {
      // Already counted as a failure; the next test starts from a fresh bench
    }
    const bool ok = bench.failures() == 0 && bench.completed() > 0;
    if (ok) {
      std::printf("PASS %s (%u completions)\n", name, bench.completed());
      stats.passed++;
    } else {
      std::printf("FAIL %s: %d mismatches, %u completions\n", name, bench.failures(),
                  bench.completed());
      stats.failed++;
    }
  }
  std::printf("%d passed, %d failed\n", stats.passed, stats.failed);
  return stats.failed ? 1 : 0;
}
