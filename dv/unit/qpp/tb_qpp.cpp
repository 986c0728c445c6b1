// Address unit and network bench, checked against the QPP and ARP formulas evaluated directly
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "Vtb_qpp.h"
#include "verilated.h"

namespace {

constexpr int kSisoMax = 16;
constexpr int kIdW = 4;
constexpr int kKW = 13;
constexpr int kWindowSteps = 32;
constexpr int kDbNW = 12;
constexpr int kDbWindowSteps = 16;
constexpr int kEncCouples = 4;
constexpr int kEncLanes = 8;

#ifndef ARP_ENCODER
#define ARP_ENCODER 1
#endif

// Packed struct layouts, least significant field first
constexpr int kSeedSecondR = 0;
constexpr int kSeedSecondQ = kSeedSecondR + kKW;
constexpr int kSeedDeltaR = kSeedSecondQ + kIdW;
constexpr int kSeedDeltaQ = kSeedDeltaR + kKW;
constexpr int kSeedLaneC = kSeedDeltaQ + kIdW;
constexpr int kSeedLaneQ = kSeedLaneC + kSisoMax * kIdW;

constexpr int kArpIncrementR = 0;
constexpr int kArpIncrementQ = kArpIncrementR + kEncCouples * kDbNW;
constexpr int kArpLaneQ = kArpIncrementQ + kEncCouples * kIdW;
constexpr int kArpBits = kArpLaneQ + kSisoMax * kIdW;

constexpr int kStateLaneQ = 0;
constexpr int kStateDeltaR = kStateLaneQ + kSisoMax * kIdW;
constexpr int kStateDeltaQ = kStateDeltaR + kKW;
constexpr int kStateRem = kStateDeltaQ + kIdW;
constexpr int kStateStep = kStateRem + kKW;
constexpr int kStateBits = kStateStep + kKW;
constexpr int kStateWords = (kStateBits + 31) / 32;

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

uint64_t field(uint64_t packed, int low, int width) { return (packed >> low) & ((1ull << width) - 1); }

struct Job {
  int k;
  int f1;
  int f2;
  int p;
  bool interleave;
  int m() const { return k / p; }
  int64_t pi(int64_t x) const {
    if (!interleave) return x;
    return (int64_t(f1) * x + int64_t(f2) * x % k * x) % k;
  }
};

bool is_permutation_pair(int k, int f1, int f2) {
  if (std::gcd(f1, k) != 1) return false;
  int rest = k;
  for (int prime = 2; prime <= rest; prime++) {
    if (rest % prime) continue;
    if (f2 % prime) return false;
    while (rest % prime == 0) rest /= prime;
  }
  return true;
}

// Duo-binary interleaver: couple j goes to (P0·j + Q(j mod 4) + 1) mod N
struct ArpJob {
  int n;
  int p0;
  int p1;
  int p2;
  int p3;
  int p = 1;
  bool interleave = true;
  int m() const { return n / p; }
  int64_t q(int c) const {
    switch (c) {
      case 1: return n / 2 + p1;
      case 2: return p2;
      case 3: return n / 2 + p3;
      default: return 0;
    }
  }
  int64_t pi(int64_t j) const {
    if (!interleave) return j;
    return (int64_t(p0) * j + q(int(j % 4)) + 1) % n;
  }
  // Step from couple j to j + 1 for j mod 4 = c
  int64_t increment(int c) const {
    if (!interleave) return 1;
    return ((p0 + q((c + 1) % 4) - q(c)) % n + 2 * int64_t(n)) % n;
  }
  std::string name() const {
    return "N=" + std::to_string(n) + " P0..P3=" + std::to_string(p0) + "," + std::to_string(p1) + "," +
           std::to_string(p2) + "," + std::to_string(p3);
  }
};

// The validation rule of the mode
bool arp_rule_accepts(const ArpJob& job) {
  const int n = job.n;
  if (job.p0 >= n || job.p1 >= n || job.p2 >= n || job.p3 >= n) return false;
  if (std::gcd(job.p0, n / 4) != 1) return false;
  bool used[4] = {false, false, false, false};
  for (int c = 0; c < 4; c++) {
    int cls = int((int64_t(job.p0) * c + job.q(c) + 1) % 4);
    if (used[cls]) return false;
    used[cls] = true;
  }
  return true;
}

bool arp_is_permutation(const ArpJob& job) {
  std::vector<bool> hit(job.n, false);
  for (int j = 0; j < job.n; j++) {
    int64_t value = job.pi(j);
    if (hit[value]) return false;
    hit[value] = true;
  }
  return true;
}

// Lane counts of the mode: 4P divides N and sub-blocks have at least 16 couples
std::vector<int> arp_lane_counts(int n, int lanes) {
  std::vector<int> counts;
  for (int p = 1; p <= lanes; p++) {
    if (n % (4 * p) == 0 && n / p >= kDbWindowSteps) counts.push_back(p);
  }
  return counts;
}

class Bench {
 public:
  explicit Bench(int lanes) : lanes_(lanes), top_(std::make_unique<Vtb_qpp>()), rng_(12345) {
    top_->clk = 0;
    top_->rst_n = 0;
    clear_commands();
    top_->eval();
    tick();
    tick();
    top_->rst_n = 1;
    tick();
  }

  int lanes() const { return lanes_; }
  int bank_words() const { return top_->bank_words; }

  // Later runs serve block lanes base to base + lanes - 1, as one segment of a packed decoder does
  void set_lane_base(int base) { lane_base_ = base; }

  // One configuration: forward over the lane, backward over every window and once over the lane
  bool run(const Job& job) {
    errors_ = 0;
    job_ = job;
    configure();
    const int m = job.m();
    const int windows = m / kWindowSteps;
    std::vector<int> window_end;
    for (int w = 0; w < windows; w++) {
      int start = w * kWindowSteps;
      int length = (w == windows - 1) ? m - start : kWindowSteps;
      window_end.push_back(start + length - 2);
    }
    std::vector<std::vector<uint32_t>> saved(windows);

    // Forward pass with both networks
    top_->cmd_init = 1;
    tick();
    clear_commands();
    net_pending_ = false;
    int next_window = 0;
    for (int t = 0; t < m; t += 2) {
      check_outputs(t);
      if (lane_base_ == 0) drive_networks(t);
      if (next_window < windows && t == window_end[next_window]) {
        saved[next_window] = read_state();
        next_window++;
      }
      top_->cmd_forward = (t + 2 < m);
      tick();
      check_networks();
      top_->cmd_forward = 0;
    }
    stop_networks();

    // Turn round without a load
    for (int t = m - 2; t >= 0 && t >= m - 2 - 2 * kWindowSteps; t -= 2) {
      check_outputs(t);
      top_->cmd_backward = (t > 0);
      tick();
      top_->cmd_backward = 0;
    }

    // Backward over each window from its saved end state
    for (int w = 0; w < windows; w++) {
      load_state(saved[w]);
      int start = w * kWindowSteps;
      for (int t = window_end[w]; t >= start; t -= 2) {
        check_outputs(t);
        top_->cmd_backward = (t > start);
        tick();
        top_->cmd_backward = 0;
      }
    }

    // Backward over the whole lane, then forward again from the start state
    load_state(saved[windows - 1]);
    for (int t = m - 2; t >= 0; t -= 2) {
      check_outputs(t);
      top_->cmd_backward = (t > 0);
      tick();
      top_->cmd_backward = 0;
    }
    for (int t = 0; t < 2 * kWindowSteps && t < m; t += 2) {
      check_outputs(t);
      top_->cmd_forward = 1;
      tick();
      top_->cmd_forward = 0;
    }
    return errors_ == 0;
  }

  // ARP lanes: forward over the lane, then backward passes with window reloads as for run()
  bool run_arp(const ArpJob& job, const std::vector<int64_t>& first = {}) {
    errors_ = 0;
    arp_ = job;
    configure_arp();
    const int m = job.m();
    const int windows = m / kDbWindowSteps;
    std::vector<int> window_end;
    for (int w = 0; w < windows; w++) {
      int start = w * kDbWindowSteps;
      int length = (w == windows - 1) ? m - start : kDbWindowSteps;
      window_end.push_back(start + length - 1);
    }
    std::vector<std::vector<uint32_t>> saved(windows);

    // Forward pass, which must visit every couple once
    top_->cmd_init = 1;
    tick();
    clear_commands();
    std::vector<bool> visited(job.n, false);
    int next_window = 0;
    for (int j = 0; j < m; j++) {
      check_arp(j);
      if (lane_base_ == 0) mark_visited(visited, j);
      if (j < int(first.size())) {
        int64_t got = int64_t(field(top_->sub_even, kIdW * 0, kIdW)) * m + top_->row_even;
        if (got != first[j]) report_arp("worked couple", j, 0, got, first[j]);
      }
      if (next_window < windows && j == window_end[next_window]) {
        saved[next_window] = read_state();
        next_window++;
      }
      top_->cmd_forward = (j + 1 < m);
      tick();
      top_->cmd_forward = 0;
    }
    for (int value = 0; value < job.n && lane_base_ == 0; value++) {
      if (!visited[value]) report_arp("couple not visited", -1, -1, value, -1);
    }

    // Turn round without a load
    for (int j = m - 1; j >= 0 && j >= m - 1 - 2 * kDbWindowSteps; j--) {
      check_arp(j);
      top_->cmd_backward = (j > 0);
      tick();
      top_->cmd_backward = 0;
    }

    // Backward over each window from its saved end state, with an idle cycle now and then
    for (int w = 0; w < windows; w++) {
      load_state(saved[w]);
      int start = w * kDbWindowSteps;
      for (int j = window_end[w]; j >= start; j--) {
        check_arp(j);
        if (j % 5 == 2) {
          tick();
          check_arp(j);
        }
        top_->cmd_backward = (j > start);
        tick();
        top_->cmd_backward = 0;
      }
    }

    // Backward over the whole lane, then forward again from the start state
    load_state(saved[windows - 1]);
    for (int j = m - 1; j >= 0; j--) {
      check_arp(j);
      top_->cmd_backward = (j > 0);
      tick();
      top_->cmd_backward = 0;
    }
    for (int j = 0; j < 2 * kDbWindowSteps && j < m; j++) {
      check_arp(j);
      top_->cmd_forward = 1;
      tick();
      top_->cmd_forward = 0;
    }
    return errors_ == 0;
  }

  // Encoder mode: four couples a cycle over the whole block
  bool run_arp_encoder(const ArpJob& job, const std::vector<int64_t>& first = {}) {
    errors_ = 0;
    arp_ = job;
    arp_.p = 1;
    top_->enc_cfg_code = 1;
    top_->enc_cfg_k = job.n;
    set_arp_seed(top_->enc_cfg_arp.data(), arp_);
    tick();
    top_->enc_cmd_init = 1;
    tick();
    top_->enc_cmd_init = 0;
    std::vector<bool> visited(job.n, false);
    for (int j = 0; j < job.n / kEncCouples; j++) {
      check_encoder(j, first, &visited);
      // An idle cycle now and then must hold the positions
      if (j % 7 == 3) {
        tick();
        check_encoder(j, first, nullptr);
      }
      top_->enc_cmd_forward = 1;
      tick();
      top_->enc_cmd_forward = 0;
    }
    for (int value = 0; value < job.n; value++) {
      if (!visited[value]) report_arp("encoder couple not visited", -1, -1, value, -1);
    }
    return errors_ == 0;
  }

 private:
  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  void clear_commands() {
    top_->enc_cmd_init = 0;
    top_->enc_cmd_forward = 0;
    top_->cmd_init = 0;
    top_->cmd_load = 0;
    top_->cmd_forward = 0;
    top_->cmd_backward = 0;
  }

  void report(const char* what, int t, int lane, int64_t got, int64_t want) {
    errors_++;
    if (printed_++ < 20) {
      std::printf("  mismatch K=%d f1=%d f2=%d P=%d %s t=%d lane %d: got %lld, want %lld\n",
                  job_.k, job_.f1, job_.f2, job_.p, job_.interleave ? "interleaved" : "natural",
                  t, lane, (long long)got, (long long)want);
    }
  }

  void report_arp(const char* what, int j, int lane, int64_t got, int64_t want) {
    errors_++;
    if (printed_++ < 20) {
      std::printf("  mismatch %s P=%d %s %s j=%d lane %d: got %lld, want %lld\n", arp_.name().c_str(), arp_.p,
                  arp_.interleave ? "interleaved" : "natural", what, j, lane, (long long)got, (long long)want);
    }
  }

  // ARP seeds from their definitions
  template <typename T>
  static void set_arp_seed(T* words, const ArpJob& job) {
    const int m = job.m();
    set_bits(words, 0, kArpBits, 0);
    for (int lane = 0; lane < job.p; lane++) {
      set_bits(words, kArpLaneQ + kIdW * lane, kIdW, (int64_t(lane) * job.p0) % job.p);
    }
    for (int c = 0; c < kEncCouples; c++) {
      int64_t increment = job.increment(c);
      set_bits(words, kArpIncrementQ + kIdW * c, kIdW, increment / m);
      set_bits(words, kArpIncrementR + kDbNW * c, kDbNW, increment % m);
    }
  }

  void configure_arp() {
    top_->cfg_k = arp_.n;
    top_->cfg_p = arp_.p;
    top_->cfg_m = arp_.m();
    top_->cfg_interleave = arp_.interleave;
    top_->cfg_lane_base = lane_base_;
    top_->cfg_code = 1;
    set_bits(top_->cfg_seed.data(), 0, kSeedLaneQ + kSisoMax * kIdW, 0);
    set_arp_seed(top_->cfg_arp.data(), arp_);
    tick();
  }

  // Row, sub-blocks, parity and state against pi evaluated directly
  void check_arp(int j) {
    const int m = arp_.m();
    const uint64_t step = get_bits(top_->state.data(), kStateStep, kKW);
    if (step != uint64_t(j)) report_arp("step", j, -1, step, j);
    const int64_t head = arp_.pi(j);
    if (top_->row_even != head % m) report_arp("row even", j, -1, top_->row_even, head % m);
    if (top_->row_odd != head % m) report_arp("row odd", j, -1, top_->row_odd, head % m);
    if (top_->couple_odd != head % 2) report_arp("parity", j, -1, top_->couple_odd, head % 2);
    std::vector<bool> bank_used(bank_count(), false);
    for (int lane = 0; lane < lanes_ && lane_base_ + lane < arp_.p; lane++) {
      int64_t value = arp_.pi(int64_t(lane_base_ + lane) * m + j);
      uint64_t sub_even = field(top_->sub_even, kIdW * lane, kIdW);
      uint64_t sub_odd = field(top_->sub_odd, kIdW * lane, kIdW);
      if (value % m != head % m) report_arp("common remainder", j, lane, value % m, head % m);
      if (value % 2 != head % 2) report_arp("common parity", j, lane, value % 2, head % 2);
      if (int64_t(sub_even) != value / m) report_arp("sub even", j, lane, sub_even, value / m);
      if (int64_t(sub_odd) != value / m) report_arp("sub odd", j, lane, sub_odd, value / m);
      int bank = int((top_->row_even + sub_even) % bank_count());
      if (bank_used[bank]) report_arp("bank conflict", j, lane, bank, -1);
      bank_used[bank] = true;
    }
  }

  void check_encoder(int j, const std::vector<int64_t>& first, std::vector<bool>* visited) {
    for (int c = 0; c < kEncCouples; c++) {
      int couple = kEncCouples * j + c;
      int64_t want = arp_.pi(couple);
      int64_t got = int64_t(get_bits(top_->enc_state.data(), kKW * c, kKW));
      if (got != want) report_arp("encoder couple", couple, c, got, want);
      int64_t odd = (top_->enc_couple_odd >> c) & 1;
      if (odd != want % 2) report_arp("encoder parity", couple, c, odd, want % 2);
      if (couple < int(first.size()) && got != first[couple]) report_arp("worked couple", couple, c, got, first[couple]);
      if (visited == nullptr) continue;
      if (got >= arp_.n || (*visited)[got]) {
        report_arp("encoder couple out of range or twice", couple, c, got, -1);
        continue;
      }
      (*visited)[got] = true;
    }
  }

  void mark_visited(std::vector<bool>& visited, int j) {
    const int m = arp_.m();
    for (int lane = 0; lane < arp_.p; lane++) {
      int64_t value = int64_t(field(top_->sub_even, kIdW * lane, kIdW)) * m + top_->row_even;
      if (value >= arp_.n || visited[value]) {
        report_arp("couple out of range or twice", j, lane, value, -1);
        continue;
      }
      visited[value] = true;
    }
  }

  // Seeds from their definitions
  void configure() {
    const int k = job_.k;
    const int p = job_.p;
    const int m = job_.m();
    top_->cfg_k = k;
    top_->cfg_p = p;
    top_->cfg_m = m;
    top_->cfg_interleave = job_.interleave;
    top_->cfg_lane_base = lane_base_;
    top_->cfg_code = 0;
    set_bits(top_->cfg_arp.data(), 0, kArpBits, 0);
    set_bits(top_->cfg_seed.data(), 0, kSeedLaneQ + kSisoMax * kIdW, 0);
    if (job_.interleave) {
      for (int lane = 0; lane < p; lane++) {
        set_bits(top_->cfg_seed.data(), kSeedLaneQ + kIdW * lane, kIdW, job_.pi(int64_t(lane) * m) / m);
        set_bits(top_->cfg_seed.data(), kSeedLaneC + kIdW * lane, kIdW, (2 * int64_t(job_.f2) * lane) % p);
      }
      int64_t delta = (int64_t(job_.f1) + job_.f2) % k;
      int64_t second = (2 * int64_t(job_.f2)) % k;
      set_bits(top_->cfg_seed.data(), kSeedDeltaQ, kIdW, delta / m);
      set_bits(top_->cfg_seed.data(), kSeedDeltaR, kKW, delta % m);
      set_bits(top_->cfg_seed.data(), kSeedSecondQ, kIdW, second / m);
      set_bits(top_->cfg_seed.data(), kSeedSecondR, kKW, second % m);
    }
    // The unit needs one cycle to take up a new configuration
    tick();
  }

  std::vector<uint32_t> read_state() {
    return std::vector<uint32_t>(top_->state.data(), top_->state.data() + kStateWords);
  }

  void load_state(const std::vector<uint32_t>& state) {
    for (int word = 0; word < kStateWords; word++) top_->load_state[word] = state[word];
    top_->cmd_load = 1;
    tick();
    top_->cmd_load = 0;
  }

  // A slice of a block with more lanes than the unit sits in a larger group of banks
  int bank_count() const { return lane_base_ == 0 ? lanes_ : kSisoMax; }

  int expected_bank(int lane, int t) const {
    const int m = job_.m();
    int64_t value = job_.pi(int64_t(lane_base_ + lane) * m + t);
    return int((value % m / 2 + value / m) % bank_count());
  }

  // Rows, sub-blocks and the state against pi evaluated directly
  void check_outputs(int t) {
    const int m = job_.m();
    const uint64_t step = get_bits(top_->state.data(), kStateStep, kKW);
    if (step != uint64_t(t)) report("step", t, -1, step, t);
    for (int half = 0; half < 2; half++) {
      int offset = t + half;
      int64_t head = job_.pi(offset);
      int row = int(half ? top_->row_odd : top_->row_even);
      if (row != head % m / 2) report(half ? "row odd" : "row even", t, -1, row, head % m / 2);
      std::vector<bool> bank_used(bank_count(), false);
      for (int lane = 0; lane < lanes_ && lane_base_ + lane < job_.p; lane++) {
        int64_t value = job_.pi(int64_t(lane_base_ + lane) * m + offset);
        uint64_t sub = field(half ? top_->sub_odd : top_->sub_even, kIdW * lane, kIdW);
        if (value % m != head % m) report("common remainder", t, lane, value % m, head % m);
        if (int64_t(sub) != value / m) report(half ? "sub odd" : "sub even", t, lane, sub, value / m);
        int bank = expected_bank(lane, offset);
        if (bank_used[bank]) report("bank conflict", t, lane, bank, -1);
        bank_used[bank] = true;
      }
    }
  }

  void drive_networks(int t) {
    std::uniform_int_distribution<int> data(0, 0xffff);
    top_->lane_valid = (1u << job_.p) - 1;
    for (int lane = 0; lane < lanes_; lane++) {
      bank_data_[lane] = data(rng_);
      lane_data_[lane] = data(rng_);
    }
    for (int lane = 0; lane < lanes_; lane++) {
      set_lane_field(top_->bank_data, lane, bank_data_[lane]);
      set_lane_field(top_->lane_data, lane, lane_data_[lane]);
    }
    net_step_ = t;
    net_pending_ = true;
  }

  void stop_networks() {
    top_->lane_valid = 0;
    net_pending_ = false;
  }

  template <typename T>
  static void set_lane_field(T& packed, int lane, uint64_t value) {
    if constexpr (sizeof(T) <= sizeof(uint64_t)) {
      uint64_t mask = 0xffffull << (16 * lane);
      packed = T((uint64_t(packed) & ~mask) | (value << (16 * lane)));
    } else {
      set_bits(packed.data(), 16 * lane, 16, value);
    }
  }

  template <typename T>
  static uint64_t lane_field(const T& packed, int lane) {
    if constexpr (sizeof(T) <= sizeof(uint64_t)) {
      return (uint64_t(packed) >> (16 * lane)) & 0xffff;
    } else {
      return get_bits(packed.data(), 16 * lane, 16);
    }
  }

  // Gather output i holds the even bank of lane i, scatter output d the odd lane aimed at d
  void check_networks() {
    if (!net_pending_) return;
    for (int lane = 0; lane < lanes_; lane++) {
      bool valid = lane < job_.p;
      bool got_valid = (top_->gather_valid >> lane) & 1;
      if (got_valid != valid) report("gather valid", net_step_, lane, got_valid, valid);
      if (valid) {
        int bank = expected_bank(lane, net_step_);
        uint64_t got = lane_field(top_->gather_data, lane);
        if (got != bank_data_[bank]) report("gather data", net_step_, lane, got, bank_data_[bank]);
      }
    }
    std::vector<int> source(lanes_, -1);
    for (int lane = 0; lane < job_.p; lane++) source[expected_bank(lane, net_step_ + 1)] = lane;
    for (int bank = 0; bank < lanes_; bank++) {
      bool valid = source[bank] >= 0;
      bool got_valid = (top_->scatter_valid >> bank) & 1;
      if (got_valid != valid) report("scatter valid", net_step_, bank, got_valid, valid);
      if (valid) {
        uint64_t got = lane_field(top_->scatter_data, bank);
        if (got != lane_data_[source[bank]]) report("scatter data", net_step_, bank, got, lane_data_[source[bank]]);
      }
    }
  }

  int lanes_;
  std::unique_ptr<Vtb_qpp> top_;
  std::mt19937 rng_;
  Job job_{};
  ArpJob arp_{};
  int lane_base_ = 0;
  int errors_ = 0;
  int printed_ = 0;
  bool net_pending_ = false;
  int net_step_ = 0;
  uint64_t bank_data_[kSisoMax] = {};
  uint64_t lane_data_[kSisoMax] = {};
};

// Any S consecutive rows of one sub-block map to distinct banks
bool rows_hit_distinct_banks(int lanes, int p, int m) {
  for (int sub = 0; sub < p; sub++) {
    for (int first = 0; first + lanes <= m / 2; first++) {
      std::vector<bool> used(lanes, false);
      for (int row = first; row < first + lanes; row++) {
        int bank = (row + sub) % lanes;
        if (used[bank]) return false;
        used[bank] = true;
      }
    }
  }
  return true;
}

int lanes_for(int k, int lanes) {
  int best = 1;
  for (int p = 1; p <= lanes; p++) {
    if (k % (2 * p) == 0 && k / p >= 32) best = p;
  }
  return best;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench(LANES);
  const int lanes = bench.lanes();
  std::mt19937 rng(2024);
  // Results are grouped into a few named tests, each naming its first failing case
  struct Group {
    const char* name;
    int runs = 0;
    int failures = 0;
    std::string first;
  };
  std::vector<Group> groups = {{"pairs"},          {"interleaved"},     {"natural"},
                               {"row_banks"},      {"lane_counts"},     {"bank_capacity"},
                               {"arp_validation"}, {"arp_interleaved"}, {"arp_natural"},
                               {"arp_lane_counts"}, {"arp_worked"},     {"lte_after_arp"},
                               {"lane_base"}};
  if (ARP_ENCODER) groups.push_back({"arp_encoder"});
  enum {
    kArpValidation = 6,
    kArpInterleaved,
    kArpNatural,
    kArpLaneCounts,
    kArpWorked,
    kLteAfterArp,
    kLaneBase,
    kArpEncoder
  };
  auto count = [&](int group, bool ok, const std::string& name) {
    groups[group].runs++;
    if (!ok && groups[group].failures++ == 0) groups[group].first = name;
  };

  // Pairs from the LTE table, then one random valid pair for every K
  std::vector<Job> pairs = {
      {40, 3, 10}, {48, 7, 12}, {56, 19, 42}, {64, 7, 16}, {72, 7, 18}, {80, 11, 20},
      {88, 5, 22}, {96, 11, 24}, {104, 7, 26}, {112, 41, 84}, {120, 103, 90}, {128, 15, 32},
      {1024, 31, 64}, {6144, 263, 480},
  };
  const size_t lte_pairs = pairs.size();
  for (int k = 40; k <= 6144; k += 8) {
    std::uniform_int_distribution<int> pick(1, k - 1);
    int f1;
    int f2;
    do {
      f1 = pick(rng) | 1;
      f2 = pick(rng) & ~1;
    } while (f1 >= k || f2 == 0 || !is_permutation_pair(k, f1, f2));
    pairs.push_back({k, f1, f2});
  }

  // Every P for the table pairs, the ends of the range and every fourth K, otherwise the decoder's own P
  std::vector<bool> p_seen(lanes + 1, false);
  int max_word = 0;
  for (const Job& pair : pairs) {
    std::string name = "K=" + std::to_string(pair.k) + " f1=" + std::to_string(pair.f1) +
                       " f2=" + std::to_string(pair.f2);
    const bool table = &pair < &pairs[lte_pairs];
    const bool every_p = table || pair.k >= 6000 || (pair.k / 8) % 4 == 1;
    const int own_p = lanes_for(pair.k, lanes);
    count(0, is_permutation_pair(pair.k, pair.f1, pair.f2), name);
    for (int p = 1; p <= lanes; p++) {
      if (pair.k % (2 * p) != 0 || pair.k / p < 32) continue;
      if (!every_p && p != own_p) continue;
      std::string label = name + " P=" + std::to_string(p);
      Job job = pair;
      job.p = p;
      job.interleave = true;
      count(1, bench.run(job), label);
      // Natural order does not depend on the pair, so one pair per K is enough
      if (!table) {
        job.interleave = false;
        count(2, bench.run(job), label);
      }
      count(3, rows_hit_distinct_banks(lanes, p, job.m()), label);
      p_seen[p] = true;
    }
    int rows = pair.k / own_p / 2;
    int word = (rows - 1) / lanes * own_p + own_p - 1;
    if (word > max_word) max_word = word;
  }
  for (int p = 1; p <= lanes; p++) count(4, p_seen[p], "P=" + std::to_string(p) + " not exercised");

  // Bank size against the largest word index of the build
  count(5, max_word < bench.bank_words(),
        "word index " + std::to_string(max_word) + " in banks of " + std::to_string(bench.bank_words()));

  // ARP: every N of the mode with random valid P0..P3, more sets for short blocks
  std::vector<ArpJob> arp_jobs;
  for (int n = 24; n <= 2400; n += 4) {
    if (n % 7 == 0) continue;
    std::uniform_int_distribution<int> pick(0, n - 1);
    for (int set = 0; set < (n <= 100 ? 4 : 1); set++) {
      ArpJob job{n, 0, 0, 0, 0};
      do {
        job.p0 = pick(rng);
        job.p1 = pick(rng);
        job.p2 = pick(rng);
        job.p3 = pick(rng);
      } while (!arp_rule_accepts(job));
      arp_jobs.push_back(job);
    }
  }

  // The validation rule against a brute-force check, on valid sets and on random ones
  for (const ArpJob& job : arp_jobs) count(kArpValidation, arp_is_permutation(job), job.name() + " not a permutation");
  for (int trial = 0; trial < 20000; trial++) {
    std::uniform_int_distribution<int> size(6, 600);
    int n = 4 * size(rng);
    std::uniform_int_distribution<int> pick(0, n - 1);
    ArpJob job{n, pick(rng), pick(rng), pick(rng), pick(rng)};
    if (trial % 4 == 0) job.p0 |= 1;
    count(kArpValidation, arp_rule_accepts(job) == arp_is_permutation(job), job.name() + " rule disagrees");
  }

  // Worked examples: pi(0..3) of N = 48 by hand, and a set with an even P0 that a gcd with N would refuse
  const ArpJob worked48{48, 13, 24, 0, 24};
  const std::vector<int64_t> worked48_first = {1, 14, 27, 40};
  const ArpJob even36{36, 2, 1, 2, 3};
  count(kArpWorked, arp_rule_accepts(worked48) && arp_is_permutation(worked48), worked48.name() + " refused");
  count(kArpWorked, arp_rule_accepts(even36) && arp_is_permutation(even36), even36.name() + " refused");
  for (int j = 0; j < 4; j++) {
    count(kArpWorked, worked48.pi(j) == worked48_first[j], worked48.name() + " formula");
  }
  for (const ArpJob& example : {worked48, even36}) {
    for (int p : arp_lane_counts(example.n, lanes)) {
      ArpJob job = example;
      job.p = p;
      count(kArpWorked, bench.run_arp(job, p == 1 && example.n == 48 ? worked48_first : std::vector<int64_t>{}),
            job.name() + " P=" + std::to_string(p));
    }
    if (ARP_ENCODER) {
      count(kArpEncoder, bench.run_arp_encoder(example, example.n == 48 ? worked48_first : std::vector<int64_t>{}),
            example.name() + " encoder");
    }
  }

  // Every lane count the mode allows, interleaved, and natural order for every fourth N
  std::vector<bool> arp_p_seen(lanes + 1, false);
  for (const ArpJob& base : arp_jobs) {
    for (int p : arp_lane_counts(base.n, lanes)) {
      ArpJob job = base;
      job.p = p;
      std::string label = job.name() + " P=" + std::to_string(p);
      count(kArpInterleaved, bench.run_arp(job), label);
      if ((base.n / 4) % 4 == 1) {
        job.interleave = false;
        count(kArpNatural, bench.run_arp(job), label);
      }
      arp_p_seen[p] = true;
    }
    if (ARP_ENCODER) count(kArpEncoder, bench.run_arp_encoder(base), base.name() + " encoder");
  }

  // P = 7 and 14 never occur, because N is not a multiple of 7
  std::vector<bool> arp_p_possible(lanes + 1, false);
  for (int n = 24; n <= 2400; n += 4) {
    if (n % 7 == 0) continue;
    for (int p : arp_lane_counts(n, lanes)) arp_p_possible[p] = true;
  }
  for (int p = 1; p <= lanes; p++) {
    if (arp_p_possible[p]) count(kArpLaneCounts, arp_p_seen[p], "P=" + std::to_string(p) + " not exercised");
  }

  // LTE jobs again after the duo-binary ones, on the same unit
  for (size_t index = 0; index < lte_pairs; index++) {
    Job job = pairs[index];
    job.p = lanes_for(job.k, lanes);
    job.interleave = true;
    count(kLteAfterArp, bench.run(job), "K=" + std::to_string(job.k));
  }

  // A unit that serves a slice of the block's lanes, at the lane bases that the segments of a packed
  // decoder give it (2 in the small build, 4, 8 and 12 in the large one)
  std::vector<ArpJob> arp_slices;
  for (const ArpJob& base : arp_jobs) {
    if (base.n % 64 == 0 && arp_slices.size() < 6) arp_slices.push_back(base);
  }
  for (int base : {2, 4, 8, 12}) {
    bench.set_lane_base(base);
    for (size_t index = 0; index < lte_pairs; index++) {
      for (int p = base + 1; p <= kSisoMax; p++) {
        if (pairs[index].k % (2 * p) != 0 || pairs[index].k / p < 32) continue;
        Job job = pairs[index];
        job.p = p;
        std::string label = "K=" + std::to_string(job.k) + " P=" + std::to_string(p) + " lane base " +
                            std::to_string(base);
        job.interleave = true;
        count(kLaneBase, bench.run(job), label);
        job.interleave = false;
        count(kLaneBase, bench.run(job), label + " natural");
      }
    }
    for (ArpJob job : arp_slices) {
      for (int p = base + 1; p <= kSisoMax; p++) {
        if (job.n % (4 * p) != 0 || job.n / p < kDbWindowSteps) continue;
        job.p = p;
        count(kLaneBase, bench.run_arp(job),
              job.name() + " P=" + std::to_string(p) + " lane base " + std::to_string(base));
      }
    }
  }
  bench.set_lane_base(0);

  int passed = 0;
  int failed = 0;
  for (const Group& group : groups) {
    bool ok = group.failures == 0 && group.runs > 0;
    (ok ? passed : failed)++;
    std::printf("%s qpp%d.%s: %d of %d cases failed%s%s\n", ok ? "PASS" : "FAIL", lanes, group.name,
                group.failures, group.runs, group.failures ? ", first " : "", group.first.c_str());
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
