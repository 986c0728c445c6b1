// Clock, reset, APB master, rings and scoreboard of the top-level testbench
#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "Vmct_top.h"
#include "tb_coverage.h"
#include "verilated.h"

namespace tb {

Checks checks;
uint64_t cycle_count = 0;

void Checks::fail(const std::string& message) {
  for (auto& expected : expected_) {
    if (message.find(expected.text) == std::string::npos) continue;
    if (expected.seen++ < 4) {
      std::printf("  [%llu] expected error: %s\n", static_cast<unsigned long long>(cycle_count), message.c_str());
    }
    return;
  }
  if (failures_ == 0) first_ = message;
  if (failures_ < 20 || verbose) std::printf("  [%llu] error: %s\n", static_cast<unsigned long long>(cycle_count), message.c_str());
  failures_++;
}

void Checks::check_expected() {
  std::vector<Expected> expected;
  expected.swap(expected_);
  for (const auto& entry : expected) {
    if (!entry.seen) fail("expected error never came: " + entry.text);
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string status_name(unsigned status) {
  static const char* names[] = {"OK", "INVALID", "ABORTED", "FLUSHED", "DMA_ERROR", "FETCH_ERROR"};
  return status < 6 ? names[status] : "status " + std::to_string(status);
}

namespace {

constexpr unsigned kCplBytes = 16;
constexpr unsigned kDescBytes = 64;
constexpr unsigned kApbWaitLimit = 16;
constexpr uint8_t kFillPattern = 0xA5;
constexpr uint8_t kHarqFillPattern = 0x5A;
constexpr uint64_t kAssertionLimit = 20;
constexpr unsigned kChannelOutputWrite = 4;
constexpr uint64_t kSnapshotWindow = 16;
constexpr uint64_t kRaceCycles = 6;
constexpr size_t kStatsHistory = 64;
constexpr unsigned kMaxKw = 18528;

uint64_t round_up(uint64_t value, uint64_t align) { return (value + align - 1) / align * align; }

}  // namespace

Env::Env(VerilatedContext* context, Vmct_top* top) : context_(context), top_(top) {
  memory.on_write_commit = [this](uint64_t address, const std::vector<uint64_t>& strobes, int resp) {
    on_write_commit(address, strobes, resp);
  };
  top_->clk = 0;
  top_->rst_n = 1;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  top_->pprot = 0;
  memory.drive(top_);
  top_->eval();
}

// Clock and reset

void Env::check_reset_outputs() {
  if (top_->pready || top_->irq) {
    checks.fail(std::string("in reset:") + (top_->pready ? " PREADY" : "") + (top_->irq ? " irq" : ""));
  }
}

void Env::tick() {
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  // At power-on the flops start random and see no reset edge, so they clear on the first clock edge
  bool in_reset = reset_edges_left_ > 0;
  bool checked = in_reset && !power_on_;
  if (checked) check_reset_outputs();
  memory.sample(top_, checked, rst_low_);
  apb_ready_ = top_->pready;
  apb_rdata_ = top_->prdata;
  apb_error_ = top_->pslverr;

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  cycle_count++;

  if (!rst_low_ && reset_edges_left_ > 0) reset_edges_left_--;
  if (rst_low_) {
    memory.reset();
  } else {
    memory.update();
  }
  memory.drive(top_);

  // Checkers may fire on random power-on state up to the first clock edge in reset
  if (power_on_) assertion_errors_ = context_->errorCount();
  if (rst_low_) power_on_ = false;
  // Keep running after an assertion so the rest of the test still reports, but not through a flood
  if (context_->errorCount() != assertion_errors_) {
    uint64_t fresh = context_->errorCount() - assertion_errors_;
    assertion_errors_ = context_->errorCount();
    if (assertion_failures_ == 0) checks.fail("RTL assertion failed (see the message above)");
    assertion_failures_ += fresh;
    if (assertion_failures_ > kAssertionLimit) throw TestAbort("too many RTL assertion failures");
  }
}

void Env::ticks(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) tick();
}

// Asynchronous assertion at the falling clock edge, and the memory side resets together with the block
void Env::assert_reset() {
  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);
  top_->rst_n = 0;
  top_->eval();
  rst_low_ = true;
  reset_edges_left_ = 2;
  memory.reset();
  memory.drive(top_);
  top_->psel = 0;
  top_->penable = 0;

  for (unsigned q = 0; q < 8; q++) {
    queues[q] = QueueState{};
    stat_done[q] = 0;
    stat_error[q] = 0;
  }
  memory.clear_regions();
  harq_images.clear();
  live_tables = mct::Tables{};
  staged_tables = mct::Tables{};
}

void Env::release_reset() {
  top_->rst_n = 1;
  rst_low_ = false;
  reset_edges_left_ = 2;
}

void Env::reset(unsigned cycles) {
  assert_reset();
  ticks(cycles);
  release_reset();
  ticks(2);
}

bool Env::irq() const { return top_->irq != 0; }

// APB master

ApbResult Env::apb_access(uint32_t address, bool write, uint32_t data, unsigned strobe) {
  top_->paddr = address;
  top_->pwrite = write;
  top_->pwdata = write ? data : 0;
  top_->pstrb = write ? strobe : 0;
  top_->pprot = apb_prot;
  top_->psel = 1;
  top_->penable = 0;
  tick();

  top_->penable = 1;
  unsigned waits = 0;
  while (true) {
    tick();
    if (apb_ready_) break;
    if (++waits > kApbWaitLimit) {
      top_->psel = 0;
      top_->penable = 0;
      throw TestAbort("APB access to " + hex(address) + " never completed");
    }
  }
  if (waits != 1) {
    checks.fail("APB access to " + hex(address) + " took " + std::to_string(waits) +
                " wait states instead of 1");
  }
  ApbResult result{write ? 0u : apb_rdata_, apb_error_ != 0};
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  if (write && !result.error) {
    track_table_write(address, data, strobe);
    unsigned q = (address - reg::kQueueBase) / reg::kQueueStride;
    bool cq_head = address >= reg::kQueueBase && q < build.num_queues &&
                   (address - reg::kQueueBase) % reg::kQueueStride == reg::kCqHead;
    if (cq_head && strobe == 0xF) release_consumed(q, data);
  }
  return result;
}

ApbResult Env::apb_read(uint32_t address) { return apb_access(address, false, 0, 0); }

ApbResult Env::apb_write(uint32_t address, uint32_t data, unsigned strobe) {
  return apb_access(address, true, data, strobe);
}

uint32_t Env::read_ok(uint32_t address) {
  ApbResult result = apb_read(address);
  if (result.error) checks.fail("unexpected PSLVERR reading " + hex(address));
  return result.data;
}

void Env::write_ok(uint32_t address, uint32_t data) {
  ApbResult result = apb_write(address, data);
  if (result.error) checks.fail("unexpected PSLVERR writing " + hex(data) + " to " + hex(address));
}

// Mirror of the staged and live tables, for the expected values of later jobs
void Env::track_table_write(uint32_t address, uint32_t data, unsigned strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++) {
    if ((strobe >> byte) & 1) mask |= 0xFFu << (8 * byte);
  }
  auto merge = [&](uint32_t old_value) { return (old_value & ~mask) | (data & mask); };
  if (address == reg::kCrcPoly1) {
    staged_tables.crc_poly1 = merge(staged_tables.crc_poly1) & 0xFFFFFF;
  } else if (address == reg::kCrcPoly2) {
    staged_tables.crc_poly2 = merge(staged_tables.crc_poly2) & 0xFFFFFF;
  } else if (address >= reg::kColPerm && address < reg::kColPerm + 32) {
    unsigned word = (address - reg::kColPerm) / 4;
    uint32_t old_value = 0;
    for (int i = 0; i < 4; i++) old_value |= static_cast<uint32_t>(staged_tables.colperm[4 * word + i]) << (8 * i);
    uint32_t value = merge(old_value);
    for (int i = 0; i < 4; i++) staged_tables.colperm[4 * word + i] = (value >> (8 * i)) & 0x1F;
  } else if (address == reg::kApply && (data & 1) && (strobe & 1)) {
    live_tables = staged_tables;
  }
}

// Rings

uint64_t Env::allocate(uint64_t bytes, uint64_t align) {
  next_free_ = round_up(next_free_, align);
  uint64_t address = next_free_;
  next_free_ = round_up(next_free_ + bytes, 64);
  return address;
}

// Records the test consumed with a CQ_HEAD write release their jobs' buffers and descriptor slots
void Env::release_consumed(unsigned q, unsigned head) {
  QueueState& state = queues[q];
  if (!state.configured) return;
  unsigned wrap = 2 * state.cq_entries();
  head %= wrap;
  unsigned advance = (head + wrap - state.cq_consumed) % wrap;
  while (!state.retired.empty()) {
    auto [index, serial] = state.retired.front();
    if ((index + wrap - state.cq_consumed) % wrap >= advance) break;
    memory.release_owner(serial, "its completion record was consumed");
    state.retired.pop_front();
  }
  state.cq_consumed = head;
}

// A ring move drops the old rings and whatever the test still held of them
void Env::release_queue(unsigned q) {
  QueueState& state = queues[q];
  if (!state.configured) return;
  for (const auto& [index, serial] : state.retired) memory.release_owner(serial, "its rings were moved");
  for (const auto& job : state.pending) memory.release_owner(job.serial, "its rings were moved");
  memory.release_region(state.cq_region, "the ring was moved");
}

void Env::free_job(unsigned q, unsigned tag) {
  for (const auto& job : queues[q].pending) {
    if (job.job.tag == tag) memory.release_owner(job.serial, "the test freed it");
  }
}

void Env::setup_queue(unsigned q, unsigned sq_log2, unsigned cq_log2, bool enable, uint64_t sq_base,
                      uint64_t cq_base) {
  release_queue(q);
  QueueState& state = queues[q];
  QueueState kept = state;
  state = QueueState{};
  state.stats = kept.stats;
  state.stats_history = kept.stats_history;
  state.paused = kept.paused;
  state.enabled = kept.enabled;
  state.sq_log2 = sq_log2;
  state.cq_log2 = cq_log2;
  state.sq_base = sq_base ? sq_base : allocate(static_cast<uint64_t>(kDescBytes) << sq_log2, 4096);
  state.cq_base = cq_base ? cq_base : allocate(static_cast<uint64_t>(kCplBytes) << cq_log2, 4096);
  state.configured = true;
  // Descriptor slots open one by one as jobs are rung
  state.cq_region = memory.add_region(state.cq_base, static_cast<uint64_t>(kCplBytes) << cq_log2, -1, true,
                                      "cq" + std::to_string(q));

  // Moving or resizing a ring restarts its indices at 0
  write_ok(reg::queue(q, reg::kSqBaseLo), static_cast<uint32_t>(state.sq_base));
  write_ok(reg::queue(q, reg::kSqBaseHi), static_cast<uint32_t>(state.sq_base >> 32));
  write_ok(reg::queue(q, reg::kSqSize), sq_log2);
  write_ok(reg::queue(q, reg::kCqBaseLo), static_cast<uint32_t>(state.cq_base));
  write_ok(reg::queue(q, reg::kCqBaseHi), static_cast<uint32_t>(state.cq_base >> 32));
  write_ok(reg::queue(q, reg::kCqSize), cq_log2);
  const uint32_t indices[] = {reg::kSqHead, reg::kSqTail, reg::kCqTail, reg::kCqHead};
  const char* names[] = {"SQ_HEAD", "SQ_TAIL", "CQ_TAIL", "CQ_HEAD"};
  for (int i = 0; i < 4; i++) {
    uint32_t value = read_ok(reg::queue(q, indices[i]));
    if (value != 0) {
      checks.fail("queue " + std::to_string(q) + " " + names[i] + " reads " + std::to_string(value) +
                  " after its ring was moved");
    }
  }
  if (enable) {
    uint32_t control = read_ok(reg::queue(q, reg::kQCtrl));
    write_ok(reg::queue(q, reg::kQCtrl), control | 1);
    state.enabled = true;
  }
}

bool Env::ring_has_room(unsigned q) const {
  const QueueState& state = queues[q];
  if (!state.configured) return true;
  unsigned wrap = 2 * state.sq_entries();
  return (state.sq_tail + wrap - state.first_index()) % wrap < state.sq_entries();
}

void Env::submit(PendingJob job, const mct::JobImages& images, bool chained_harq) {
  unsigned q = job.queue;
  if (!queues[q].configured) setup_queue(q, 5, 5, true);
  QueueState& state = queues[q];
  unsigned ring = state.sq_entries();
  unsigned wrap = 2 * ring;

  // Wait for ring room, since SQ_HEAD is at least our completion count
  uint64_t waited = 0;
  while ((state.sq_tail + wrap - (state.sq_tail_base + state.completed) % wrap) % wrap >= ring) {
    tick();
    if (++waited % 16 == 0) service();
    if (waited > watchdog_limit) {
      throw TestAbort("submission ring of queue " + std::to_string(q) + " stayed full for " + std::to_string(waited) +
                      " cycles; " + describe_queue(q));
    }
  }

  // A doorbell during a flush is flushed too. With fewer than two records still to come the flush may
  // end before the doorbell lands, so we let it end and ring afterwards.
  if (state.flushing && state.pending.size() < 2) settle_flush(q, true);
  if (state.flushing) job.stopped = Stopped::kFlushed;

  // Memory images, in regions that open with the doorbell and the descriptor read
  job.serial = next_serial++;
  job.slot = state.sq_tail % ring;
  const mct::Job& fields = job.job;
  std::string owner = "queue " + std::to_string(q) + " tag " + std::to_string(fields.tag);
  auto add_region = [&](uint64_t low, uint64_t size, int read_id, bool writable, const char* name) {
    memory.add_region(low, size, read_id, writable, name, job.serial, owner);
  };
  add_region(state.sq_base + kDescBytes * job.slot, kDescBytes, 0, false, "descriptor");
  bool valid = job.reason == 0 && job.kind != Expect::kFetchError;
  bool decode = fields.op == mct::kOpDecode;
  bool moves_data = job.kind != Expect::kFlushed && job.kind != Expect::kFetchError;
  if (valid && moves_data) {
    memory.poke(fields.in_addr, images.in.data(), images.in.size());
    uint64_t in_bytes = decode ? fields.e : information_bits(fields) / 8;
    add_region(fields.in_addr, in_bytes, decode ? 1 : 3, false, decode ? "llr" : "in");
    if (decode && fields.harq == mct::kHarqCombine) {
      if (!chained_harq) memory.poke(fields.harq_in_addr, images.harq_in.data(), images.harq_in.size());
      add_region(fields.harq_in_addr, job.expected.harq_out.size(), 2, false, "harq_in");
    }
    if (decode && (fields.harq == mct::kHarqStore || fields.harq == mct::kHarqCombine)) {
      add_region(fields.harq_out_addr, job.expected.harq_out.size(), -1, true, "harq_out");
      size_t kw = job.expected.harq_out.size();
      job.harq_out_written.assign(kw, false);
      if (!job.harq_old.empty()) {
        // an earlier job of the chain leaves its image here
      } else if (fields.harq == mct::kHarqCombine && fields.harq_out_addr == fields.harq_in_addr) {
        job.harq_old = memory.peek(fields.harq_out_addr, kw);
      } else {
        job.harq_old.assign(kw, kHarqFillPattern);
        memory.poke(fields.harq_out_addr, job.harq_old.data(), kw);
      }
    }
    uint64_t out_bytes = decode ? information_bits(fields) / 8 : (fields.e + 7) / 8;
    std::vector<uint8_t> fill(out_bytes, kFillPattern);
    memory.poke(fields.out_addr, fill.data(), fill.size());
    add_region(fields.out_addr, out_bytes, -1, true, "out");
  }

  // Descriptor and doorbell
  uint8_t bytes[kDescBytes];
  for (unsigned word = 0; word < 16; word++) {
    for (unsigned byte = 0; byte < 4; byte++) bytes[4 * word + byte] = static_cast<uint8_t>(job.words[word] >> (8 * byte));
  }
  memory.poke(state.sq_base + kDescBytes * job.slot, bytes, kDescBytes);
  state.sq_tail = (state.sq_tail + 1) % wrap;
  job.submit_cycle = cycle_count;
  state.pending.push_back(job);
  state.submitted++;
  memory.ring_owner(job.serial);
  ApbResult result = apb_write(reg::queue(q, reg::kSqTail), state.sq_tail);
  if (result.error) checks.fail("doorbell of queue " + std::to_string(q) + " refused");
}

// Completion ring service

void Env::service() {
  if (in_service_) return;
  in_service_ = true;
  for (unsigned q = 0; q < build.num_queues; q++) {
    QueueState& state = queues[q];
    if (!state.configured || state.hold_cq || state.cq_released == state.cq_written) continue;

    // Release only what CQ_TAIL shows, and CQ_TAIL must not run ahead of the records in memory
    unsigned wrap = 2 * state.cq_entries();
    unsigned tail = read_ok(reg::queue(q, reg::kCqTail));
    unsigned shown = (tail + wrap - state.cq_released) % wrap;
    unsigned written = (state.cq_written + wrap - state.cq_released) % wrap;
    if (shown > written) {
      checks.fail("queue " + std::to_string(q) + " CQ_TAIL " + std::to_string(tail) +
                  " is ahead of the completion records written (" + std::to_string(state.cq_written) + ")");
      continue;
    }
    if (shown == 0) continue;
    ApbResult result = apb_write(reg::queue(q, reg::kCqHead), tail);
    if (result.error) checks.fail("CQ_HEAD write of queue " + std::to_string(q) + " refused");
    state.cq_released = tail;
  }
  in_service_ = false;
}

bool Env::all_idle() const {
  for (unsigned q = 0; q < build.num_queues; q++) {
    if (!queues[q].pending.empty()) return false;
  }
  return true;
}

void Env::wait_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) {
    tick();
    if (i % 16 == 15) service();
  }
}

bool Env::wait_until(const std::function<bool()>& done, uint64_t limit) {
  uint64_t start = cycle_count;
  while (!done()) {
    tick();
    if (cycle_count % 16 == 0) service();
    if (cycle_count - start > limit) return false;
  }
  return true;
}

void Env::wait_idle(uint64_t limit) {
  uint64_t start = cycle_count;
  unsigned last_total = completions_total_;
  uint64_t last_change = cycle_count;
  while (!all_idle()) {
    tick();
    if (cycle_count % 16 == 0) service();
    if (completions_total_ != last_total) {
      last_total = completions_total_;
      last_change = cycle_count;
    }
    if (cycle_count - last_change > watchdog_limit) {
      throw TestAbort("hang: no completion for " + std::to_string(cycle_count - last_change) + " cycles; " +
                      describe_busy());
    }
    if (cycle_count - start > limit) {
      throw TestAbort("not idle within " + std::to_string(limit) + " cycles; " + describe_busy());
    }
  }
  service();
}

// Classify the outstanding descriptors of a queue for an abort or flush. We do it before the command,
// from SQ_HEAD read just before it, because an ABORTED record can land within a few cycles of the
// command. Every descriptor from that head on counts as a possible late acceptance until end_stop
// reads SQ_HEAD again.
void Env::begin_stop(unsigned q, bool flush, unsigned head_before) {
  QueueState& state = queues[q];
  stop_saved_.clear();
  stop_ignored_ = false;
  if (state.flushing) settle_flush(q, false);
  if (state.flushing) {
    stop_ignored_ = true;
    return;
  }
  unsigned before = pending_offset(q, head_before);
  bool frozen = state.paused || !state.enabled;
  stop_command_++;

  unsigned position = 0;
  for (auto& job : state.pending) {
    stop_saved_.push_back({job.stopped, job.abort_cycle, job.stop_command});
    if (position < before) {
      if (job.stopped == Stopped::kNo || job.stopped == Stopped::kRace) {
        job.stopped = Stopped::kAccepted;
        job.abort_cycle = cycle_count;
      }
    } else if (flush) {
      // At most one acceptance fits between the SQ_HEAD read and the command
      job.stopped = position == before && !frozen ? Stopped::kFlushRace : Stopped::kFlushed;
    } else if (!frozen && job.stopped == Stopped::kNo) {
      job.stopped = Stopped::kRace;
      job.stop_command = stop_command_;
    }
    position++;
  }
}

void Env::end_stop(unsigned q, bool flush, unsigned head_after, bool refused) {
  QueueState& state = queues[q];
  if (stop_ignored_) return;

  // The records already written left the front of the queue, so the saved states align at the back
  if (refused) {
    size_t skip = stop_saved_.size() - std::min(stop_saved_.size(), state.pending.size());
    for (size_t i = skip; i < stop_saved_.size(); i++) {
      PendingJob& job = state.pending[i - skip];
      job.stopped = stop_saved_[i].stopped;
      job.abort_cycle = stop_saved_[i].abort_cycle;
      job.stop_command = stop_saved_[i].stop_command;
    }
    return;
  }
  if (!flush) {
    unsigned after = pending_offset(q, head_after);
    for (size_t position = after; position < state.pending.size(); position++) {
      PendingJob& job = state.pending[position];
      if (job.stopped == Stopped::kRace && job.stop_command == stop_command_) job.stopped = Stopped::kNo;
    }
  }

  // Buffers of stopped jobs are undefined, so later jobs must not chain on them
  for (const auto& job : state.pending) {
    if (job.stopped == Stopped::kNo || !job.expected.writes_harq_out) continue;
    auto found = harq_images.find(job.job.harq_out_addr);
    if (found != harq_images.end() && found->second == job.expected.harq_out) harq_images.erase(found);
  }
  if (flush) {
    state.flushing = true;
    state.paused = true;
    state.resume_pending = false;
  }
}

unsigned Env::pending_offset(unsigned q, unsigned head) const {
  const QueueState& state = queues[q];
  unsigned wrap = 2 * state.sq_entries();
  unsigned n = (head + wrap - state.first_index()) % wrap;
  return n > state.pending.size() ? 0u : n;
}

// Once every record of a flush is in, flush busy must clear; the queue stays paused unless a resume waits
void Env::settle_flush(unsigned q, bool wait) {
  QueueState& state = queues[q];
  if (!state.flushing) return;
  uint64_t start = cycle_count;
  while (!state.pending.empty()) {
    if (!wait) return;
    wait_cycles(16);
    if (cycle_count - start > watchdog_limit) {
      throw TestAbort("flush of queue " + std::to_string(q) + " never ended; " + describe_queue(q));
    }
  }
  uint64_t polled = cycle_count;
  while (read_ok(reg::queue(q, reg::kQStatus)) & 0x2) {
    wait_cycles(8);
    if (cycle_count - start > watchdog_limit) {
      throw TestAbort("flush busy of queue " + std::to_string(q) + " still set after " +
                      std::to_string(cycle_count - polled) + " cycles with every record in; " + describe_queue(q));
    }
  }
  state.flushing = false;
  state.paused = !state.resume_pending;
  state.resume_pending = false;
}

// Nothing but a settle ends a flush in our model, so a finished flush of a queue that gets no
// further command would keep the queue flushing and paused for good. Commands that pick queues by
// their state settle every finished flush first.
void Env::settle_flushes() {
  for (unsigned q = 0; q < build.num_queues; q++) settle_flush(q, false);
}

// Every configured queue with nothing outstanding, its ring indices and status against our counts
void Env::check_idle() {
  for (unsigned q = 0; q < build.num_queues; q++) {
    if (queues[q].configured) settle_flush(q, true);
  }
  wait_cycles(16);
  service();
  for (unsigned q = 0; q < build.num_queues; q++) {
    const QueueState& state = queues[q];
    if (!state.configured) continue;
    std::string name = "queue " + std::to_string(q);
    if (!state.pending.empty()) {
      checks.fail(name + " is not idle: " + describe_queue(q));
      continue;
    }
    uint32_t sq_head = read_ok(reg::queue(q, reg::kSqHead));
    uint32_t sq_tail = read_ok(reg::queue(q, reg::kSqTail));
    uint32_t cq_tail = read_ok(reg::queue(q, reg::kCqTail));
    uint32_t cq_head = read_ok(reg::queue(q, reg::kCqHead));
    uint32_t status = read_ok(reg::queue(q, reg::kQStatus));
    uint32_t control = read_ok(reg::queue(q, reg::kQCtrl));
    if (sq_head != state.sq_tail || sq_tail != state.sq_tail) {
      checks.fail(name + " SQ_HEAD " + std::to_string(sq_head) + " and SQ_TAIL " + std::to_string(sq_tail) +
                  " with nothing outstanding, testbench SQ_TAIL " + std::to_string(state.sq_tail));
    }
    if (cq_tail != state.cq_written || (!state.hold_cq && cq_head != cq_tail)) {
      checks.fail(name + " CQ_TAIL " + std::to_string(cq_tail) + " and CQ_HEAD " + std::to_string(cq_head) +
                  " with nothing outstanding, records seen up to " + std::to_string(state.cq_written));
    }
    uint32_t expected_status = state.enabled ? 0 : 1;
    if ((status & 0xFFFF) != expected_status) {
      checks.fail(name + " Q_STATUS " + hex(status) + " with nothing outstanding, expected " + hex(expected_status));
    }
    uint32_t expected_control = (state.enabled ? 1 : 0) | (state.paused ? 2 : 0);
    if ((control & 0x3) != expected_control) {
      checks.fail(name + " Q_CTRL " + hex(control) + ", expected enable and pause bits " + hex(expected_control));
    }
  }
}

// Our view of a queue and, outside reset, its ring registers, for the text of a hang
std::string Env::describe_queue(unsigned q) {
  const QueueState& state = queues[q];
  std::string text = "queue " + std::to_string(q) + ": " + std::to_string(state.pending.size()) + " pending";
  if (!state.enabled) text += ", disabled";
  if (state.paused) text += ", paused";
  if (state.flushing) text += ", flushing";
  if (state.resume_pending) text += ", resume pending";
  if (state.hold_cq) text += ", CQ_HEAD held";
  text += ", SQ_TAIL " + std::to_string(state.sq_tail);
  if (block_in_reset()) return text + ", in reset";
  static const std::pair<const char*, uint32_t> kShown[] = {
      {"SQ_HEAD", reg::kSqHead}, {"CQ_TAIL", reg::kCqTail}, {"CQ_HEAD", reg::kCqHead}, {"Q_STATUS", reg::kQStatus}};
  try {
    for (const auto& [name, offset] : kShown) {
      ApbResult result = apb_read(reg::queue(q, offset));
      text += std::string(", ") + name + " " + (offset == reg::kQStatus ? hex(result.data) : std::to_string(result.data));
    }
  } catch (const TestAbort& abort) {
    text += std::string(", registers unread (") + abort.what() + ")";
  }
  return text;
}

std::string Env::describe_busy() {
  std::string text;
  for (unsigned q = 0; q < build.num_queues; q++) {
    const QueueState& state = queues[q];
    if (!state.configured || (state.pending.empty() && !state.flushing && !state.hold_cq)) continue;
    text += (text.empty() ? "" : "; ") + describe_queue(q);
  }
  return text.empty() ? "no queue has descriptors outstanding" : text;
}

// How long after an abort a job may still complete normally. A job in its retiring context runs one
// CRC pass over its K (or 2N) decisions, writes them as output bytes and then its record. We allow the
// CRC pass eight decisions a cycle, four cycles a beat for the output and the record, the worst memory
// latency (twice the mean) for the address and the response of each, and one HARQ-out buffer of another
// job ahead of them on the write channel.
uint64_t Env::retire_bound(const PendingJob& job) const {
  uint64_t out_bytes = information_bits(job.job) / 8;
  uint64_t out_beats = (out_bytes + kBusBytes - 1) / kBusBytes;
  uint64_t harq_beats = (kMaxKw + kBusBytes - 1) / kBusBytes;
  uint64_t latency = 2 * static_cast<uint64_t>(memory.latency_mean);
  return out_bytes + 4 * (out_beats + 1) + 4 * latency + 2 * harq_beats + 64;
}

// Completion writes, seen when their B response commits them

void Env::on_write_commit(uint64_t address, const std::vector<uint64_t>& strobes, int resp) {
  track_harq_out(address, strobes, resp);
  for (int watch = 0; watch < 2; watch++) {
    if (watch_high[watch] <= watch_low[watch]) continue;
    for (size_t beat = 0; beat < strobes.size(); beat++) {
      for (int byte = 0; byte < kBusBytes; byte++) {
        uint64_t at = address + beat * kBusBytes + byte;
        if (((strobes[beat] >> byte) & 1) && at >= watch_low[watch] && at < watch_high[watch]) watch_bytes[watch]++;
      }
    }
  }
  for (unsigned q = 0; q < build.num_queues; q++) {
    QueueState& state = queues[q];
    if (!state.configured) continue;
    uint64_t low = state.cq_base;
    uint64_t high = low + static_cast<uint64_t>(kCplBytes) * state.cq_entries();
    std::map<unsigned, unsigned> bytes_per_slot;
    for (size_t beat = 0; beat < strobes.size(); beat++) {
      for (int byte = 0; byte < kBusBytes; byte++) {
        if (!((strobes[beat] >> byte) & 1)) continue;
        uint64_t at = address + beat * kBusBytes + byte;
        if (at >= low && at < high) bytes_per_slot[(at - low) / kCplBytes]++;
      }
    }
    for (const auto& [slot, count] : bytes_per_slot) {
      if (count != kCplBytes) {
        checks.fail("completion slot " + std::to_string(slot) + " of queue " + std::to_string(q) +
                    " written with " + std::to_string(count) + " bytes");
      }
      unsigned expected_slot = state.cq_written % state.cq_entries();
      if (slot != expected_slot) {
        checks.fail("queue " + std::to_string(q) + " completion written to slot " +
                    std::to_string(slot) + " instead of " + std::to_string(expected_slot));
      }
      if (resp != kOkay) {
        if (!state.pending.empty() && state.pending.front().kind == Expect::kLost) {
          // A lost record can never be consumed, so its job lets go of its buffers here
          memory.release_owner(state.pending.front().serial, "its completion write failed");
          state.pending.pop_front();
          state.completed++;
          completions_total_++;
          state.cq_written = (state.cq_written + 1) % (2 * state.cq_entries());
        } else {
          checks.fail("completion write of queue " + std::to_string(q) + " failed unexpectedly");
        }
        continue;
      }
      uint32_t record[4];
      for (unsigned word = 0; word < 4; word++) record[word] = memory.peek32(low + kCplBytes * slot + 4 * word);
      check_completion(q, record);
      state.cq_written = (state.cq_written + 1) % (2 * state.cq_entries());
    }
  }
}

void Env::check_completion(unsigned q, const uint32_t record[4]) {
  QueueState& state = queues[q];
  completions_total_++;
  completion_order.push_back(q);
  stat_done[q]++;
  if ((record[0] & 0xFF) != mct::kStatusOk) stat_error[q]++;
  bool duo_binary = !state.pending.empty() && (state.pending.front().words[0] >> 13 & 1) != 0;
  count_record(q, record, duo_binary);
  cover_completion(record);
  if (state.pending.empty()) {
    checks.fail("queue " + std::to_string(q) + " wrote a completion with no descriptor outstanding");
    return;
  }
  PendingJob job = state.pending.front();
  cover_duo_binary(job.job, job.words, record, build.num_siso);
  state.pending.pop_front();
  state.completed++;
  state.retired.emplace_back(state.cq_written, job.serial);
  if (on_completion) on_completion(q, job, record);

  unsigned status = record[0] & 0xFF;
  unsigned sq_index = record[1] & 0xFFFF;
  std::string who = "queue " + std::to_string(q) + " slot " + std::to_string(job.slot) + " tag " +
                    std::to_string(job.job.tag) + ": ";
  auto fail = [&](const std::string& message) { checks.fail(who + message); };
  if (sq_index != job.slot) {
    fail("completion carries sq_index " + std::to_string(sq_index) + ", so it is out of order");
  }

  // What the abort and flush rules allow for this descriptor
  bool may_flush = job.kind == Expect::kFlushed || job.stopped == Stopped::kFlushed ||
                   job.stopped == Stopped::kFlushRace;
  bool may_abort = job.kind == Expect::kAborted || (!job.must_finish && (job.stopped == Stopped::kAccepted ||
                                                                         job.stopped == Stopped::kRace ||
                                                                         job.stopped == Stopped::kFlushRace));
  bool may_finish = job.kind != Expect::kFlushed && job.kind != Expect::kAborted &&
                    (job.stopped == Stopped::kNo || job.stopped == Stopped::kRace ||
                     job.stopped == Stopped::kAccepted);

  if (status == mct::kStatusFlushed && may_flush) {
    const uint32_t expected[4] = {mct::kStatusFlushed, job.slot, 0, 0};
    for (unsigned word = 0; word < 4; word++) {
      if (record[word] != expected[word]) {
        char text[120];
        std::snprintf(text, sizeof text, "FLUSHED record word %u is %08x, expected %08x", word, record[word],
                      expected[word]);
        fail(text);
        break;
      }
    }
    return;
  }
  if (status == mct::kStatusAborted && may_abort) {
    check_aborted(job, record);
    return;
  }
  if (!may_finish) {
    std::string allowed = may_flush && may_abort ? "FLUSHED or ABORTED" : may_flush ? "FLUSHED" : "ABORTED";
    fail("expected " + allowed + ", got " + status_name(status));
    return;
  }

  // A job accepted before an abort completes normally only from its retiring context, and an INVALID,
  // FETCH_ERROR or DMA_ERROR result needs no stopping
  if (job.stopped == Stopped::kAccepted && job.kind == Expect::kModel && job.reason == 0) {
    uint64_t late = cycle_count - job.abort_cycle;
    if (late > retire_bound(job)) {
      fail("completed " + status_name(status) + " " + std::to_string(late) +
           " cycles after the abort, beyond the retiring allowance of " + std::to_string(retire_bound(job)) +
           " cycles, so it was not retiring and should be ABORTED");
      return;
    }
  }
  check_normal(q, job, record);
}

void Env::check_aborted(const PendingJob& job, const uint32_t record[4]) {
  std::string who = "queue " + std::to_string(job.queue) + " slot " + std::to_string(job.slot) + " tag " +
                    std::to_string(job.job.tag) + ": ";
  auto fail = [&](const std::string& message) { checks.fail(who + message); };
  bool partial = (record[1] >> 22) & 1;
  bool encode = (job.words[0] & 0xF) == mct::kOpEncode;
  uint32_t expected[4] = {mct::kStatusAborted | (job.words[0] & 0xFFFF0000u),
                          job.slot | static_cast<uint32_t>(partial) << 22 | static_cast<uint32_t>(encode) << 24,
                          job.words[1] & 0x1FFF, 0};
  // The descriptor of a fetch error was never seen, so its tag and K may read 0
  if (job.kind == Expect::kFetchError && record[0] == mct::kStatusAborted && record[2] == 0) {
    expected[0] = record[0];
    expected[2] = 0;
  }
  for (unsigned word = 0; word < 4; word++) {
    if (record[word] != expected[word]) {
      char text[120];
      std::snprintf(text, sizeof text, "ABORTED record word %u is %08x, expected %08x", word, record[word],
                    expected[word]);
      fail(text);
      return;
    }
  }
  if (job.expect_partial >= 0 && partial != (job.expect_partial != 0)) {
    fail(std::string("ABORTED with harq_partial ") + (partial ? "set" : "clear") + ", expected " +
         (job.expect_partial ? "set" : "clear"));
  }
  bool moved_data = job.reason == 0 && job.kind == Expect::kModel && job.job.op == mct::kOpDecode;
  if (!moved_data) return;

  // No output is written unless the job retires
  std::vector<uint8_t> out = memory.peek(job.job.out_addr, job.expected.out.size());
  size_t touched = std::count_if(out.begin(), out.end(), [](uint8_t byte) { return byte != kFillPattern; });
  if (touched) fail("ABORTED, but " + std::to_string(touched) + " output bytes were written");

  // harq_partial against the HARQ-out buffer, unless a later job writes the same buffer
  if (!job.expected.writes_harq_out || job.harq_old.empty()) return;
  for (unsigned other = 0; other < build.num_queues; other++) {
    for (const auto& later : queues[other].pending) {
      if (later.expected.writes_harq_out && later.job.harq_out_addr == job.job.harq_out_addr) return;
    }
  }
  std::vector<uint8_t> seen = memory.peek(job.job.harq_out_addr, job.harq_old.size());
  bool untouched = seen == job.harq_old;
  bool complete = seen == job.expected.harq_out;
  if (!partial && !untouched && !complete) {
    size_t old_bytes = 0;
    size_t new_bytes = 0;
    for (size_t i = 0; i < seen.size(); i++) {
      old_bytes += seen[i] == job.harq_old[i] && seen[i] != job.expected.harq_out[i];
      new_bytes += seen[i] == job.expected.harq_out[i] && seen[i] != job.harq_old[i];
    }
    fail("ABORTED with harq_partial clear, but the HARQ-out buffer is partly written (" +
         std::to_string(new_bytes) + " bytes new, " + std::to_string(old_bytes) + " bytes old)");
  }
  // The flag itself follows the bus: a HARQ-out burst reached the buffer and not every byte was written.
  // Beats still owed to bursts issued before the abort go out with no strobes, so an unchanged buffer can
  // go with the flag.
  if (job.harq_out_shared || job.harq_out_written.empty()) return;
  size_t written = std::count(job.harq_out_written.begin(), job.harq_out_written.end(), true);
  bool began = job.harq_out_bursts > 0 && written < job.harq_out_written.size();
  if (partial != began) {
    fail(std::string("ABORTED with harq_partial ") + (partial ? "set" : "clear") + " after " +
         std::to_string(job.harq_out_bursts) + " HARQ-out bursts with " + std::to_string(written) + " of " +
         std::to_string(job.harq_out_written.size()) + " bytes written");
  }
}

void Env::check_normal(unsigned q, const PendingJob& job, const uint32_t record[4]) {
  unsigned status = record[0] & 0xFF;
  unsigned reason = (record[0] >> 8) & 0xFF;
  unsigned tag = record[0] >> 16;
  unsigned k = record[2] & 0x1FFF;
  std::string who = "queue " + std::to_string(q) + " slot " + std::to_string(job.slot) + " tag " +
                    std::to_string(job.job.tag) + ": ";
  auto fail = [&](const std::string& message) { checks.fail(who + message); };

  if (job.kind == Expect::kFetchError) {
    const uint32_t expected[4] = {mct::kStatusFetchError, job.slot, 0, 0};
    if (record[0] != expected[0] || record[1] != expected[1] || record[2] != 0 || record[3] != 0) {
      fail("expected FETCH_ERROR with tag 0, k 0 and no flags, got " + status_name(status) + " words " +
           hex(record[0]) + " " + hex(record[1]) + " " + hex(record[2]) + " " + hex(record[3]));
    }
    return;
  }
  if (tag != job.job.tag || k != (job.job.k & 0x1FFF)) {
    fail("tag/k " + std::to_string(tag) + "/" + std::to_string(k) + " do not match the descriptor");
  }
  if (job.kind == Expect::kDmaError) {
    if (status != mct::kStatusDmaError || reason != job.expect_reason) {
      fail("expected DMA_ERROR reason " + std::to_string(job.expect_reason) + ", got " +
           status_name(status) + " reason " + std::to_string(reason));
      return;
    }
    check_dma_error(job, record);
    return;
  }
  if (job.kind == Expect::kLost) {
    fail("completion written although its write was to fail");
    return;
  }

  auto expected_words = mct::pack_completion(job.expected, job.slot);
  for (unsigned word = 0; word < 4; word++) {
    if (record[word] != expected_words[word]) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "completion word %u is %08x, model %08x (status %s/%s, reason %u/%u, iterations %u/%u, "
                    "early_stop %u/%u)",
                    word, record[word], expected_words[word], status_name(status).c_str(),
                    status_name(job.expected.status).c_str(), reason, job.expected.reason,
                    (record[1] >> 16) & 0xF, job.expected.iterations, (record[1] >> 23) & 1,
                    job.expected.early_stop);
      fail(text);
      return;
    }
  }
  if (status != mct::kStatusOk) return;

  // Output and HARQ images
  auto compare = [&](const char* what, uint64_t address, const std::vector<uint8_t>& expected) {
    std::vector<uint8_t> seen = memory.peek(address, expected.size());
    size_t wrong = 0;
    size_t first = 0;
    for (size_t i = 0; i < expected.size(); i++) {
      if (seen[i] != expected[i]) {
        if (wrong == 0) first = i;
        wrong++;
      }
    }
    if (wrong) {
      char text[160];
      std::snprintf(text, sizeof text, "%s differs in %zu of %zu bytes, first at %zu (%02x, model %02x)", what,
                    wrong, expected.size(), first, seen[first], expected[first]);
      fail(text);
    }
  };
  compare("output", job.job.out_addr, job.expected.out);
  if (job.expected.writes_harq_out) {
    bool superseded = false;
    for (unsigned other = 0; other < build.num_queues; other++) {
      for (const auto& later : queues[other].pending) {
        if (later.kind == Expect::kModel && later.expected.writes_harq_out &&
            later.job.harq_out_addr == job.job.harq_out_addr) {
          superseded = true;
        }
      }
    }
    if (!superseded) compare("harq_out", job.job.harq_out_addr, job.expected.harq_out);
  }
}

// HARQ-out writes per outstanding job, for the harq_partial flag of a DMA_ERROR record. Every write
// carries ID 0, so the B responses come in issue order and every HARQ-out write the block issued before
// a record has been counted by the time that record commits.
void Env::track_harq_out(uint64_t address, const std::vector<uint64_t>& strobes, int resp) {
  uint64_t end = address + strobes.size() * kBusBytes;
  std::vector<PendingJob*> hits;
  for (unsigned q = 0; q < build.num_queues; q++) {
    for (auto& job : queues[q].pending) {
      if (job.harq_out_written.empty()) continue;
      uint64_t low = job.job.harq_out_addr;
      uint64_t high = low + job.harq_out_written.size();
      if (end <= low || address >= high) continue;
      hits.push_back(&job);
      job.harq_out_bursts++;
      if (resp != kOkay) continue;
      for (size_t beat = 0; beat < strobes.size(); beat++) {
        for (int byte = 0; byte < kBusBytes; byte++) {
          uint64_t at = address + beat * kBusBytes + byte;
          if (((strobes[beat] >> byte) & 1) && at >= low && at < high) job.harq_out_written[at - low] = true;
        }
      }
    }
  }
  if (hits.size() > 1) {
    for (PendingJob* job : hits) job->harq_out_shared = true;
  }
}

// A DMA_ERROR record carries the tag, slot, K and encode bit of its descriptor. Only a failed output
// write (channel 4) comes after the decoder, so only that record carries the decode result.
void Env::check_dma_error(const PendingJob& job, const uint32_t record[4]) {
  std::string who = "queue " + std::to_string(job.queue) + " slot " + std::to_string(job.slot) + " tag " +
                    std::to_string(job.job.tag) + ": ";
  mct::Expected expected;
  expected.status = mct::kStatusDmaError;
  expected.reason = job.expect_reason;
  expected.tag = job.expected.tag;
  expected.k = job.expected.k;
  expected.encode = job.expected.encode;
  unsigned channel = job.expect_reason & 0x7F;
  if (channel == kChannelOutputWrite) {
    expected.iterations = job.expected.iterations;
    expected.crc_pass = job.expected.crc_pass;
    expected.crc_checked = job.expected.crc_checked;
    expected.early_stop = job.expected.early_stop;
  }

  // harq_partial is set when HARQ-out writing began, as the bus showed it before the record, and either
  // it did not finish or the error is of a rate recovery channel (1, 2 or 3). When a HARQ-out burst also
  // fell in the buffer of another outstanding job (a HARQ chain on one buffer), we cannot tell whose
  // writing began, so either value is accepted.
  bool partial = (record[1] >> 22) & 1;
  size_t written = std::count(job.harq_out_written.begin(), job.harq_out_written.end(), true);
  if (job.harq_out_shared) {
    expected.harq_partial = partial;
  } else if (!job.harq_out_written.empty()) {
    expected.harq_partial = job.harq_out_bursts > 0 &&
                            (channel < kChannelOutputWrite || written < job.harq_out_written.size());
  }

  auto words = mct::pack_completion(expected, job.slot);
  for (unsigned word = 0; word < 4; word++) {
    if (record[word] == words[word]) continue;
    char text[240];
    std::snprintf(text, sizeof text,
                  "DMA_ERROR record word %u is %08x, expected %08x (iterations %u/%u, crc_pass %u/%u, "
                  "crc_checked %u/%u, early_stop %u/%u, harq_partial %u/%u after %u HARQ-out bursts with "
                  "%zu of %zu bytes written)",
                  word, record[word], words[word], (record[1] >> 16) & 0xF, expected.iterations,
                  (record[1] >> 20) & 1, expected.crc_pass, (record[1] >> 21) & 1, expected.crc_checked,
                  (record[1] >> 23) & 1, expected.early_stop, static_cast<unsigned>(partial),
                  static_cast<unsigned>(expected.harq_partial), job.harq_out_bursts, written,
                  job.harq_out_written.size());
    checks.fail(who + text);
    return;
  }
}

// Statistics

bool QueueStats::operator==(const QueueStats& other) const {
  return ok == other.ok && crc_fail == other.crc_fail && invalid == other.invalid &&
         fetch_error == other.fetch_error && dma_error == other.dma_error && aborted == other.aborted &&
         flushed == other.flushed && bits == other.bits && iterations == other.iterations &&
         early_stop == other.early_stop;
}

std::string QueueStats::text() const {
  char line[240];
  std::snprintf(line, sizeof line,
                "ok %u crc_fail %u invalid %u fetch_error %u dma_error %u aborted %u flushed %u bits %llu "
                "iterations %u early_stop %u",
                ok, crc_fail, invalid, fetch_error, dma_error, aborted, flushed,
                static_cast<unsigned long long>(bits), iterations, early_stop);
  return line;
}

void Env::count_record(unsigned q, const uint32_t record[4], bool duo_binary) {
  QueueState& state = queues[q];
  state.stats_history.emplace_back(cycle_count, state.stats);
  if (state.stats_history.size() > kStatsHistory) state.stats_history.pop_front();
  QueueStats& stats = state.stats;
  bool crc_pass = (record[1] >> 20) & 1;
  bool crc_checked = (record[1] >> 21) & 1;
  bool encode = (record[1] >> 24) & 1;
  switch (record[0] & 0xFF) {
    case mct::kStatusOk:
      if (crc_checked && !crc_pass) {
        stats.crc_fail++;
      } else {
        stats.ok++;
      }
      if (!encode) stats.bits = (stats.bits + (record[2] & 0x1FFF) * (duo_binary ? 2 : 1)) & 0xFFFFFFFFFFFFull;
      break;
    case mct::kStatusInvalid: stats.invalid++; break;
    case mct::kStatusAborted: stats.aborted++; break;
    case mct::kStatusFlushed: stats.flushed++; break;
    case mct::kStatusDmaError: stats.dma_error++; break;
    case mct::kStatusFetchError: stats.fetch_error++; break;
    default: break;
  }
  if (!encode) stats.iterations += (record[1] >> 16) & 0xF;
  stats.early_stop += (record[1] >> 23) & 1;
}

QueueStats QueueStats::operator-(const QueueStats& base) const {
  QueueStats result;
  result.ok = ok - base.ok;
  result.crc_fail = crc_fail - base.crc_fail;
  result.invalid = invalid - base.invalid;
  result.fetch_error = fetch_error - base.fetch_error;
  result.dma_error = dma_error - base.dma_error;
  result.aborted = aborted - base.aborted;
  result.flushed = flushed - base.flushed;
  result.bits = (bits - base.bits) & 0xFFFFFFFFFFFFull;
  result.iterations = iterations - base.iterations;
  result.early_stop = early_stop - base.early_stop;
  return result;
}

// Snapshot, then read. The snapshot splits the records of the queue in B response order. A record whose
// B response falls within the window before the snapshot may sit on either side, one that comes after it
// never in it. With clear, the records after the split are the first ones of the new count.
void Env::check_qstat(unsigned q, bool clear) {
  QueueState& state = queues[q];
  ApbResult control = apb_write(reg::qstat(q, reg::kQStatCtrl), clear ? 3 : 1);
  uint64_t taken = cycle_count;
  QueueStats seen;
  uint32_t words[11];
  bool refused = control.error;
  for (unsigned i = 0; i < 11; i++) {
    ApbResult result = apb_read(reg::qstat(q, reg::kQStatOk + 4 * i));
    refused |= result.error;
    words[i] = result.data;
  }
  std::string name = "queue " + std::to_string(q) + " QSTAT";
  if (refused) {
    checks.fail(name + " access refused with PSLVERR");
    return;
  }
  seen.ok = words[0];
  seen.crc_fail = words[1];
  seen.invalid = words[2];
  seen.fetch_error = words[3];
  seen.dma_error = words[4];
  seen.aborted = words[5];
  seen.flushed = words[6];
  seen.bits = words[7] | static_cast<uint64_t>(words[8] & 0xFFFF) << 32;
  seen.iterations = words[9];
  seen.early_stop = words[10];
  if (words[8] >> 16) checks.fail(name + "_BITS_HI has bits above 15 set: " + hex(words[8]));

  // Candidate splits: before history entry i, or after the last record
  auto& history = state.stats_history;
  size_t split = history.size() + 1;
  for (size_t i = 0; i <= history.size() && split > history.size(); i++) {
    bool late_enough = i == history.size() || history[i].first + kSnapshotWindow >= taken;
    bool early_enough = i == 0 || history[i - 1].first <= taken;
    const QueueStats& counted = i == history.size() ? state.stats : history[i].second;
    if (late_enough && early_enough && seen == counted) split = i;
  }
  if (split > history.size()) {
    checks.fail(name + " snapshot " + seen.text() + ", testbench counts " + state.stats.text());
    if (clear) {
      state.stats = QueueStats{};
      history.clear();
    }
    return;
  }
  if (!clear) return;

  // The records behind the split start the new count. The last record before the clear tells how
  // close the race was.
  size_t last = history.size();
  for (size_t i = 0; i < history.size(); i++) {
    if (history[i].first <= taken) last = i;
  }
  if (last < history.size()) {
    uint64_t distance = taken - history[last].first;
    if (distance <= kRaceCycles) {
      qstat_races++;
      if (last >= split) qstat_races_after++;
    }
    if (checks.verbose) {
      std::printf("  queue %u QSTAT clear at cycle %llu, %llu cycles after a record counted %s it\n", q,
                  static_cast<unsigned long long>(taken), static_cast<unsigned long long>(distance),
                  last < split ? "before" : "after");
    }
  }
  QueueStats base = split == history.size() ? state.stats : history[split].second;
  std::deque<std::pair<uint64_t, QueueStats>> kept;
  for (size_t i = split; i < history.size(); i++) kept.emplace_back(history[i].first, history[i].second - base);
  history = kept;
  state.stats = state.stats - base;
}

// Start the clear a set number of cycles after the memory offers the B response of a record of the
// queue, so the clear meets the record on its way into the counters
void Env::clear_qstat_after_record(unsigned q, unsigned delay) {
  const QueueState& state = queues[q];
  uint64_t low = state.cq_base;
  uint64_t high = low + static_cast<uint64_t>(kCplBytes) * state.cq_entries();
  uint64_t start = cycle_count;
  uint64_t address = 0;
  while (!state.configured || !memory.offered_response(address) || address < low || address >= high) {
    tick();
    if (cycle_count % 16 == 0) service();
    if (cycle_count - start > watchdog_limit) {
      throw TestAbort("no record of queue " + std::to_string(q) + " came for a QSTAT clear within " +
                      std::to_string(watchdog_limit) + " cycles; " + describe_queue(q));
    }
  }
  ticks(delay);
  check_qstat(q, true);
}

// QSTAT_CTRL.clear alone, between records. The live counters restart and the snapshot registers keep
// what the last snapshot took.
void Env::clear_qstat_only(unsigned q) {
  QueueState& state = queues[q];
  if (!state.stats_history.empty() && state.stats_history.back().first + kSnapshotWindow >= cycle_count) {
    throw TestAbort("qstat clear snapshot=0 needs the queue's records to have settled");
  }
  ApbResult result = apb_write(reg::qstat(q, reg::kQStatCtrl), 2);
  if (result.error) checks.fail("queue " + std::to_string(q) + " QSTAT clear refused with PSLVERR");
  state.stats = QueueStats{};
  state.stats_history.clear();
}

// Ring indices and statistics read back at the end of a test
void Env::finish_checks() {
  for (unsigned q = 0; q < build.num_queues; q++) check_qstat(q, false);
  for (unsigned q = 0; q < build.num_queues; q++) {
    QueueState& state = queues[q];
    if (!state.configured) continue;
    uint32_t cq_tail = read_ok(reg::queue(q, reg::kCqTail));
    uint32_t sq_head = read_ok(reg::queue(q, reg::kSqHead));
    if (cq_tail != state.cq_written) {
      checks.fail("queue " + std::to_string(q) + " CQ_TAIL " + std::to_string(cq_tail) + ", completions seen up to " +
                  std::to_string(state.cq_written));
    }
    uint32_t done = read_ok(reg::queue(q, reg::kStatDone));
    uint32_t errors = read_ok(reg::queue(q, reg::kStatError));
    if (done != stat_done[q] || errors != stat_error[q]) {
      checks.fail("queue " + std::to_string(q) + " STAT_DONE/STAT_ERROR " + std::to_string(done) + "/" +
                  std::to_string(errors) + ", completions seen " + std::to_string(stat_done[q]) + "/" +
                  std::to_string(stat_error[q]));
    }
    if (state.flushing) settle_flush(q, true);
    if (sq_head != state.sq_tail) {
      checks.fail("queue " + std::to_string(q) + " SQ_HEAD " + std::to_string(sq_head) + " after every completion, SQ_TAIL " +
                  std::to_string(state.sq_tail));
    }
  }
}

}  // namespace tb
