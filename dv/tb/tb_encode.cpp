// Encode jobs in the top-level testbench
//
// We keep a record of every encode job: its information bits, which of its
// output bytes have been committed, and how it completed. The records let a
// decode job take its LLRs from an encode job's output (loop-back), require a
// normal end of an aborted job whose output was already complete, and give the
// encoder's cycles per job.
#include "tb_encode.h"

#include <algorithm>
#include <cstdio>

#include "tb_commands.h"

namespace tb {

namespace {

constexpr int kNoiselessLlr = 20;
constexpr double kDefaultEbN0 = 1.5;
constexpr uint32_t kEncodeBit = 1u << 24;
constexpr uint32_t kDecodeFlags = 0xFFu << 16;
constexpr uint64_t kSweepIdleLimit = 2000000;
constexpr unsigned kLateBurstLimit = 3;

uint64_t number(const std::string& text) {
  char* end = nullptr;
  uint64_t value = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != 0) throw TestAbort("bad number '" + text + "'");
  return value;
}

bool has(const EncodeSupport::Args& args, const char* key) { return args.count(key) != 0; }

uint64_t get(const EncodeSupport::Args& args, const char* key, uint64_t fallback) {
  auto found = args.find(key);
  return found == args.end() ? fallback : number(found->second);
}

// "A-B" or "A"
void range_of(const std::string& text, unsigned& first, unsigned& last) {
  size_t dash = text.find('-');
  first = static_cast<unsigned>(number(text.substr(0, dash)));
  last = dash == std::string::npos ? first : static_cast<unsigned>(number(text.substr(dash + 1)));
}

// Every block size of the LTE interleaver table
std::vector<unsigned> lte_sizes() {
  std::vector<unsigned> sizes;
  for (unsigned k = 40; k <= 512; k += 8) sizes.push_back(k);
  for (unsigned k = 528; k <= 1024; k += 16) sizes.push_back(k);
  for (unsigned k = 1056; k <= 2048; k += 32) sizes.push_back(k);
  for (unsigned k = 2112; k <= 6144; k += 64) sizes.push_back(k);
  return sizes;
}

}  // namespace

EncodeSupport::EncodeSupport(Env& env, LineRunner run_line) : env_(env), run_line_(std::move(run_line)) {
  auto previous_write = env_.memory.on_write_commit;
  env_.memory.on_write_commit = [this, previous_write](uint64_t address, const std::vector<uint64_t>& strobes,
                                                       int resp) {
    on_write(address, strobes, resp);
    if (previous_write) previous_write(address, strobes, resp);
  };
  env_.on_completion = [this](unsigned q, const PendingJob& job, const uint32_t record[4]) {
    on_completion(q, job, record);
  };
}

EncodeSupport::EncodeRecord* EncodeSupport::find_tag(unsigned tag) {
  EncodeRecord* found = nullptr;
  for (auto& [serial, record] : records_) {
    if (record.job.tag == tag) found = &record;
  }
  return found;
}

// Submit hooks

void EncodeSupport::adjust_job(const Args& args, mct::Job& job) {
  have_loop_back_ = false;
  if (!has(args, "llr_from")) return;
  const std::string& source = args.at("llr_from");
  if (source.rfind("encode:", 0) != 0) throw TestAbort("llr_from must be encode:TAG");
  unsigned tag = static_cast<unsigned>(number(source.substr(7)));
  EncodeRecord* record = find_tag(tag);
  if (!record) throw TestAbort("llr_from: no encode job with tag " + std::to_string(tag));

  // The decode job takes the block and rate matching of its source unless the line says otherwise
  const mct::Job& from = record->job;
  if (!has(args, "k")) job.k = from.k;
  if (!has(args, "f1")) job.f1 = from.f1;
  if (!has(args, "f2")) job.f2 = from.f2;
  if (!has(args, "e")) job.e = from.e;
  if (!has(args, "rv")) job.rv = from.rv;
  if (!has(args, "ncb")) job.ncb = from.ncb;
  if (!has(args, "filler")) job.filler = from.filler;
  if (from.code == mct::kCodeDuoBinary) {
    job.code = from.code;
    job.p2 = from.p2;
    job.p3 = from.p3;
    job.y_pattern = from.y_pattern;
    job.y_period = from.y_period;
    job.w_pattern = from.w_pattern;
    job.w_period = from.w_period;
  }
  pending_loop_back_ = LoopBack{};
  pending_loop_back_.source_tag = tag;
  have_loop_back_ = true;
}

void EncodeSupport::adjust_images(const Args& args, const mct::Job& job, uint64_t seed, mct::JobImages& images) {
  // Ones in the filler part of the input buffer, which the encoder must read as 0
  if (job.op == mct::kOpEncode) {
    for (unsigned i = 0; i < job.filler; i++) images.in[i / 8] |= static_cast<uint8_t>(1u << (i % 8));
    return;
  }
  if (!have_loop_back_) return;

  // Wait for the source job, then send its output bytes as they are in memory through the channel
  EncodeRecord* source = find_tag(pending_loop_back_.source_tag);
  wait_done({source});
  if (source->status != mct::kStatusOk) {
    checks.fail("loop-back: encode job tag " + std::to_string(source->job.tag) + " completed with " +
                status_name(source->status));
  }
  std::vector<uint8_t> bytes = env_.memory.peek(source->job.out_addr, (source->job.e + 7) / 8);
  std::vector<uint8_t> bits = mct::unpack_bits(bytes, source->job.e);
  bits.resize(job.e, 0);
  images.in.assign(job.e, 0);
  if (get(args, "noiseless", 0)) {
    for (unsigned i = 0; i < job.e; i++) images.in[i] = static_cast<uint8_t>(bits[i] ? -kNoiselessLlr : kNoiselessLlr);
  } else {
    mct::Rng rng(seed);
    double snr = has(args, "snr") ? std::stod(args.at("snr")) : kDefaultEbN0;
    std::vector<int8_t> llrs = mct::channel_llrs(bits, snr, rng);
    for (unsigned i = 0; i < job.e; i++) images.in[i] = static_cast<uint8_t>(llrs[i]);
  }
  pending_loop_back_.info_bytes = mct::pack_bits(source->info);
}

void EncodeSupport::note_submit(const Args& args, const PendingJob& pending, const mct::JobImages& images) {
  (void)args;
  uint64_t serial = env_.next_serial;
  if (pending.job.op == mct::kOpEncode && pending.reason == 0) {
    EncodeRecord record;
    record.job = pending.job;
    record.info = images.info;
    record.written.assign((pending.job.e + 7) / 8, 0);
    records_[serial] = record;
  }
  if (!have_loop_back_) return;
  have_loop_back_ = false;

  // The model must get the block back from the design's encoder output, or the loop is broken
  const mct::Expected& expected = pending.expected;
  if (pending.reason != 0) {
    checks.fail("loop-back decode job is INVALID with reason " + std::to_string(pending.reason));
  } else if (expected.out != pending_loop_back_.info_bytes || (pending.job.crc && !expected.crc_pass)) {
    checks.fail("loop-back: the model does not decode encode job tag " + std::to_string(pending_loop_back_.source_tag) +
                "'s output back to its block" + (expected.crc_pass ? "" : " (CRC fails)"));
  }
}

// Abort and flush

// Encode rules, from SQ_HEAD read just before the Q_CMD write; the general rules are the scoreboard's
void EncodeSupport::before_stop(unsigned q, unsigned head_before) {
  const QueueState& state = env_.queues[q];
  unsigned wrap = 2 * state.sq_entries();
  size_t accepted = (head_before + wrap - state.first_index()) % wrap;
  planned_.clear();
  encode_in_queue_ = false;
  size_t index = 0;
  for (const PendingJob& job : state.pending) {
    auto found = records_.find(job.serial);
    bool before = index++ < accepted;
    if (found == records_.end()) continue;
    encode_in_queue_ = true;
    const std::vector<uint8_t>& written = found->second.written;
    bool complete = std::all_of(written.begin(), written.end(), [](uint8_t byte) { return byte != 0; });
    found->second.accepted_at_stop = before;
    found->second.complete_at_stop = before && complete;
    if (!before || job.kind != Expect::kModel) continue;
    if (complete) {
      planned_[job.serial] = Stop::kNormal;
    } else if (abort_tags_.erase(job.job.tag)) {
      planned_[job.serial] = Stop::kAborted;
    }
  }
}

void EncodeSupport::after_stop(unsigned q, bool flush, bool refused) {
  unsigned normal = 0;
  unsigned aborted = 0;
  if (!refused) {
    for (const auto& [serial, stop] : planned_) {
      stops_[serial] = stop;
      (stop == Stop::kNormal ? normal : aborted)++;
    }
  }
  if (encode_in_queue_) {
    std::printf("  %s of queue %u: %u encode jobs must complete normally, %u must be ABORTED\n",
                flush ? "flush" : "abort", q, normal, aborted);
  }
  for (unsigned tag : abort_tags_) {
    checks.fail("harness: tag " + std::to_string(tag) + " was to be stopped, but it was not accepted before the " +
                (flush ? "flush" : "abort"));
  }
  abort_tags_.clear();
  planned_.clear();
}

// Output bytes committed by their B response

void EncodeSupport::on_write(uint64_t address, const std::vector<uint64_t>& strobes, int resp) {
  if (log_writes_) write_log_.push_back(Burst{address, strobes.size() * kBusBytes});
  if (resp != kOkay) return;
  for (auto& [serial, record] : records_) {
    if (record.done) continue;
    uint64_t low = record.job.out_addr;
    uint64_t high = low + record.written.size();
    if (address >= high || address + strobes.size() * kBusBytes <= low) continue;
    for (size_t beat = 0; beat < strobes.size(); beat++) {
      for (int byte = 0; byte < kBusBytes; byte++) {
        uint64_t at = address + beat * kBusBytes + byte;
        if (((strobes[beat] >> byte) & 1) && at >= low && at < high) record.written[at - low] = 1;
      }
    }
  }
}

// Completion records of encode jobs and of jobs caught by an abort or a flush

void EncodeSupport::on_completion(unsigned q, const PendingJob& job, const uint32_t record[4]) {
  unsigned status = record[0] & 0xFF;
  std::string who = "queue " + std::to_string(q) + " slot " + std::to_string(job.slot) + " tag " +
                    std::to_string(job.job.tag) + ": ";

  auto stop = stops_.find(job.serial);
  if (stop != stops_.end()) {
    bool normal = status == job.expected.status;
    if (stop->second == Stop::kNormal && !normal) {
      checks.fail(who + status_name(status) + ", but its output was completely written before the abort");
    }
    if (stop->second == Stop::kAborted && status != mct::kStatusAborted) {
      checks.fail(who + status_name(status) + ", but it was accepted and its output could not be complete");
    }
    stops_.erase(stop);
  }

  auto found = records_.find(job.serial);
  if (found == records_.end()) return;
  EncodeRecord& encode = found->second;
  encode.done = true;
  encode.status = status;
  encode.submit_cycle = job.submit_cycle;
  encode.done_cycle = cycle_count;
  // A wrong status is reported by the scoreboard, so we check the fields of the statuses an encode job can have
  if (status == mct::kStatusInvalid || status == mct::kStatusFetchError) return;

  // Fields of an encode record
  char text[160];
  if (status == mct::kStatusFlushed) {
    if ((record[0] & 0xFFFFFF00u) || (record[1] & 0xFFFF0000u) || record[2] || record[3]) {
      std::snprintf(text, sizeof text, "FLUSHED record %08x %08x %08x %08x carries more than its ring slot",
                    record[0], record[1], record[2], record[3]);
      checks.fail(who + text);
    }
    return;
  }
  if (!(record[1] & kEncodeBit) || (record[1] & kDecodeFlags) || (record[1] >> 25) || (record[2] >> 13) ||
      record[3]) {
    std::snprintf(text, sizeof text, "%s record words 1-3 %08x %08x %08x, expected encode bit only",
                  status_name(status).c_str(), record[1], record[2], record[3]);
    checks.fail(who + text);
  }
  if (status == mct::kStatusAborted) {
    if (((record[0] >> 8) & 0xFF) != 0 || (record[0] >> 16) != job.job.tag || record[2] != job.job.k) {
      std::snprintf(text, sizeof text, "ABORTED record %08x %08x %08x lacks the tag or K of its descriptor",
                    record[0], record[1], record[2]);
      checks.fail(who + text);
    }
  }
}

// Waiting

void EncodeSupport::wait_done(const std::vector<EncodeRecord*>& records) {
  uint64_t start = cycle_count;
  auto all_done = [&] {
    return std::all_of(records.begin(), records.end(), [](const EncodeRecord* record) { return record->done; });
  };
  while (!all_done()) {
    env_.wait_cycles(1);
    if (cycle_count % 16 == 0) env_.service();
    if (cycle_count - start > env_.watchdog_limit) {
      std::string tags;
      for (const EncodeRecord* record : records) {
        if (!record->done) tags += " " + std::to_string(record->job.tag);
      }
      throw TestAbort("hang: encode jobs with tags" + tags + " not complete after " +
                      std::to_string(cycle_count - start) + " cycles; " + env_.describe_busy());
    }
  }
}

// Until that many output bytes have their B responses, or the job has completed
void EncodeSupport::wait_output(const EncodeRecord& record, size_t bytes) {
  uint64_t start = cycle_count;
  auto written = [&] {
    return static_cast<size_t>(std::count(record.written.begin(), record.written.end(), 1)) >= bytes;
  };
  while (!record.done && !written()) {
    env_.wait_cycles(1);
    if (cycle_count % 16 == 0) env_.service();
    if (cycle_count - start > env_.watchdog_limit) {
      size_t count = static_cast<size_t>(std::count(record.written.begin(), record.written.end(), 1));
      throw TestAbort("hang: encode job tag " + std::to_string(record.job.tag) + " wrote " + std::to_string(count) +
                      " of " + std::to_string(bytes) + " output bytes in " + std::to_string(cycle_count - start) +
                      " cycles; " + env_.describe_busy());
    }
  }
}

void EncodeSupport::wait_queue(unsigned q, size_t left) {
  uint64_t start = cycle_count;
  unsigned seen = env_.queues[q].completed;
  while (env_.queues[q].pending.size() > left) {
    env_.wait_cycles(1);
    if (cycle_count % 16 == 0) env_.service();
    if (env_.queues[q].completed != seen) {
      seen = env_.queues[q].completed;
      start = cycle_count;
    }
    if (cycle_count - start > env_.watchdog_limit) {
      throw TestAbort("hang: no record for " + std::to_string(cycle_count - start) + " cycles while waiting for " +
                      std::to_string(left) + " or fewer outstanding; " + env_.describe_queue(q));
    }
  }
}

// Performance figures

EncodeSupport::PerfSnapshot EncodeSupport::read_perf() {
  PerfSnapshot snapshot;
  snapshot.cycles = env_.read_ok(reg::kPerfCycles);
  snapshot.busy = env_.read_ok(reg::kPerfBusy);
  snapshot.blocks = env_.read_ok(reg::kPerfBlocks);
  snapshot.idle_ready = env_.read_ok(reg::kPerfIdleReady);
  snapshot.idle_not_ready = env_.read_ok(reg::kPerfIdleNotReady);
  snapshot.idle_max = env_.read_ok(reg::kPerfIdleMax);
  return snapshot;
}

// enc perf save=NAME, or enc perf compare=NAME k=K tol=T idle_max=N
void EncodeSupport::perf(const Args& args, TestOutcome& outcome) {
  PerfSnapshot now = read_perf();
  if (has(args, "save")) {
    saved_[args.at("save")] = now;
    std::printf("  perf %s: cycles %u busy %u blocks %u idle ready %u not ready %u max %u\n", args.at("save").c_str(),
                now.cycles, now.busy, now.blocks, now.idle_ready, now.idle_not_ready, now.idle_max);
    return;
  }
  if (!has(args, "compare") || !has(args, "k")) throw TestAbort("enc perf needs save=NAME, or compare=NAME and k=K");
  auto found = saved_.find(args.at("compare"));
  if (found == saved_.end()) throw TestAbort("enc perf: nothing saved as " + args.at("compare"));
  const PerfSnapshot& alone = found->second;
  double k = static_cast<double>(get(args, "k", 0));
  double tolerance = has(args, "tol") ? std::stod(args.at("tol")) : 0.02;
  uint32_t idle_limit = static_cast<uint32_t>(get(args, "idle_max", 64));
  if (!alone.blocks || !alone.cycles || !now.blocks || !now.cycles) {
    checks.fail("enc perf: the counters show no decoded block");
    return;
  }
  double rate_alone = k * alone.blocks / alone.cycles;
  double rate_now = k * now.blocks / now.cycles;
  char text[400];
  std::snprintf(text, sizeof text,
                "%s %s: decode alone %.3f bits/clock (%u blocks, busy %u, idle ready %u, not ready %u, max %u), "
                "with encode traffic %.3f bits/clock (%u blocks, busy %u, idle ready %u, not ready %u, max %u)",
                args.at("compare").c_str(), env_.build.name, rate_alone, alone.blocks, alone.busy, alone.idle_ready,
                alone.idle_not_ready, alone.idle_max, rate_now, now.blocks, now.busy, now.idle_ready,
                now.idle_not_ready, now.idle_max);
  std::printf("  TARGET %s\n", text);
  outcome.notes.push_back(text);
  if (now.blocks != alone.blocks) checks.fail("enc perf: block counts differ, so the runs are not the same jobs");
  if (rate_now < rate_alone * (1.0 - tolerance)) checks.fail(std::string("decode throughput fell under encode traffic: ") + text);
  if (now.idle_max > idle_limit || alone.idle_max > idle_limit) {
    checks.fail("PERF_IDLE_MAX above " + std::to_string(idle_limit) + ": " + text);
  }
}

// enc cycles tags=A-B name=NAME: doorbell of A to completion of B
void EncodeSupport::cycles(const Args& args, TestOutcome& outcome) {
  unsigned first = 0;
  unsigned last = 0;
  range_of(has(args, "tags") ? args.at("tags") : "", first, last);
  std::vector<EncodeRecord*> list;
  for (unsigned tag = first; tag <= last; tag++) {
    EncodeRecord* record = find_tag(tag);
    if (!record) throw TestAbort("enc cycles: no encode job with tag " + std::to_string(tag));
    list.push_back(record);
  }
  wait_done(list);
  uint64_t start = list.front()->submit_cycle;
  uint64_t end = 0;
  for (const EncodeRecord* record : list) {
    if (record->status != mct::kStatusOk) checks.fail("enc cycles: tag " + std::to_string(record->job.tag) + " not OK");
    start = std::min(start, record->submit_cycle);
    end = std::max(end, record->done_cycle);
  }
  std::string name = has(args, "name") ? args.at("name") : "encode";
  char text[300];
  std::snprintf(text, sizeof text,
                "%s %s: %zu jobs K=%u E=%u, first job %llu cycles from doorbell to completion, %llu cycles for all, "
                "%.0f per job",
                name.c_str(), env_.build.name, list.size(), list.front()->job.k, list.front()->job.e,
                static_cast<unsigned long long>(list.front()->done_cycle - list.front()->submit_cycle),
                static_cast<unsigned long long>(end - start), static_cast<double>(end - start) / list.size());
  std::printf("  TARGET %s\n", text);
  outcome.notes.push_back(text);
}

// enc every_k q=Q seed=S: every LTE K through the encoder, with rv, E, Ncb and F varied
void EncodeSupport::every_k(const Args& args) {
  unsigned q = static_cast<unsigned>(get(args, "q", 0));
  uint64_t seed = get(args, "seed", 1);
  std::vector<unsigned> sizes = lte_sizes();
  for (unsigned i = 0; i < sizes.size(); i++) {
    unsigned k = sizes[i];
    unsigned kw = 96 * ((k + 4 + 31) / 32);
    unsigned e = 3 * k + 12;
    if (i % 3 == 1) e = k + 8 * (i % 5) + 3;
    if (i % 3 == 2) e = kw + k / 2 + i % 7;
    std::string line = "submit q=" + std::to_string(q) + " op=enc k=" + std::to_string(k) +
                       " f1=auto e=" + std::to_string(e) + " rv=" + std::to_string(i % 4) +
                       " seed=" + std::to_string(seed + i);
    if (i % 4 == 3) line += " ncb=" + std::to_string(k + (kw - k) * (i % 5) / 5);
    if (i % 5 == 2) line += " filler=" + std::to_string(std::min(k - 1, 8 * (i % 9) + 1));
    run_line_(line);
  }
}

// Every N that the mode accepts, with ARP parameters drawn until rule 16 holds and the rates in turn
void EncodeSupport::every_n(const Args& args) {
  static const char* const kRates[] = {"1/3", "2/5", "1/2", "2/3", "3/4", "4/5", "6/7"};
  unsigned q = static_cast<unsigned>(get(args, "q", 0));
  uint64_t seed = get(args, "seed", 1);
  mct::Rng rng(seed);
  unsigned index = 0;
  for (unsigned n = mct::kDbMinCouples; n <= mct::kDbMaxCouples; n += 4) {
    if (n % 7 == 0) continue;
    mct::ArpParams params;
    params.n = n;
    do {
      params.p0 = rng.below(n);
      params.p1 = rng.below(n);
      params.p2 = rng.below(n);
      params.p3 = rng.below(n);
    } while (!mct::arp_is_permutation(params));
    std::string line = "submit q=" + std::to_string(q) + " op=enc code=db n=" + std::to_string(n) +
                       " p0=" + std::to_string(params.p0) + " p1=" + std::to_string(params.p1) +
                       " p2=" + std::to_string(params.p2) + " p3=" + std::to_string(params.p3) +
                       " rate=" + kRates[index % 7] + " seed=" + std::to_string(seed + index);
    run_line_(line);
    index++;
  }
}

// enc abort_sweep q=Q k=K f1=A f2=B e=E rv=R step=S fine_step=F fine_span=W
//   min_aborted=N min_output=N min_tail=N
void EncodeSupport::abort_sweep(const Args& args, TestOutcome& outcome) {
  unsigned q = static_cast<unsigned>(get(args, "q", 0));
  unsigned tag = static_cast<unsigned>(get(args, "tag", 1000));
  uint64_t step = std::max<uint64_t>(1, get(args, "step", 200));
  uint64_t fine_step = std::max<uint64_t>(1, get(args, "fine_step", 20));
  uint64_t fine_span = get(args, "fine_span", 1000);
  std::string job_line = "submit q=" + std::to_string(q) + " op=enc k=" + std::to_string(get(args, "k", 6144)) +
                         " f1=" + std::to_string(get(args, "f1", 263)) + " f2=" + std::to_string(get(args, "f2", 480)) +
                         " e=" + std::to_string(get(args, "e", 18444)) + " rv=" + std::to_string(get(args, "rv", 0));
  std::string next_line = "submit q=" + std::to_string(q) + " op=enc k=1024 f1=31 f2=64 e=3200";

  // Reference run for the job's length from doorbell to record
  env_.wait_idle(kSweepIdleLimit);
  run_line_(job_line + " tag=" + std::to_string(tag));
  EncodeRecord* reference = find_tag(tag++);
  if (!reference) throw TestAbort("enc abort_sweep: the job line gives no valid encode job");
  uint64_t doorbell = cycle_count;
  wait_done({reference});
  if (reference->status != mct::kStatusOk) {
    checks.fail("abort sweep: the job without an abort completed " + status_name(reference->status));
    return;
  }
  uint64_t length = reference->done_cycle - doorbell;

  // Coarse steps over the whole run, fine ones around its end, and a few past it
  std::vector<uint64_t> offsets;
  uint64_t fine_from = length > fine_span ? length - fine_span : 0;
  for (uint64_t offset = 0; offset < fine_from; offset += step) offsets.push_back(offset);
  for (uint64_t offset = fine_from; offset <= length + fine_span / 4; offset += fine_step) offsets.push_back(offset);

  SweepTally tally;
  for (uint64_t offset : offsets) sweep_case(job_line, next_line, q, tag, offset, tally);

  char text[300];
  std::snprintf(text, sizeof text,
                "abort sweep %s: %u aborts over %llu cycles, ABORTED %u before the output and %u in it, "
                "OK %u with every output burst sent and a response owed, %u otherwise",
                env_.build.name, tally.cases, static_cast<unsigned long long>(length), tally.aborted_early,
                tally.aborted_output, tally.ok_tail, tally.ok_other);
  std::printf("  %s\n", text);
  outcome.notes.push_back(text);
  if (tally.aborted_early + tally.aborted_output < get(args, "min_aborted", 1)) {
    checks.fail(std::string("abort sweep: too few ABORTED records, ") + text);
  }
  if (tally.aborted_output < get(args, "min_output", 0)) {
    checks.fail(std::string("abort sweep: too few aborts in the output writes, ") + text);
  }
  if (tally.ok_tail < get(args, "min_tail", 0)) {
    checks.fail(std::string("abort sweep: too few aborts after the last output burst, ") + text);
  }
}

// One job aborted OFFSET cycles after its doorbell, and one rung behind the abort
void EncodeSupport::sweep_case(const std::string& job_line, const std::string& next_line, unsigned q,
                               unsigned& tag, uint64_t offset, SweepTally& tally) {
  // Every earlier write must have its response, so the log lines up with the memory's burst count
  env_.wait_idle(kSweepIdleLimit);
  if (!env_.wait_until([&] { return env_.memory.idle(); }, env_.watchdog_limit)) {
    throw TestAbort("abort sweep: memory not idle after every record was in; " + env_.describe_busy());
  }
  write_log_.clear();
  log_writes_ = true;
  uint64_t bursts_before = env_.memory.write_bursts;

  unsigned job_tag = tag++;
  run_line_(job_line + " tag=" + std::to_string(job_tag));
  EncodeRecord* job = find_tag(job_tag);
  if (!job) throw TestAbort("enc abort_sweep: no record of tag " + std::to_string(job_tag));
  uint64_t doorbell = cycle_count;
  while (cycle_count - doorbell < offset && !job->done) {
    env_.wait_cycles(1);
    if (cycle_count % 16 == 0) env_.service();
  }
  bool done_before = job->done;
  run_line_("queue " + std::to_string(q) + " abort");
  size_t bursts_sent = env_.memory.write_bursts - bursts_before;

  unsigned next_tag = tag++;
  run_line_(next_line + " rv=" + std::to_string(tally.cases % 4) + " tag=" + std::to_string(next_tag));
  EncodeRecord* next = find_tag(next_tag);
  if (!next) throw TestAbort("enc abort_sweep: no record of tag " + std::to_string(next_tag));
  wait_done({job, next});
  env_.wait_idle(kSweepIdleLimit);
  log_writes_ = false;
  run_line_("check_idle");
  tally.cases++;

  // Output bursts of the job that were still to be sent when the abort was written. The memory sends
  // every B response of ID 0 in burst order, so the log holds the bursts in the order they were sent.
  uint64_t low = job->job.out_addr;
  uint64_t high = low + job->written.size();
  unsigned output_bursts = 0;
  unsigned later = 0;
  for (size_t i = 0; i < write_log_.size(); i++) {
    const Burst& burst = write_log_[i];
    if (burst.address >= high || burst.address + burst.bytes <= low) continue;
    output_bursts++;
    if (i >= bursts_sent) later++;
  }
  size_t written = static_cast<size_t>(std::count(job->written.begin(), job->written.end(), 1));
  bool complete = written == job->written.size();

  char text[300];
  std::snprintf(text, sizeof text,
                "abort %llu cycles after the doorbell of tag %u: %s, %u output bursts, %u of them sent after the "
                "abort, %zu of %zu bytes written",
                static_cast<unsigned long long>(offset), job_tag, status_name(job->status).c_str(), output_bursts,
                later, written, job->written.size());
  if (checks.verbose) std::printf("  %s\n", text);

  if (next->status != mct::kStatusOk) {
    checks.fail("abort sweep: job tag " + std::to_string(next_tag) + " rung after the abort completed " +
                status_name(next->status));
  }
  if (job->status == mct::kStatusAborted) {
    if (complete) checks.fail(std::string("abort sweep: ABORTED with its output completely written, ") + text);
    (written ? tally.aborted_output : tally.aborted_early)++;
    return;
  }
  if (job->status != mct::kStatusOk) {
    checks.fail(std::string("abort sweep: ") + text);
    return;
  }

  // A job stops at the next burst boundary of its output. The burst in flight and one more issued while
  // the abort travels to the encoder may still go, so three or more later bursts mean it never stopped.
  if (job->accepted_at_stop && later >= kLateBurstLimit) {
    checks.fail(std::string("abort sweep: completed OK although the abort came before its last bursts, ") + text);
  }
  bool tail = job->accepted_at_stop && !done_before && later == 0 && !job->complete_at_stop;
  (tail ? tally.ok_tail : tally.ok_other)++;
}

void EncodeSupport::command(const std::vector<std::string>& words, const Args& args, TestOutcome& outcome) {
  std::string action = words.size() > 1 ? words[1] : "";
  if (action == "perf") {
    perf(args, outcome);
  } else if (action == "cycles") {
    cycles(args, outcome);
  } else if (action == "every_n") {
    every_n(args);
  } else if (action == "wait") {
    wait_queue(static_cast<unsigned>(get(args, "q", 0)), static_cast<size_t>(get(args, "left", 0)));
  } else if (action == "expect_abort") {
    unsigned first = 0;
    unsigned last = 0;
    range_of(has(args, "tags") ? args.at("tags") : "", first, last);
    for (unsigned tag = first; tag <= last; tag++) abort_tags_.insert(tag);
  } else if (action == "wait_output") {
    EncodeRecord* record = find_tag(static_cast<unsigned>(get(args, "tag", 0)));
    if (!record) throw TestAbort("enc wait_output: no encode job with that tag");
    wait_output(*record, static_cast<size_t>(get(args, "bytes", record->written.size())));
  } else if (action == "every_k") {
    every_k(args);
  } else if (action == "abort_sweep") {
    abort_sweep(args, outcome);
  } else {
    throw TestAbort("unknown enc action '" + action + "'");
  }
}

}  // namespace tb
