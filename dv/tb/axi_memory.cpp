// AXI4 slave memory for the top-level testbench
#include "axi_memory.h"

#include <algorithm>
#include <cstring>

#include "Vmct_top.h"

namespace tb {

namespace {

constexpr uint64_t kPageBytes = 4096;
constexpr int kBurstIncr = 1;
constexpr int kCacheModifiable = 3;

int log2_of(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

}  // namespace

// Backdoor

AxiMemory::Page* AxiMemory::page(uint64_t address, bool create) {
  uint64_t number = address / kPageBytes;
  auto found = pages_.find(number);
  if (found != pages_.end()) return found->second.get();
  if (!create) return nullptr;
  auto fresh = std::make_unique<Page>();
  fresh->fill(0);
  Page* result = fresh.get();
  pages_[number] = std::move(fresh);
  return result;
}

const AxiMemory::Page* AxiMemory::page(uint64_t address) const {
  auto found = pages_.find(address / kPageBytes);
  return found == pages_.end() ? nullptr : found->second.get();
}

void AxiMemory::poke(uint64_t address, const uint8_t* data, size_t size) {
  for (size_t i = 0; i < size; i++) {
    (*page(address + i, true))[(address + i) % kPageBytes] = data[i];
  }
}

void AxiMemory::peek(uint64_t address, uint8_t* data, size_t size) const {
  for (size_t i = 0; i < size; i++) {
    const Page* found = page(address + i);
    data[i] = found ? (*found)[(address + i) % kPageBytes] : 0;
  }
}

std::vector<uint8_t> AxiMemory::peek(uint64_t address, size_t size) const {
  std::vector<uint8_t> result(size);
  peek(address, result.data(), size);
  return result;
}

void AxiMemory::poke32(uint64_t address, uint32_t value) {
  uint8_t bytes[4];
  for (int i = 0; i < 4; i++) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
  poke(address, bytes, 4);
}

uint32_t AxiMemory::peek32(uint64_t address) const {
  uint8_t bytes[4];
  peek(address, bytes, 4);
  return bytes[0] | (bytes[1] << 8) | (bytes[2] << 16) | (static_cast<uint32_t>(bytes[3]) << 24);
}

size_t AxiMemory::add_region(uint64_t low, uint64_t size, int read_id, bool writable, const std::string& name,
                             uint64_t owner, const std::string& job) {
  Region region{low, low + size, read_id, writable, name, owner, job};
  region.rung = owner == 0;
  region.fetched = owner == 0;
  size_t index = regions_.size();
  regions_.push_back(region);
  for (uint64_t page = low / kPageBytes; size && page <= (low + size - 1) / kPageBytes; page++) {
    regions_by_page_[page].push_back(index);
  }
  if (owner) regions_by_owner_[owner].push_back(index);
  return index;
}

void AxiMemory::ring_owner(uint64_t owner) {
  auto found = regions_by_owner_.find(owner);
  if (found == regions_by_owner_.end()) return;
  for (size_t index : found->second) regions_[index].rung = true;
}

void AxiMemory::release_owner(uint64_t owner, const std::string& reason) {
  auto found = regions_by_owner_.find(owner);
  if (found == regions_by_owner_.end()) return;
  for (size_t index : found->second) release_region(index, reason);
}

void AxiMemory::release_region(size_t index, const std::string& reason) {
  if (index >= regions_.size() || regions_[index].released) return;
  regions_[index].released = true;
  regions_[index].released_by = reason;
}

void AxiMemory::clear_regions() {
  regions_.clear();
  regions_by_page_.clear();
  regions_by_owner_.clear();
}

// Regions that touch [low, high), in the order they were added
std::vector<const Region*> AxiMemory::regions_near(uint64_t low, uint64_t high) const {
  std::vector<size_t> indices;
  for (uint64_t page = low / kPageBytes; high > low && page <= (high - 1) / kPageBytes; page++) {
    auto found = regions_by_page_.find(page);
    if (found == regions_by_page_.end()) continue;
    indices.insert(indices.end(), found->second.begin(), found->second.end());
  }
  std::sort(indices.begin(), indices.end());
  indices.erase(std::unique(indices.begin(), indices.end()), indices.end());
  std::vector<const Region*> result;
  for (size_t index : indices) {
    const Region& region = regions_[index];
    if (region.low < high && region.high > low) result.push_back(&region);
  }
  return result;
}

// A descriptor slot needs its doorbell, a data buffer also the read of that descriptor
bool AxiMemory::open_for(const Region& region) {
  if (region.released || !region.rung) return false;
  return region.read_id == 0 || region.fetched;
}

std::string AxiMemory::describe(const Region& region) {
  std::string text = "buffer " + region.name + " at " + hex(region.low) + "-" + hex(region.high - 1);
  return region.job.empty() ? text : text + " of " + region.job;
}

std::string AxiMemory::closed_reason(const Region& region) {
  if (region.released) return "released because " + region.released_by;
  if (!region.rung) return "not yet rung";
  return "named by a descriptor the block has not read";
}

// Transaction state

void AxiMemory::reset() {
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : responses_) queue.clear();
  write_addresses_.clear();
  write_beats_.clear();
  partial_open_ = false;
  read_lock_ = -1;
  reads_outstanding_ = 0;
  out_ = Outputs{};
  last_ar_ = AddressPayload{};
  last_aw_ = AddressPayload{};
  last_w_valid_ = false;
  last_ar_ready_ = last_aw_ready_ = last_w_ready_ = false;
  fire_r_ = fire_b_ = false;
}

bool AxiMemory::offered_response(uint64_t& address) const {
  if (!out_.b_valid || responses_[out_.b_id].empty()) return false;
  address = responses_[out_.b_id].front().address;
  return true;
}

bool AxiMemory::idle() const {
  for (const auto& queue : reads_) {
    if (!queue.empty()) return false;
  }
  for (const auto& queue : responses_) {
    if (!queue.empty()) return false;
  }
  return write_addresses_.empty() && write_beats_.empty() && !partial_open_;
}

uint64_t AxiMemory::latency() {
  if (latency_mean <= 0) return 0;
  return random_.below(2 * static_cast<uint64_t>(latency_mean) + 1);
}

int AxiMemory::error_for(bool write, uint64_t address, int beat) {
  for (auto& rule : errors_) {
    if (rule.write != write || rule.remaining == 0) continue;
    if (address + kBusBytes <= rule.low || address >= rule.high) continue;
    if (rule.beat >= 0 && rule.beat != beat) continue;
    if (rule.remaining > 0) rule.remaining--;
    return rule.resp;
  }
  return kOkay;
}

// Master protocol checks on one address handshake
void AxiMemory::check_address(const AddressPayload& payload, bool write) {
  const char* channel = write ? "AW" : "AR";
  uint64_t bytes = static_cast<uint64_t>(payload.length + 1) * kBusBytes;
  if (payload.burst != kBurstIncr) {
    checks.fail(std::string(channel) + " burst type " + std::to_string(payload.burst) + " is not INCR");
  }
  if (payload.size != log2_of(kBusBytes)) {
    checks.fail(std::string(channel) + " size " + std::to_string(payload.size) + " is not the bus width");
  }
  if (payload.cache != kCacheModifiable || payload.prot != 0) {
    checks.fail(std::string(channel) + " cache/prot " + std::to_string(payload.cache) + "/" +
                std::to_string(payload.prot));
  }
  if (payload.address % kBusBytes != 0) {
    checks.fail(std::string(channel) + " address " + hex(payload.address) + " not bus aligned");
  }
  if ((payload.address % kPageBytes) + bytes > kPageBytes) {
    checks.fail(std::string(channel) + " burst at " + hex(payload.address) + " length " +
                std::to_string(payload.length + 1) + " crosses 4 KB");
  }
  if (write && payload.id != 0) {
    checks.fail("AW id " + std::to_string(payload.id) + " is not 0");
  }
  if (!check_regions || write) return;
  check_read_buffer(payload);
}

// Every beat of a read must hold bytes of one open buffer of the client whose ID it carries. Reads move
// whole beats, so the beat that holds a buffer's last byte may run past it.
void AxiMemory::check_read_buffer(const AddressPayload& payload) {
  static const char* const clients[kAxiIds] = {"descriptor", "LLR", "HARQ-in", "encoder input"};
  std::string client = std::string(clients[payload.id & (kAxiIds - 1)]) + " read (AR id " +
                       std::to_string(payload.id) + ")";
  uint64_t end = payload.address + static_cast<uint64_t>(payload.length + 1) * kBusBytes;
  uint64_t last_beat = end - kBusBytes;
  std::vector<const Region*> near = regions_near(payload.address - std::min<uint64_t>(payload.address, kPageBytes), end);
  const Region* buffer = nullptr;
  const Region* closed = nullptr;
  const Region* foreign = nullptr;
  const Region* below = nullptr;
  for (const Region* region : near) {
    bool start_inside = payload.address >= region->low && payload.address < region->high;
    if (region->read_id != payload.id) {
      if (start_inside) foreign = region;
      continue;
    }
    if (start_inside && open_for(*region)) {
      if (!buffer || region->high > buffer->high) buffer = region;
    } else if (start_inside) {
      closed = region;
    } else if (region->high <= payload.address && open_for(*region) && (!below || region->low > below->low)) {
      below = region;
    }
  }

  if (!buffer) {
    std::string where = client + " at " + hex(payload.address);
    if (closed) {
      checks.fail(where + " in " + describe(*closed) + ", " + closed_reason(*closed));
    } else if (foreign) {
      checks.fail(where + " in " + describe(*foreign) + ", which is not a buffer of that client");
    } else {
      checks.fail(where + " starts outside every buffer of that client" +
                  (below ? ", past " + describe(*below) : std::string()));
    }
    return;
  }
  if (last_beat >= buffer->high) {
    uint64_t beats = (buffer->high - buffer->low + kBusBytes - 1) / kBusBytes;
    uint64_t outside = buffer->low + beats * kBusBytes;
    checks.fail(client + " burst at " + hex(payload.address) + " of " + std::to_string(payload.length + 1) +
                " beats reads " + hex(outside) + " beyond " + describe(*buffer));
    return;
  }

  // A descriptor read opens the buffers its descriptor names
  if (payload.id != 0) return;
  for (const Region* region : near) {
    if (region->read_id != 0 || !region->owner || !open_for(*region)) continue;
    if (region->low >= end || region->high <= payload.address) continue;
    auto found = regions_by_owner_.find(region->owner);
    for (size_t index : found->second) regions_[index].fetched = true;
  }
}

// Every byte written must fall in an open output or HARQ-out buffer or in a completion ring
void AxiMemory::check_write_bytes(const WriteBurst& burst) {
  uint64_t end = burst.address + burst.beats.size() * kBusBytes;
  std::vector<const Region*> near = regions_near(burst.address, end);
  for (size_t beat = 0; beat < burst.beats.size(); beat++) {
    uint64_t strobe = burst.beats[beat].strobe;
    for (int byte = 0; byte < kBusBytes; byte++) {
      if (!((strobe >> byte) & 1)) continue;
      uint64_t address = burst.address + beat * kBusBytes + byte;
      const Region* closed = nullptr;
      const Region* foreign = nullptr;
      bool allowed = false;
      for (const Region* region : near) {
        if (address < region->low || address >= region->high) continue;
        if (!region->writable) {
          foreign = region;
        } else if (open_for(*region)) {
          allowed = true;
          break;
        } else {
          closed = region;
        }
      }
      if (allowed) continue;
      std::string where = "write to " + hex(address) + " (burst at " + hex(burst.address) + ")";
      if (closed) {
        checks.fail(where + " in " + describe(*closed) + ", " + closed_reason(*closed));
      } else if (foreign) {
        checks.fail(where + " in " + describe(*foreign) + ", which the block must only read");
      } else {
        checks.fail(where + " outside every output buffer and ring");
      }
      return;
    }
  }
}

void AxiMemory::accept_read(const AddressPayload& payload) {
  check_address(payload, false);
  ReadBurst burst;
  burst.id = payload.id;
  burst.address = payload.address;
  burst.length = payload.length;
  burst.beat = 0;
  burst.ready_at = cycle_count + latency();
  read_beats[payload.id & (kAxiIds - 1)] += static_cast<uint64_t>(payload.length) + 1;
  burst.data = peek(payload.address, static_cast<size_t>(payload.length + 1) * kBusBytes);
  for (int beat = 0; beat <= payload.length; beat++) {
    int resp = error_for(false, payload.address + static_cast<uint64_t>(beat) * kBusBytes, beat);
    if (resp != kOkay) read_errors_sent++;
    burst.resp.push_back(resp);
  }
  reads_[payload.id & (kAxiIds - 1)].push_back(std::move(burst));
  read_bursts++;
  reads_outstanding_++;
  max_reads_outstanding = std::max(max_reads_outstanding, reads_outstanding_);
  if (reads_outstanding_ > kMaxReadBursts) {
    checks.fail("more than " + std::to_string(kMaxReadBursts) + " read bursts outstanding");
  }
}

// Pair write beats with their addresses in order, as AXI4 allows data ahead of the address
void AxiMemory::assemble_writes() {
  while (!write_beats_.empty()) {
    if (!partial_open_) {
      if (write_addresses_.empty()) return;
      const WriteAddress& head = write_addresses_.front();
      partial_ = WriteBurst{head.id, head.address, head.length, {}, 0, kOkay};
      partial_open_ = true;
      write_addresses_.pop_front();
    }
    WriteBeat beat = write_beats_.front();
    write_beats_.pop_front();
    int index = static_cast<int>(partial_.beats.size());
    bool should_be_last = index == partial_.length;
    if (beat.last != should_be_last) {
      checks.fail("WLAST " + std::to_string(beat.last) + " on beat " + std::to_string(index) +
                  " of a burst of " + std::to_string(partial_.length + 1) + " at " +
                  hex(partial_.address));
    }
    partial_.beats.push_back(beat);
    if (!should_be_last && !beat.last) continue;

    // Burst complete
    for (int i = 0; i < static_cast<int>(partial_.beats.size()); i++) {
      uint64_t base = partial_.address + static_cast<uint64_t>(i) * kBusBytes;
      int resp = error_for(true, base, i);
      if (resp > partial_.resp) partial_.resp = resp;
    }
    if (check_regions) check_write_bytes(partial_);
    if (partial_.resp != kOkay) write_errors_sent++;
    partial_.ready_at = cycle_count + latency();
    responses_[partial_.id & (kAxiIds - 1)].push_back(partial_);
    partial_open_ = false;
    write_bursts++;
  }
}

void AxiMemory::commit(const WriteBurst& burst) {
  if (burst.resp == kOkay) {
    for (size_t i = 0; i < burst.beats.size(); i++) {
      uint64_t base = burst.address + i * kBusBytes;
      for (int byte = 0; byte < kBusBytes; byte++) {
        if ((burst.beats[i].strobe >> byte) & 1) poke(base + byte, &burst.beats[i].data[byte], 1);
      }
    }
  }
  if (on_write_commit) {
    std::vector<uint64_t> strobes;
    for (const auto& beat : burst.beats) strobes.push_back(beat.strobe);
    on_write_commit(burst.address, strobes, burst.resp);
  }
}

// Sample the master before the rising edge

void AxiMemory::sample(const Vmct_top* top, bool block_in_reset, bool rst_low) {
  AddressPayload ar{top->m_axi_arvalid != 0, top->m_axi_arid, top->m_axi_araddr,
                    top->m_axi_arlen,        top->m_axi_arsize, top->m_axi_arburst,
                    top->m_axi_arcache,      top->m_axi_arprot};
  AddressPayload aw{top->m_axi_awvalid != 0, top->m_axi_awid, top->m_axi_awaddr,
                    top->m_axi_awlen,        top->m_axi_awsize, top->m_axi_awburst,
                    top->m_axi_awcache,      top->m_axi_awprot};
  WriteBeat w{};
  bool w_valid = top->m_axi_wvalid != 0;
  for (int word = 0; word < kBusWords; word++) {
    uint32_t value = top->m_axi_wdata[word];
    for (int byte = 0; byte < 4; byte++) w.data[4 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
  }
  w.strobe = static_cast<uint64_t>(top->m_axi_wstrb);
  w.last = top->m_axi_wlast != 0;
  bool r_ready = top->m_axi_rready != 0;
  bool b_ready = top->m_axi_bready != 0;

  // Nothing valid or ready in reset
  if (block_in_reset) {
    if (ar.valid || aw.valid || w_valid || r_ready || b_ready) {
      checks.fail(std::string("AXI master active in reset:") + (ar.valid ? " ARVALID" : "") +
                  (aw.valid ? " AWVALID" : "") + (w_valid ? " WVALID" : "") +
                  (r_ready ? " RREADY" : "") + (b_ready ? " BREADY" : ""));
    }
    last_ar_.valid = last_aw_.valid = last_w_valid_ = false;
    fire_r_ = fire_b_ = false;
    return;
  }
  (void)rst_low;

  // Valid held until ready, payload stable
  if (last_ar_.valid && !last_ar_ready_ && (!ar.valid || ar != last_ar_)) {
    checks.fail("AR valid or payload changed before ARREADY");
  }
  if (last_aw_.valid && !last_aw_ready_ && (!aw.valid || aw != last_aw_)) {
    checks.fail("AW valid or payload changed before AWREADY");
  }
  if (last_w_valid_ && !last_w_ready_ &&
      (!w_valid || w.data != last_w_.data || w.strobe != last_w_.strobe || w.last != last_w_.last)) {
    checks.fail("W valid or payload changed before WREADY");
  }
  if (!r_ready && out_.r_valid) checks.fail("RREADY low with RVALID high");

  // Handshakes of this cycle
  if (ar.valid && out_.ar_ready) accept_read(ar);
  if (aw.valid && out_.aw_ready) {
    check_address(aw, true);
    write_addresses_.push_back({aw.id, aw.address, aw.length});
  }
  if (w_valid && out_.w_ready) write_beats_.push_back(w);
  fire_r_ = out_.r_valid && r_ready;
  fire_b_ = out_.b_valid && b_ready;

  last_ar_ = ar;
  last_aw_ = aw;
  last_w_valid_ = w_valid;
  last_w_ = w;
  last_ar_ready_ = out_.ar_ready;
  last_aw_ready_ = out_.aw_ready;
  last_w_ready_ = out_.w_ready;
}

// Advance after the rising edge and choose the next outputs

void AxiMemory::update() {
  // Completed beats
  if (fire_r_) {
    auto& queue = reads_[out_.r_id];
    ReadBurst& burst = queue.front();
    burst.beat++;
    if (burst.beat > burst.length) {
      queue.pop_front();
      reads_outstanding_--;
      read_lock_ = -1;
    } else {
      read_lock_ = out_.r_id;
    }
    out_.r_valid = false;
  }
  if (fire_b_) {
    auto& queue = responses_[out_.b_id];
    WriteBurst burst = queue.front();
    queue.pop_front();
    out_.b_valid = false;
    commit(burst);
  }
  fire_r_ = fire_b_ = false;
  assemble_writes();

  // Ready stalls on the master channels
  out_.ar_ready = !random_.percent(stall_percent);
  out_.aw_ready = !random_.percent(stall_percent);
  out_.w_ready = !random_.percent(stall_percent);

  // Read data one burst at a time unless interleaving, in order per ID
  if (!out_.r_valid && !random_.percent(stall_percent)) {
    int chosen = -1;
    if (read_lock_ >= 0 && !interleave_reads) {
      chosen = read_lock_;
    } else {
      int eligible[kAxiIds];
      int count = 0;
      for (int id = 0; id < kAxiIds; id++) {
        if (!reads_[id].empty() && reads_[id].front().ready_at <= cycle_count) eligible[count++] = id;
      }
      if (count > 0) chosen = eligible[random_.below(count)];
    }
    if (chosen >= 0) {
      const ReadBurst& burst = reads_[chosen].front();
      out_.r_valid = true;
      out_.r_id = chosen;
      std::copy_n(burst.data.begin() + static_cast<size_t>(burst.beat) * kBusBytes, kBusBytes,
                  out_.r_data.begin());
      out_.r_resp = burst.resp[burst.beat];
      out_.r_last = burst.beat == burst.length;
      if (out_.r_resp != kOkay) {
        for (auto& byte : out_.r_data) byte = static_cast<uint8_t>(random_.next());
      }
    }
  }

  // Write responses, in order per ID
  if (!out_.b_valid && !random_.percent(stall_percent)) {
    int eligible[kAxiIds];
    int count = 0;
    for (int id = 0; id < kAxiIds; id++) {
      if (!responses_[id].empty() && responses_[id].front().ready_at <= cycle_count) eligible[count++] = id;
    }
    if (count > 0) {
      int chosen = eligible[random_.below(count)];
      out_.b_valid = true;
      out_.b_id = chosen;
      out_.b_resp = responses_[chosen].front().resp;
    }
  }
}

void AxiMemory::drive(Vmct_top* top) const {
  top->m_axi_awready = out_.aw_ready;
  top->m_axi_wready = out_.w_ready;
  top->m_axi_arready = out_.ar_ready;
  top->m_axi_rvalid = out_.r_valid;
  top->m_axi_rid = out_.r_id;
  top->m_axi_rresp = out_.r_resp;
  top->m_axi_rlast = out_.r_last;
  for (int word = 0; word < kBusWords; word++) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; byte++) value |= static_cast<uint32_t>(out_.r_data[4 * word + byte]) << (8 * byte);
    top->m_axi_rdata[word] = value;
  }
  top->m_axi_bvalid = out_.b_valid;
  top->m_axi_bid = out_.b_id;
  top->m_axi_bresp = out_.b_resp;
}

}  // namespace tb
