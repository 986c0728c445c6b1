// Random-traffic testbench for the AXI DMA master
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vmct_axi_dma.h"

namespace {

constexpr int kBusBits = AXI_DATA_W;
constexpr int kBusBytes = kBusBits / 8;
constexpr int kClients = 4;
constexpr int kAddrBits = 40;
constexpr int kBeatsBits = 16;
constexpr int kMaxReadBursts = 32;
constexpr uint64_t kPage = 4096;

// Bit fields of Verilator signals, narrow or wide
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

// One bus beat as bytes
using Beat = std::vector<uint8_t>;

template <typename T>
Beat get_beat(const T& signal, int low_bit) {
  Beat beat(kBusBytes);
  for (int byte = 0; byte < kBusBytes; byte++) {
    beat[byte] = static_cast<uint8_t>(get_field(signal, low_bit + 8 * byte, 8));
  }
  return beat;
}

template <typename T>
void set_beat(T& signal, int low_bit, const Beat& beat) {
  for (int byte = 0; byte < kBusBytes; byte++) {
    set_field(signal, low_bit + 8 * byte, 8, beat[byte]);
  }
}

// Read regions hold a fixed pattern and are never written
uint8_t pattern_byte(uint64_t address) {
  uint64_t x = address * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x ^ (x >> 17));
}

struct ErrorRange {
  uint64_t low;
  uint64_t high;
  int resp;
};

int range_resp(const std::vector<ErrorRange>& ranges, uint64_t low, uint64_t high) {
  int worst = 0;
  for (const auto& range : ranges) {
    if (low < range.high && range.low < high) {
      worst = std::max(worst, range.resp);
    }
  }
  return worst;
}

struct Config {
  std::string name;
  uint64_t seed = 1;
  int latency_min = 2;
  int latency_max = 40;
  int ready_percent = 75;
  int rvalid_percent = 80;
  int client_ready_percent = 70;
  int requests = 150;
  int max_beats = 64;
  bool errors = false;
  bool expect_read_limit = false;
};

struct ReadBurst {
  int id;
  uint64_t address;
  int beats;
  int sent = 0;
  uint64_t ready_cycle;
};

struct WriteBurst {
  uint64_t address;
  int beats;
};

struct WriteBeat {
  Beat data;
  uint64_t strobe;
  bool last;
};

struct Request {
  uint64_t address;
  int beats;
};

struct ExpectedReadBeat {
  Beat data;
  bool last;
  int resp;
};

class Bench {
 public:
  explicit Bench(const Config& config) : config_(config), random_(config.seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmct_axi_dma>(context_.get());
    plan_traffic();
  }

  bool run(std::string& reason);

 private:
  // Traffic plan
  void plan_traffic();
  uint64_t read_base(int client) const { return 0x10'0000'0000ull + client * 0x100'0000ull; }
  uint64_t write_base(int client) const { return 0x80'0000'0000ull + client * 0x100'0000ull; }

  // One clock
  void drive_inputs();
  void sample_and_advance();
  bool fail(const std::string& text) {
    if (error_.empty()) {
      error_ = "cycle " + std::to_string(cycle_) + ": " + text;
    }
    return false;
  }

  int chance(int percent) { return static_cast<int>(random_() % 100) < percent; }
  int uniform(int low, int high) {
    return low + static_cast<int>(random_() % static_cast<uint64_t>(high - low + 1));
  }

  Config config_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmct_axi_dma> top_;
  uint64_t cycle_ = 0;
  std::string error_;

  // Clients
  std::deque<Request> read_plan_[kClients];
  std::deque<ExpectedReadBeat> read_expect_[kClients];
  std::deque<Request> write_plan_[kClients];
  std::deque<WriteBeat> write_data_[kClients];
  std::deque<int> write_expect_[kClients];
  bool read_ready_[kClients] = {};
  bool write_valid_[kClients] = {};
  int outstanding_requests_ = 0;
  uint64_t read_beats_checked_ = 0;
  uint64_t write_responses_checked_ = 0;
  uint64_t error_beats_checked_ = 0;
  uint64_t error_responses_checked_ = 0;

  // Memory side
  std::vector<ErrorRange> read_errors_;
  std::vector<ErrorRange> write_errors_;
  std::map<uint64_t, uint8_t> written_;
  std::map<uint64_t, uint8_t> expected_written_;
  std::deque<ReadBurst> read_bursts_[kClients];
  int reads_outstanding_ = 0;
  int reads_outstanding_max_ = 0;
  bool rvalid_ = false;
  int r_id_ = 0;
  std::deque<WriteBurst> write_bursts_;
  std::deque<WriteBeat> write_beats_;
  std::deque<std::pair<uint64_t, int>> b_queue_;
  bool bvalid_ = false;
  int bresp_ = 0;
  bool arready_ = false;
  bool awready_ = false;
  bool wready_ = false;

  // Stability of valid channels
  bool ar_waiting_ = false;
  uint64_t ar_last_ = 0;
  bool aw_waiting_ = false;
  uint64_t aw_last_ = 0;
  bool w_waiting_ = false;
  Beat w_last_data_;
};

void Bench::plan_traffic() {
  for (int client = 0; client < kClients; client++) {
    uint64_t next_write = write_base(client);
    for (int n = 0; n < config_.requests; n++) {
      int beats = chance(10) ? uniform(1, 600) : uniform(1, config_.max_beats);
      // Land some requests just before a 4 KB boundary
      uint64_t offset = static_cast<uint64_t>(uniform(0, 255)) * kPage;
      if (chance(40)) {
        offset += kPage - static_cast<uint64_t>(uniform(1, 8)) * kBusBytes;
      } else {
        offset += static_cast<uint64_t>(uniform(0, kPage / kBusBytes - 1)) * kBusBytes;
      }
      read_plan_[client].push_back({read_base(client) + offset, beats});

      int write_beats = chance(10) ? uniform(1, 300) : uniform(1, config_.max_beats);
      next_write += static_cast<uint64_t>(uniform(0, 20)) * kBusBytes;
      write_plan_[client].push_back({next_write, write_beats});
      next_write += static_cast<uint64_t>(write_beats) * kBusBytes;
    }
  }
  if (config_.errors) {
    for (int client = 0; client < kClients; client++) {
      for (int n = 0; n < 6; n++) {
        uint64_t low = read_base(client) + static_cast<uint64_t>(uniform(0, 255)) * kPage +
                       static_cast<uint64_t>(uniform(0, 60)) * 64;
        read_errors_.push_back({low, low + static_cast<uint64_t>(uniform(1, 40)) * kBusBytes,
                                uniform(2, 3)});
      }
      uint64_t span = write_plan_[client].back().address - write_base(client);
      for (int n = 0; n < 4; n++) {
        uint64_t low = write_base(client) + (random_() % span) / kBusBytes * kBusBytes;
        write_errors_.push_back({low, low + static_cast<uint64_t>(uniform(1, 30)) * kBusBytes,
                                 uniform(2, 3)});
      }
    }
  }
}

void Bench::drive_inputs() {
  auto& t = *top_;

  // Client requests
  for (int client = 0; client < kClients; client++) {
    bool read_valid = !read_plan_[client].empty();
    set_field(t.clients_dma_rd_req_valid, client, 1, read_valid);
    if (read_valid) {
      set_field(t.clients_dma_rd_req_addr, client * kAddrBits, kAddrBits,
                read_plan_[client].front().address);
      set_field(t.clients_dma_rd_req_beats, client * kBeatsBits, kBeatsBits,
                static_cast<uint64_t>(read_plan_[client].front().beats));
    }
    read_ready_[client] = chance(config_.client_ready_percent);
    set_field(t.clients_dma_rd_ready, client, 1, read_ready_[client]);

    bool write_req = !write_plan_[client].empty();
    set_field(t.clients_dma_wr_req_valid, client, 1, write_req);
    if (write_req) {
      set_field(t.clients_dma_wr_req_addr, client * kAddrBits, kAddrBits,
                write_plan_[client].front().address);
      set_field(t.clients_dma_wr_req_beats, client * kBeatsBits, kBeatsBits,
                static_cast<uint64_t>(write_plan_[client].front().beats));
    }

    // Write data valid, held once raised
    if (!write_valid_[client]) {
      write_valid_[client] = !write_data_[client].empty() && chance(config_.client_ready_percent);
    }
    set_field(t.clients_dma_wr_valid, client, 1, write_valid_[client]);
    if (write_valid_[client]) {
      const WriteBeat& beat = write_data_[client].front();
      set_beat(t.clients_dma_wr_data, client * kBusBits, beat.data);
      set_field(t.clients_dma_wr_strb, client * kBusBytes, kBusBytes, beat.strobe);
      set_field(t.clients_dma_wr_last, client, 1, beat.last);
    }
  }

  // Memory side
  arready_ = chance(config_.ready_percent);
  awready_ = chance(config_.ready_percent);
  wready_ = chance(config_.ready_percent);
  t.m_axi_arready = arready_;
  t.m_axi_awready = awready_;
  t.m_axi_wready = wready_;

  if (!rvalid_ && chance(config_.rvalid_percent)) {
    std::vector<int> ready_ids;
    for (int id = 0; id < kClients; id++) {
      if (!read_bursts_[id].empty() && read_bursts_[id].front().ready_cycle <= cycle_) {
        ready_ids.push_back(id);
      }
    }
    if (!ready_ids.empty()) {
      rvalid_ = true;
      r_id_ = ready_ids[random_() % ready_ids.size()];
    }
  }
  t.m_axi_rvalid = rvalid_;
  if (rvalid_) {
    const ReadBurst& burst = read_bursts_[r_id_].front();
    uint64_t address = burst.address + static_cast<uint64_t>(burst.sent) * kBusBytes;
    Beat data(kBusBytes);
    for (int byte = 0; byte < kBusBytes; byte++) {
      data[byte] = pattern_byte(address + byte);
    }
    t.m_axi_rid = r_id_;
    set_beat(t.m_axi_rdata, 0, data);
    t.m_axi_rresp = range_resp(read_errors_, address, address + kBusBytes);
    t.m_axi_rlast = burst.sent == burst.beats - 1;
  }

  if (!bvalid_ && !b_queue_.empty() && b_queue_.front().first <= cycle_ && chance(70)) {
    bvalid_ = true;
    bresp_ = b_queue_.front().second;
    b_queue_.pop_front();
  }
  t.m_axi_bvalid = bvalid_;
  t.m_axi_bresp = bresp_;
  t.m_axi_bid = 0;
}

void Bench::sample_and_advance() {
  auto& t = *top_;
  t.clk = 0;
  t.eval();

  // RREADY stays high outside reset
  if (!t.m_axi_rready) {
    fail("RREADY low outside reset");
  }

  // Valid and payload stability on AR, AW and W
  uint64_t ar_now = (static_cast<uint64_t>(t.m_axi_araddr) << 10) ^ (t.m_axi_arlen << 2) ^ t.m_axi_arid;
  if (ar_waiting_ && (!t.m_axi_arvalid || ar_now != ar_last_)) {
    fail("AR dropped or changed before ARREADY");
  }
  uint64_t aw_now = (static_cast<uint64_t>(t.m_axi_awaddr) << 10) ^ t.m_axi_awlen;
  if (aw_waiting_ && (!t.m_axi_awvalid || aw_now != aw_last_)) {
    fail("AW dropped or changed before AWREADY");
  }
  Beat w_now = get_beat(t.m_axi_wdata, 0);
  if (w_waiting_ && (!t.m_axi_wvalid || w_now != w_last_data_)) {
    fail("W dropped or changed before WREADY");
  }
  ar_waiting_ = t.m_axi_arvalid && !arready_;
  ar_last_ = ar_now;
  aw_waiting_ = t.m_axi_awvalid && !awready_;
  aw_last_ = aw_now;
  w_waiting_ = t.m_axi_wvalid && !wready_;
  w_last_data_ = w_now;

  // Idle must be low while any request is outstanding
  if (t.dma_regs_idle && outstanding_requests_ > 0) {
    fail("dma_regs_idle high with " + std::to_string(outstanding_requests_) +
         " requests outstanding");
  }

  // Client side handshakes
  for (int client = 0; client < kClients; client++) {
    if (get_field(t.clients_dma_rd_req_valid, client, 1) &&
        get_field(t.dma_clients_rd_req_ready, client, 1)) {
      Request request = read_plan_[client].front();
      read_plan_[client].pop_front();
      outstanding_requests_++;
      for (int beat = 0; beat < request.beats; beat++) {
        uint64_t address = request.address + static_cast<uint64_t>(beat) * kBusBytes;
        ExpectedReadBeat expect;
        expect.data.resize(kBusBytes);
        for (int byte = 0; byte < kBusBytes; byte++) {
          expect.data[byte] = pattern_byte(address + byte);
        }
        expect.last = beat == request.beats - 1;
        expect.resp = range_resp(read_errors_, address, address + kBusBytes);
        read_expect_[client].push_back(expect);
      }
    }
    if (get_field(t.dma_clients_rd_valid, client, 1) && read_ready_[client]) {
      if (read_expect_[client].empty()) {
        fail("read client " + std::to_string(client) + " got a beat it did not ask for");
      } else {
        const ExpectedReadBeat& expect = read_expect_[client].front();
        Beat data = get_beat(t.dma_clients_rd_data, client * kBusBits);
        bool last = get_field(t.dma_clients_rd_last, client, 1);
        int resp = static_cast<int>(get_field(t.dma_clients_rd_resp, client * 2, 2));
        if (data != expect.data) {
          fail("read client " + std::to_string(client) + " data mismatch");
        }
        if (last != expect.last) {
          fail("read client " + std::to_string(client) + " rd_last mismatch");
        }
        if (resp != expect.resp) {
          fail("read client " + std::to_string(client) + " rd_resp " + std::to_string(resp) +
               ", expected " + std::to_string(expect.resp));
        }
        if (expect.last) {
          outstanding_requests_--;
        }
        error_beats_checked_ += expect.resp != 0;
        read_expect_[client].pop_front();
        read_beats_checked_++;
      }
    }

    if (get_field(t.clients_dma_wr_req_valid, client, 1) &&
        get_field(t.dma_clients_wr_req_ready, client, 1)) {
      Request request = write_plan_[client].front();
      write_plan_[client].pop_front();
      outstanding_requests_++;
      for (int beat = 0; beat < request.beats; beat++) {
        uint64_t address = request.address + static_cast<uint64_t>(beat) * kBusBytes;
        WriteBeat write;
        write.data.resize(kBusBytes);
        for (auto& byte : write.data) {
          byte = static_cast<uint8_t>(random_());
        }
        write.strobe = random_();
        if (kBusBytes < 64) {
          write.strobe &= (uint64_t{1} << kBusBytes) - 1;
        }
        if (chance(50)) {
          write.strobe = kBusBytes < 64 ? (uint64_t{1} << kBusBytes) - 1 : ~uint64_t{0};
        }
        write.last = beat == request.beats - 1;
        for (int byte = 0; byte < kBusBytes; byte++) {
          if ((write.strobe >> byte) & 1u) {
            expected_written_[address + byte] = write.data[byte];
          }
        }
        write_data_[client].push_back(write);
      }
      write_expect_[client].push_back(range_resp(
          write_errors_, request.address,
          request.address + static_cast<uint64_t>(request.beats) * kBusBytes));
    }
    if (write_valid_[client] && get_field(t.dma_clients_wr_ready, client, 1)) {
      write_data_[client].pop_front();
      write_valid_[client] = false;
    }
    if (get_field(t.dma_clients_wr_rsp_valid, client, 1)) {
      int resp = static_cast<int>(get_field(t.dma_clients_wr_rsp_resp, client * 2, 2));
      if (write_expect_[client].empty()) {
        fail("write client " + std::to_string(client) + " got an extra response");
      } else {
        if (resp != write_expect_[client].front()) {
          fail("write client " + std::to_string(client) + " response " + std::to_string(resp) +
               ", expected " + std::to_string(write_expect_[client].front()));
        }
        error_responses_checked_ += write_expect_[client].front() != 0;
        write_expect_[client].pop_front();
        outstanding_requests_--;
        write_responses_checked_++;
      }
    }
  }

  // AR: burst rules, ID ownership and the outstanding limit
  if (t.m_axi_arvalid && arready_) {
    ReadBurst burst;
    burst.id = t.m_axi_arid;
    burst.address = t.m_axi_araddr;
    burst.beats = t.m_axi_arlen + 1;
    burst.ready_cycle = cycle_ + static_cast<uint64_t>(uniform(config_.latency_min, config_.latency_max));
    uint64_t end = burst.address + static_cast<uint64_t>(burst.beats) * kBusBytes;
    if (burst.beats > 16) fail("read burst longer than 16 beats");
    if ((burst.address / kPage) != ((end - 1) / kPage)) fail("read burst crosses 4 KB");
    if (burst.address % kBusBytes != 0) fail("unaligned read burst");
    if (t.m_axi_arsize != __builtin_ctz(kBusBytes) || t.m_axi_arburst != 1 ||
        t.m_axi_arcache != 3 || t.m_axi_arprot != 0) {
      fail("wrong AR attributes");
    }
    if (burst.address < read_base(burst.id) || burst.address >= read_base(burst.id) + 0x100'0000ull) {
      fail("ARID does not match the client that owns the address");
    }
    if (++reads_outstanding_ > kMaxReadBursts) fail("more than 32 read bursts outstanding");
    reads_outstanding_max_ = std::max(reads_outstanding_max_, reads_outstanding_);
    read_bursts_[burst.id].push_back(burst);
  }

  // R: advance the beat in flight (RREADY is high)
  if (rvalid_ && t.m_axi_rready) {
    ReadBurst& burst = read_bursts_[r_id_].front();
    if (++burst.sent == burst.beats) {
      read_bursts_[r_id_].pop_front();
      reads_outstanding_--;
    }
    rvalid_ = false;
  }

  // AW and W: beats may arrive before their address
  if (t.m_axi_awvalid && awready_) {
    WriteBurst burst{t.m_axi_awaddr, t.m_axi_awlen + 1};
    uint64_t end = burst.address + static_cast<uint64_t>(burst.beats) * kBusBytes;
    if (burst.beats > 16) fail("write burst longer than 16 beats");
    if ((burst.address / kPage) != ((end - 1) / kPage)) fail("write burst crosses 4 KB");
    if (t.m_axi_awid != 0) fail("AWID not 0");
    if (t.m_axi_awsize != __builtin_ctz(kBusBytes) || t.m_axi_awburst != 1 ||
        t.m_axi_awcache != 3 || t.m_axi_awprot != 0) {
      fail("wrong AW attributes");
    }
    write_bursts_.push_back(burst);
  }
  if (t.m_axi_wvalid && wready_) {
    write_beats_.push_back({get_beat(t.m_axi_wdata, 0), get_field(t.m_axi_wstrb, 0, kBusBytes),
                            static_cast<bool>(t.m_axi_wlast)});
  }
  while (!write_bursts_.empty() &&
         static_cast<int>(write_beats_.size()) >= write_bursts_.front().beats) {
    WriteBurst burst = write_bursts_.front();
    write_bursts_.pop_front();
    for (int beat = 0; beat < burst.beats; beat++) {
      WriteBeat write = write_beats_.front();
      write_beats_.pop_front();
      if (write.last != (beat == burst.beats - 1)) fail("WLAST in the wrong place");
      uint64_t address = burst.address + static_cast<uint64_t>(beat) * kBusBytes;
      for (int byte = 0; byte < kBusBytes; byte++) {
        if ((write.strobe >> byte) & 1u) {
          written_[address + byte] = write.data[byte];
        }
      }
    }
    uint64_t end = burst.address + static_cast<uint64_t>(burst.beats) * kBusBytes;
    b_queue_.push_back({cycle_ + static_cast<uint64_t>(uniform(config_.latency_min, config_.latency_max)),
                        range_resp(write_errors_, burst.address, end)});
  }
  if (bvalid_ && t.m_axi_bready) {
    bvalid_ = false;
  }

  t.clk = 1;
  t.eval();
  context_->timeInc(1);
  cycle_++;
}

bool Bench::run(std::string& reason) {
  auto& t = *top_;
  t.rst_n = 0;
  t.clk = 0;
  t.eval();
  for (int n = 0; n < 4; n++) {
    t.clk = 1;
    t.eval();
    t.clk = 0;
    t.eval();
    if (t.m_axi_arvalid || t.m_axi_awvalid || t.m_axi_wvalid || t.m_axi_rready || t.m_axi_bready) {
      reason = "AXI valid or ready high in reset";
      return false;
    }
  }
  t.rst_n = 1;
  t.clk = 1;
  t.eval();

  const uint64_t limit = 2'000'000;
  int idle_cycles = 0;
  while (cycle_ < limit && error_.empty()) {
    drive_inputs();
    sample_and_advance();
    bool done = outstanding_requests_ == 0;
    for (int client = 0; client < kClients; client++) {
      done = done && read_plan_[client].empty() && write_plan_[client].empty();
    }
    if (done) {
      // Idle must follow within a few cycles once everything has returned
      t.clk = 0;
      t.eval();
      if (t.dma_regs_idle) break;
      if (++idle_cycles > 8) {
        fail("dma_regs_idle stays low after the last response");
      }
    }
  }
  if (error_.empty() && cycle_ >= limit) {
    fail("traffic did not finish");
  }
  if (error_.empty()) {
    for (const auto& [address, value] : expected_written_) {
      auto found = written_.find(address);
      if (found == written_.end() || found->second != value) {
        fail("memory byte at 0x" + std::to_string(address) + " differs from the expected image");
        break;
      }
    }
    if (written_.size() != expected_written_.size()) {
      fail("bytes written outside the strobed request ranges");
    }
  }
  if (error_.empty() && (read_beats_checked_ == 0 || write_responses_checked_ == 0)) {
    fail("no traffic was checked");
  }
  if (error_.empty() && config_.expect_read_limit && reads_outstanding_max_ != kMaxReadBursts) {
    fail("the read burst limit was never reached");
  }
  if (error_.empty() && config_.errors &&
      (error_beats_checked_ == 0 || error_responses_checked_ == 0)) {
    fail("no error response was checked");
  }
  reason = error_;
  std::printf("  %s: %llu cycles, %llu read beats (%llu with errors), %llu write responses "
              "(%llu with errors) checked\n",
              config_.name.c_str(), static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(read_beats_checked_),
              static_cast<unsigned long long>(error_beats_checked_),
              static_cast<unsigned long long>(write_responses_checked_),
              static_cast<unsigned long long>(error_responses_checked_));
  return error_.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);

  std::vector<Config> configs;
  {
    Config config;
    config.name = "random_traffic";
    configs.push_back(config);
  }
  {
    Config config;
    config.name = "no_backpressure";
    config.seed = 2;
    config.ready_percent = 100;
    config.rvalid_percent = 100;
    config.client_ready_percent = 100;
    config.latency_min = 1;
    config.latency_max = 3;
    configs.push_back(config);
  }
  {
    Config config;
    config.name = "long_latency_stalls";
    config.seed = 3;
    config.latency_min = 80;
    config.latency_max = 120;
    config.ready_percent = 50;
    config.rvalid_percent = 60;
    config.client_ready_percent = 40;
    configs.push_back(config);
  }
  {
    Config config;
    config.name = "error_responses";
    config.seed = 4;
    config.errors = true;
    configs.push_back(config);
  }
  {
    Config config;
    config.name = "read_burst_limit";
    config.seed = 6;
    config.max_beats = 2;
    config.requests = 300;
    config.latency_min = 90;
    config.latency_max = 110;
    config.ready_percent = 100;
    config.expect_read_limit = true;
    configs.push_back(config);
  }
  {
    Config config;
    config.name = "short_requests";
    config.seed = 5;
    config.max_beats = 3;
    config.requests = 400;
    config.client_ready_percent = 95;
    configs.push_back(config);
  }

  int passed = 0;
  int failed = 0;
  for (const auto& config : configs) {
    Bench bench(config);
    std::string reason;
    if (bench.run(reason)) {
      std::printf("PASS dma_%d.%s\n", kBusBits, config.name.c_str());
      passed++;
    } else {
      std::printf("FAIL dma_%d.%s: %s\n", kBusBits, config.name.c_str(), reason.c_str());
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
