// AXI4 slave memory for the top-level testbench
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_util.h"

class Vmct_top;

namespace tb {

constexpr int kBusBits = AXI_DATA_W;
constexpr int kBusBytes = kBusBits / 8;
constexpr int kBusWords = kBusBits / 32;
constexpr int kAxiIds = 4;
constexpr int kMaxReadBursts = 32;

enum Resp { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

// Error injection by address range, optionally on one beat of a burst
struct ErrorRule {
  bool write = false;
  uint64_t low = 0;
  uint64_t high = 0;
  int resp = kSlvErr;
  int beat = -1;
  int remaining = -1;
};

// A buffer or ring the block may access. Job buffers have a lifetime: the descriptor slot opens when the
// job is rung, the data buffers once the block has read that slot, and both close when the test
// consumes the job's completion record. Rings open at setup and close when they are moved.
struct Region {
  uint64_t low;
  uint64_t high;
  int read_id;  // -1 when the block must not read it
  bool writable;
  std::string name;
  uint64_t owner = 0;  // job serial, 0 for a ring
  std::string job;     // "queue 2 tag 7", for messages
  bool rung = false;
  bool fetched = false;
  bool released = false;
  std::string released_by;
};

class AxiMemory {
 public:
  // Configuration
  uint64_t read_beats[kAxiIds] = {};  // beats of accepted read bursts, by ID
  int latency_mean = 100;
  int stall_percent = 25;
  bool interleave_reads = false;
  void seed(uint64_t value) { random_.seed(value); }

  // Backdoor
  void poke(uint64_t address, const uint8_t* data, size_t size);
  void peek(uint64_t address, uint8_t* data, size_t size) const;
  std::vector<uint8_t> peek(uint64_t address, size_t size) const;
  void poke32(uint64_t address, uint32_t value);
  uint32_t peek32(uint64_t address) const;
  void clear_memory() { pages_.clear(); }

  // Access rules
  size_t add_region(uint64_t low, uint64_t size, int read_id, bool writable, const std::string& name,
                    uint64_t owner = 0, const std::string& job = "");
  void ring_owner(uint64_t owner);
  void release_owner(uint64_t owner, const std::string& reason);
  void release_region(size_t index, const std::string& reason);
  void clear_regions();
  bool check_regions = true;
  void add_error(const ErrorRule& rule) { errors_.push_back(rule); }
  void clear_errors() { errors_.clear(); }

  // Called after a write burst is committed at its B handshake
  std::function<void(uint64_t address, const std::vector<uint64_t>& strobes, int resp)> on_write_commit;

  // Sample before the rising edge, then update and drive after it
  void sample(const Vmct_top* top, bool block_in_reset, bool rst_low);
  void update();
  void drive(Vmct_top* top) const;
  void reset();
  bool idle() const;

  // Statistics
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t read_errors_sent = 0;
  uint64_t write_errors_sent = 0;
  int max_reads_outstanding = 0;
  int reads_outstanding() const { return reads_outstanding_; }
  // Address of the write burst whose B response is offered, if any
  bool offered_response(uint64_t& address) const;

 private:
  struct ReadBurst {
    int id;
    uint64_t address;
    int length;
    int beat;
    uint64_t ready_at;
    std::vector<uint8_t> data;
    std::vector<int> resp;
  };
  struct WriteAddress {
    int id;
    uint64_t address;
    int length;
  };
  struct WriteBeat {
    std::array<uint8_t, kBusBytes> data;
    uint64_t strobe;
    bool last;
  };
  struct WriteBurst {
    int id;
    uint64_t address;
    int length;
    std::vector<WriteBeat> beats;
    uint64_t ready_at;
    int resp;
  };
  struct AddressPayload {
    bool valid;
    int id;
    uint64_t address;
    int length;
    int size;
    int burst;
    int cache;
    int prot;
    bool operator!=(const AddressPayload& other) const {
      return id != other.id || address != other.address || length != other.length ||
             size != other.size || burst != other.burst || cache != other.cache ||
             prot != other.prot;
    }
  };
  struct Outputs {
    bool aw_ready = false;
    bool w_ready = false;
    bool ar_ready = false;
    bool r_valid = false;
    int r_id = 0;
    std::array<uint8_t, kBusBytes> r_data{};
    int r_resp = 0;
    bool r_last = false;
    bool b_valid = false;
    int b_id = 0;
    int b_resp = 0;
  };

  using Page = std::array<uint8_t, 4096>;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  Page* page(uint64_t address, bool create);
  const Page* page(uint64_t address) const;

  void check_address(const AddressPayload& payload, bool write);
  void check_read_buffer(const AddressPayload& payload);
  void check_write_bytes(const WriteBurst& burst);
  std::vector<const Region*> regions_near(uint64_t low, uint64_t high) const;
  static bool open_for(const Region& region);
  static std::string describe(const Region& region);
  static std::string closed_reason(const Region& region);
  int error_for(bool write, uint64_t address, int beat);
  void accept_read(const AddressPayload& payload);
  void assemble_writes();
  void commit(const WriteBurst& burst);
  uint64_t latency();

  Random random_{7};
  std::vector<Region> regions_;
  std::unordered_map<uint64_t, std::vector<size_t>> regions_by_page_;
  std::unordered_map<uint64_t, std::vector<size_t>> regions_by_owner_;
  std::vector<ErrorRule> errors_;

  std::deque<ReadBurst> reads_[kAxiIds];
  int read_lock_ = -1;
  int reads_outstanding_ = 0;
  std::deque<WriteAddress> write_addresses_;
  std::deque<WriteBeat> write_beats_;
  WriteBurst partial_{};
  bool partial_open_ = false;
  std::deque<WriteBurst> responses_[kAxiIds];

  Outputs out_;
  AddressPayload last_ar_{};
  AddressPayload last_aw_{};
  bool last_w_valid_ = false;
  WriteBeat last_w_{};
  bool last_ar_ready_ = false;
  bool last_aw_ready_ = false;
  bool last_w_ready_ = false;
  bool fire_r_ = false;
  bool fire_b_ = false;
};

}  // namespace tb
