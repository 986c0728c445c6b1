// Clock, reset, APB master, rings and scoreboard of the top-level testbench
#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "Vmct_top.h"
#include "verilated.h"

namespace tb {

Checks checks;
uint64_t cycle_count = 0;

void Checks::fail(const std::string& message) {
  if (failures_ == 0) first_ = message;
  if (failures_ < 20 || verbose) std::printf("  [%llu] error: %s\n", static_cast<unsigned long long>(cycle_count), message.c_str());
  failures_++;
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
constexpr uint64_t kAssertionLimit = 20;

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
  top_->pprot = 0;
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
  if (write && !result.error) track_table_write(address, data, strobe);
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

void Env::setup_queue(unsigned q, unsigned sq_log2, unsigned cq_log2, bool enable) {
  QueueState& state = queues[q];
  state = QueueState{};
  state.sq_log2 = sq_log2;
  state.cq_log2 = cq_log2;
  state.sq_base = allocate(static_cast<uint64_t>(kDescBytes) << sq_log2, 4096);
  state.cq_base = allocate(static_cast<uint64_t>(kCplBytes) << cq_log2, 4096);
  state.configured = true;
  memory.add_region(state.sq_base, static_cast<uint64_t>(kDescBytes) << sq_log2, 0, false,
                    "sq" + std::to_string(q));
  memory.add_region(state.cq_base, static_cast<uint64_t>(kCplBytes) << cq_log2, -1, true,
                    "cq" + std::to_string(q));

  // The block keeps its ring indices across a ring move, so we continue from SQ_HEAD
  uint32_t head = read_ok(reg::queue(q, reg::kSqHead));
  uint32_t cq_head = read_ok(reg::queue(q, reg::kCqTail));
  write_ok(reg::queue(q, reg::kSqBaseLo), static_cast<uint32_t>(state.sq_base));
  write_ok(reg::queue(q, reg::kSqBaseHi), static_cast<uint32_t>(state.sq_base >> 32));
  write_ok(reg::queue(q, reg::kSqSize), sq_log2);
  write_ok(reg::queue(q, reg::kCqBaseLo), static_cast<uint32_t>(state.cq_base));
  write_ok(reg::queue(q, reg::kCqBaseHi), static_cast<uint32_t>(state.cq_base >> 32));
  write_ok(reg::queue(q, reg::kCqSize), cq_log2);
  state.sq_tail = head % (2u << sq_log2);
  state.sq_tail_base = state.sq_tail;
  state.cq_written = cq_head % (2u << cq_log2);
  state.cq_released = state.cq_written;
  if (enable) {
    uint32_t control = read_ok(reg::queue(q, reg::kQCtrl));
    write_ok(reg::queue(q, reg::kQCtrl), control | 1);
  }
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
    if (waited > watchdog_limit) throw TestAbort("submission ring of queue " + std::to_string(q) + " never drained");
  }

  // Memory images
  const mct::Job& fields = job.job;
  bool valid = job.reason == 0 && job.kind != Expect::kFetchError;
  bool decode = fields.op == mct::kOpDecode;
  bool moves_data = job.kind != Expect::kFlushed && job.kind != Expect::kFetchError;
  if (valid && moves_data) {
    memory.poke(fields.in_addr, images.in.data(), images.in.size());
    memory.add_region(fields.in_addr, round_up(images.in.size(), 64), decode ? 1 : 3, false, "in");
    if (decode && fields.harq == mct::kHarqCombine) {
      if (!chained_harq) memory.poke(fields.harq_in_addr, images.harq_in.data(), images.harq_in.size());
      memory.add_region(fields.harq_in_addr, round_up(images.harq_in.size(), 64), 2, false, "harq_in");
    }
    if (decode && (fields.harq == mct::kHarqStore || fields.harq == mct::kHarqCombine)) {
      memory.add_region(fields.harq_out_addr, job.expected.harq_out.size(), -1, true, "harq_out");
    }
    uint64_t out_bytes = decode ? fields.k / 8 : (fields.e + 7) / 8;
    std::vector<uint8_t> fill(out_bytes, kFillPattern);
    memory.poke(fields.out_addr, fill.data(), fill.size());
    memory.add_region(fields.out_addr, out_bytes, -1, true, "out");
  }

  // Descriptor and doorbell
  job.slot = state.sq_tail % ring;
  uint8_t bytes[kDescBytes];
  for (unsigned word = 0; word < 16; word++) {
    for (unsigned byte = 0; byte < 4; byte++) bytes[4 * word + byte] = static_cast<uint8_t>(job.words[word] >> (8 * byte));
  }
  memory.poke(state.sq_base + kDescBytes * job.slot, bytes, kDescBytes);
  state.sq_tail = (state.sq_tail + 1) % wrap;
  job.submit_cycle = cycle_count;
  job.serial = next_serial++;
  state.pending.push_back(job);
  state.submitted++;
  ApbResult result = apb_write(reg::queue(q, reg::kSqTail), state.sq_tail);
  if (result.error) checks.fail("doorbell of queue " + std::to_string(q) + " refused");
}

// Completion ring service

void Env::service() {
  if (in_service_) return;
  in_service_ = true;
  for (unsigned q = 0; q < build.num_queues; q++) {
    QueueState& state = queues[q];
    if (!state.configured || state.cq_released == state.cq_written) continue;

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
    if (cycle_count - last_change > watchdog_limit || cycle_count - start > limit) {
      std::string detail;
      for (unsigned q = 0; q < build.num_queues; q++) {
        if (!queues[q].pending.empty()) {
          detail += " q" + std::to_string(q) + ":" + std::to_string(queues[q].pending.size());
        }
      }
      throw TestAbort("hang: no completion for " + std::to_string(cycle_count - last_change) +
                      " cycles, pending" + detail);
    }
  }
  service();
}

void Env::mark_flush(unsigned q) {
  for (auto& job : queues[q].pending) {
    job.may_abort = true;
    job.may_flush = true;
  }
}

void Env::mark_abort(unsigned q) {
  for (auto& job : queues[q].pending) job.may_abort = true;
}

// Completion writes, seen when their B response commits them

void Env::on_write_commit(uint64_t address, const std::vector<uint64_t>& strobes, int resp) {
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
        state.lost_completions++;
        if (!state.pending.empty() && state.pending.front().kind == Expect::kLost) {
          state.pending.pop_front();
          state.completed++;
          completions_total_++;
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
  if (state.pending.empty()) {
    checks.fail("queue " + std::to_string(q) + " wrote a completion with no descriptor outstanding");
    return;
  }
  PendingJob job = state.pending.front();
  state.pending.pop_front();
  state.completed++;
  if (on_completion) on_completion(q, job, record);

  unsigned status = record[0] & 0xFF;
  unsigned reason = (record[0] >> 8) & 0xFF;
  unsigned tag = record[0] >> 16;
  unsigned sq_index = record[1] & 0xFFFF;
  unsigned k = record[2] & 0x1FFF;
  stat_done[q]++;
  if (status != mct::kStatusOk) stat_error[q]++;
  std::string who = "queue " + std::to_string(q) + " slot " + std::to_string(job.slot) + " tag " +
                    std::to_string(job.job.tag) + ": ";
  auto fail = [&](const std::string& message) { checks.fail(who + message); };

  if (sq_index != job.slot) {
    fail("completion carries sq_index " + std::to_string(sq_index) + ", so it is out of order");
  }
  if (job.kind == Expect::kAny) return;
  if (job.kind == Expect::kFetchError) {
    if (status != mct::kStatusFetchError || tag != 0 || k != 0) {
      fail("expected FETCH_ERROR with tag 0 and k 0, got " + status_name(status) + " tag " +
           std::to_string(tag) + " k " + std::to_string(k));
    }
    return;
  }
  // A FLUSHED record carries only its ring slot
  bool flushed = status == mct::kStatusFlushed;
  if (tag != (flushed ? 0 : job.job.tag) || k != (flushed ? 0 : job.job.k & 0x1FFF)) {
    fail("tag/k " + std::to_string(tag) + "/" + std::to_string(k) + " do not match the descriptor");
  }
  if (job.kind == Expect::kFlushed) {
    if (status != mct::kStatusFlushed) fail("expected FLUSHED, got " + status_name(status));
    return;
  }
  if (job.kind == Expect::kDmaError) {
    if (status != mct::kStatusDmaError || reason != job.expect_reason) {
      fail("expected DMA_ERROR reason " + std::to_string(job.expect_reason) + ", got " +
           status_name(status) + " reason " + std::to_string(reason));
    }
    return;
  }
  if (job.kind == Expect::kLost) {
    fail("completion written although its write was to fail");
    return;
  }

  // Flush and abort outcomes, FLUSHED only after every ABORTED or normal one
  if (status != job.expected.status) {
    if (job.may_flush && status == mct::kStatusFlushed) {
      state.flushed_seen = true;
      return;
    }
    if (job.may_abort && status == mct::kStatusAborted && !state.flushed_seen) return;
  }
  if (state.flushed_seen && job.may_flush) {
    fail("completion " + status_name(status) + " after a FLUSHED one");
    return;
  }

  auto expected_words = mct::pack_completion(job.expected, job.slot);
  for (unsigned word = 0; word < 4; word++) {
    if (record[word] != expected_words[word]) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "completion word %u is %08x, model %08x (status %s/%s, reason %u/%u, iterations %u/%u)",
                    word, record[word], expected_words[word], status_name(status).c_str(),
                    status_name(job.expected.status).c_str(), reason, job.expected.reason,
                    (record[1] >> 16) & 0xF, job.expected.iterations);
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

// Ring indices and statistics read back at the end of a test
void Env::finish_checks() {
  for (unsigned q = 0; q < build.num_queues; q++) {
    QueueState& state = queues[q];
    if (!state.configured || state.lost_completions) continue;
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
    if (sq_head != state.sq_tail) {
      checks.fail("queue " + std::to_string(q) + " SQ_HEAD " + std::to_string(sq_head) + " after every completion, SQ_TAIL " +
                  std::to_string(state.sq_tail));
    }
  }
}

}  // namespace tb
