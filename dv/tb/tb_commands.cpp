// Text command front end of the top-level testbench
#include "tb_commands.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <numeric>
#include <sstream>

#include "tb_duo_binary.h"

namespace tb {

namespace {

constexpr double kDefaultEbN0 = 1.5;

struct NamedRegister {
  const char* name;
  uint32_t offset;
  bool per_queue;
};

const NamedRegister kRegisters[] = {
    {"ID", reg::kId, false},
    {"VERSION", reg::kVersion, false},
    {"BUILD", reg::kBuild, false},
    {"STATUS", reg::kStatus, false},
    {"ERROR", reg::kError, false},
    {"IRQ_STATUS", reg::kIrqStatus, false},
    {"IRQ_ENABLE", reg::kIrqEnable, false},
    {"CRC_POLY1", reg::kCrcPoly1, false},
    {"CRC_POLY2", reg::kCrcPoly2, false},
    {"APPLY", reg::kApply, false},
    {"LIVE_CRC_POLY1", reg::kLiveCrcPoly1, false},
    {"LIVE_CRC_POLY2", reg::kLiveCrcPoly2, false},
    {"FENCE_SET", reg::kFenceSet, false},
    {"FENCE_CLEAR", reg::kFenceClear, false},
    {"FENCE_MASK", reg::kFenceMask, false},
    {"FENCE_ACK", reg::kFenceAck, false},
    {"PERF_CTRL", reg::kPerfCtrl, false},
    {"PERF_CYCLES", reg::kPerfCycles, false},
    {"PERF_BUSY", reg::kPerfBusy, false},
    {"PERF_BLOCKS", reg::kPerfBlocks, false},
    {"PERF_IDLE_READY", reg::kPerfIdleReady, false},
    {"PERF_IDLE_NOT_READY", reg::kPerfIdleNotReady, false},
    {"PERF_IDLE_MAX", reg::kPerfIdleMax, false},
    {"PERF_ENGINE_BUSY", reg::kPerfEngineBusy, false},
    {"PERF_RUNNING_MAX", reg::kPerfRunningMax, false},
    {"PERF_DRAIN_WAIT", reg::kPerfDrainWait, false},
    {"Q_CTRL", reg::kQCtrl, true},
    {"Q_CMD", reg::kQCmd, true},
    {"Q_STATUS", reg::kQStatus, true},
    {"SQ_BASE_LO", reg::kSqBaseLo, true},
    {"SQ_BASE_HI", reg::kSqBaseHi, true},
    {"SQ_SIZE", reg::kSqSize, true},
    {"SQ_TAIL", reg::kSqTail, true},
    {"SQ_HEAD", reg::kSqHead, true},
    {"CQ_BASE_LO", reg::kCqBaseLo, true},
    {"CQ_BASE_HI", reg::kCqBaseHi, true},
    {"CQ_SIZE", reg::kCqSize, true},
    {"CQ_TAIL", reg::kCqTail, true},
    {"CQ_HEAD", reg::kCqHead, true},
    {"IRQ_COALESCE", reg::kIrqCoalesce, true},
    {"STAT_DONE", reg::kStatDone, true},
    {"STAT_ERROR", reg::kStatError, true},
    // Per-queue statistics, 0x300 above the queue registers
    {"QSTAT_CTRL", 0x300, true},
    {"QSTAT_OK", 0x304, true},
    {"QSTAT_CRC_FAIL", 0x308, true},
    {"QSTAT_INVALID", 0x30C, true},
    {"QSTAT_FETCH_ERROR", 0x310, true},
    {"QSTAT_DMA_ERROR", 0x314, true},
    {"QSTAT_ABORTED", 0x318, true},
    {"QSTAT_FLUSHED", 0x31C, true},
    {"QSTAT_BITS_LO", 0x320, true},
    {"QSTAT_BITS_HI", 0x324, true},
    {"QSTAT_ITERATIONS", 0x328, true},
    {"QSTAT_EARLY_STOP", 0x32C, true},
};

uint64_t number(const std::string& text) {
  if (text.empty()) throw TestAbort("empty number");
  char* end = nullptr;
  uint64_t value = std::strtoull(text.c_str(), &end, 0);
  if (*end != 0) throw TestAbort("bad number '" + text + "'");
  return value;
}

bool has(const std::map<std::string, std::string>& args, const char* key) { return args.count(key) != 0; }

uint64_t get(const std::map<std::string, std::string>& args, const char* key, uint64_t fallback) {
  auto found = args.find(key);
  return found == args.end() ? fallback : number(found->second);
}

unsigned pick(const std::map<std::string, std::string>& args, const char* key, unsigned fallback,
              std::initializer_list<const char*> names) {
  auto found = args.find(key);
  if (found == args.end()) return fallback;
  unsigned index = 0;
  for (const char* name : names) {
    if (found->second == name) return index;
    index++;
  }
  return static_cast<unsigned>(number(found->second));
}

// "0x100FF" or "large:0x100FF,small:0x1000F"
uint64_t build_number(const std::string& text, const std::string& build) {
  if (text.find(':') == std::string::npos) return number(text);
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    size_t colon = item.find(':');
    if (item.substr(0, colon) == build) return number(item.substr(colon + 1));
  }
  throw TestAbort("no value for build " + build + " in " + text);
}

unsigned gcd(unsigned a, unsigned b) { return b == 0 ? a : gcd(b, a % b); }

// A word or value written "large:A,small:B" takes the part of the running build
std::string for_build(const std::string& text, const std::string& build) {
  if (text.rfind("large:", 0) != 0 && text.rfind("small:", 0) != 0) return text;
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    size_t colon = item.find(':');
    if (item.substr(0, colon) == build) return item.substr(colon + 1);
  }
  throw TestAbort("no value for build " + build + " in " + text);
}

unsigned radical(unsigned value) {
  unsigned result = 1;
  for (unsigned prime = 2; prime <= value; prime++) {
    if (value % prime) continue;
    result *= prime;
    while (value % prime == 0) value /= prime;
  }
  return result;
}

unsigned kw_of(unsigned k) { return 96 * ((k + 4 + 31) / 32); }

// "2.2" or "large:2.2,small:0.6"
double per_build(const std::string& text, const std::string& build) {
  if (text.find(':') == std::string::npos) return std::stod(text);
  std::stringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    size_t colon = item.find(':');
    if (item.substr(0, colon) == build) return std::stod(item.substr(colon + 1));
  }
  throw TestAbort("no value for build " + build + " in " + text);
}

}  // namespace

uint32_t CommandRunner::register_address(const std::string& text) {
  std::string name = text;
  unsigned q = 0;
  size_t open = text.find('(');
  if (open != std::string::npos) {
    name = text.substr(0, open);
    std::string index = text.substr(open + 1, text.size() - open - 2);
    q = index == "end" ? env_.build.num_queues : static_cast<unsigned>(number(index));
  }
  if (name.rfind("COLPERM", 0) == 0) return reg::kColPerm + 4 * static_cast<uint32_t>(number(name.substr(7)));
  if (name.rfind("LIVE_COLPERM", 0) == 0) {
    return reg::kLiveColPerm + 4 * static_cast<uint32_t>(number(name.substr(12)));
  }
  for (const auto& entry : kRegisters) {
    if (name == entry.name) return entry.per_queue ? reg::queue(q, entry.offset) : entry.offset;
  }
  return static_cast<uint32_t>(number(text));
}

// Files and lines

void CommandRunner::run_file(const std::string& path, TestOutcome& outcome) {
  std::ifstream file(path);
  if (!file) throw TestAbort("cannot open " + path);
  std::string line;
  unsigned line_number = 0;
  while (std::getline(file, line)) {
    line_number++;
    try {
      run_line(line, outcome);
    } catch (const TestAbort& abort) {
      throw TestAbort(std::string(abort.what()) + " (line " + std::to_string(line_number) + ")");
    }
  }
}

void CommandRunner::run_line(const std::string& raw, TestOutcome& outcome) {
  std::string line = raw.substr(0, raw.find('#'));
  std::istringstream stream(line);
  std::vector<std::string> words;
  Args args;
  std::string token;
  while (stream >> token) {
    size_t equals = token.find('=');
    if (equals != std::string::npos && token.find("==") == std::string::npos) {
      args[token.substr(0, equals)] = for_build(token.substr(equals + 1), env_.build.name);
    } else {
      words.push_back(for_build(token, env_.build.name));
    }
  }
  if (words.empty()) return;
  if (words[0] == "each_queue") {
    std::string rest = line.substr(line.find("each_queue") + 10);
    for (unsigned q = 0; q < env_.build.num_queues; q++) {
      std::string expanded = rest;
      for (size_t at = expanded.find('@'); at != std::string::npos; at = expanded.find('@')) {
        expanded.replace(at, 1, std::to_string(q));
      }
      run_line(expanded, outcome);
    }
    return;
  }
  const std::string& command = words[0];
  bool expect_error = std::find(words.begin(), words.end(), "err") != words.end();

  if (command == "submit") {
    submit(words, args);
  } else if (command == "queue") {
    queue_command(words, args);
  } else if (command == "fence" || command == "unfence") {
    fence(command == "fence", args, expect_error);
  } else if (command == "read" || command == "write") {
    register_access(words, args);
  } else if (command == "poll") {
    poll(words, args);
  } else if (command == "wait") {
    if (words.size() > 1 && words[1] == "idle") {
      env_.wait_idle(get(args, "limit", 20000000));
    } else if (has(args, "harq_out_bytes") || has(args, "out_bytes")) {
      // Bytes of the last submitted job's buffer that have their B response, or bus beats with beats=1
      int watch = has(args, "harq_out_bytes") ? 0 : 1;
      uint64_t target = get(args, watch ? "out_bytes" : "harq_out_bytes", 0);
      if (get(args, "beats", 0)) target *= kBusBytes;
      if (!env_.wait_until([&] { return env_.watch_bytes[watch] >= target; }, env_.watchdog_limit)) {
        throw TestAbort(std::string(watch ? "output" : "HARQ-out") + " writes of the last job reached " +
                        std::to_string(env_.watch_bytes[watch]) + " of " + std::to_string(target) + " bytes in " +
                        std::to_string(env_.watchdog_limit) + " cycles; " + env_.describe_busy());
      }
    } else if (has(args, "read_beats")) {
      // Read beats of one AXI ID accepted from now on, within a time limit
      unsigned id = static_cast<unsigned>(get(args, "id", 1)) & (kAxiIds - 1);
      uint64_t before = env_.memory.read_beats[id];
      uint64_t target = before + get(args, "read_beats", 1);
      uint64_t start = cycle_count;
      if (!env_.wait_until([&] { return env_.memory.read_beats[id] >= target; },
                           get(args, "timeout", env_.watchdog_limit))) {
        throw TestAbort("reads of ID " + std::to_string(id) + " moved " +
                        std::to_string(env_.memory.read_beats[id] - before) + " beats, not " +
                        args.at("read_beats") + ", within " + std::to_string(cycle_count - start) + " cycles");
      }
    } else if (has(args, "completions")) {
      uint64_t target = get(args, "completions", 0);
      uint64_t last_change = cycle_count;
      unsigned seen = env_.completions_total();
      while (env_.completions_total() < target) {
        env_.wait_cycles(16);
        if (env_.completions_total() != seen) {
          seen = env_.completions_total();
          last_change = cycle_count;
        }
        if (cycle_count - last_change > env_.watchdog_limit) {
          throw TestAbort("hang: " + std::to_string(seen) + " of " + std::to_string(target) + " completions, none for " +
                          std::to_string(cycle_count - last_change) + " cycles; " + env_.describe_busy());
        }
      }
    } else {
      env_.wait_cycles(words.size() > 1 ? number(words[1]) : 1);
    }
  } else if (command == "reset") {
    reset(args);
  } else if (command == "memory" && words.size() > 1 && words[1] == "report") {
    const uint64_t* beats = env_.memory.read_beats;
    std::printf("  read beats: descriptor %llu, LLR %llu, HARQ-in %llu, encoder input %llu\n",
                static_cast<unsigned long long>(beats[0]), static_cast<unsigned long long>(beats[1]),
                static_cast<unsigned long long>(beats[2]), static_cast<unsigned long long>(beats[3]));
  } else if (command == "memory" && words.size() > 1 && words[1] == "free") {
    env_.free_job(static_cast<unsigned>(get(args, "q", 0)), static_cast<unsigned>(get(args, "tag", 0)));
  } else if (command == "memory") {
    memory_config(args);
  } else if (command == "expect_error") {
    checks.expect(line.substr(line.find("expect_error") + 13));
  } else if (command == "inject") {
    inject(words, args);
  } else if (command == "perf") {
    perf(words, args, outcome);
  } else if (command == "enc") {
    encode_.command(words, args, outcome);
  } else if (command == "random_qpp") {
    random_qpp(args);
  } else if (command == "share") {
    check_share(args);
  } else if (command == "grant_order") {
    check_grant_order(args);
  } else if (command == "qstat") {
    bool clear = words.size() > 1 && words[1] == "clear";
    if (words.size() > 1 && words[1] == "races") {
      // Both outcomes of the race must have come up
      unsigned before = env_.qstat_races - env_.qstat_races_after;
      if (env_.qstat_races < get(args, "min", 1) || before == 0 || env_.qstat_races_after == 0) {
        checks.fail("QSTAT clears met " + std::to_string(env_.qstat_races) + " records, " +
                    std::to_string(before) + " counted before the clear and " +
                    std::to_string(env_.qstat_races_after) + " after it, expected " + args.at("min") +
                    " with both outcomes");
      }
      return;
    }
    for (unsigned q = 0; q < env_.build.num_queues; q++) {
      if (has(args, "q") && q != get(args, "q", 0)) continue;
      if (clear && has(args, "delay")) {
        env_.clear_qstat_after_record(q, static_cast<unsigned>(get(args, "delay", 0)));
      } else if (clear && !get(args, "snapshot", 1)) {
        env_.clear_qstat_only(q);
      } else {
        env_.check_qstat(q, clear);
      }
    }
  } else if (command == "check_idle") {
    env_.check_idle();
  } else if (command == "check_pending") {
    unsigned q = static_cast<unsigned>(get(args, "q", 0));
    size_t pending = env_.queues[q].pending.size();
    if (pending != get(args, "value", 0)) {
      checks.fail("queue " + std::to_string(q) + " has " + std::to_string(pending) + " descriptors outstanding, expected " +
                  args.at("value"));
    }
  } else if (command == "stress") {
    stress(args, outcome);
  } else if (command == "mix") {
    mix(args, outcome);
  } else if (command == "irq" && words.size() > 1 && words[1] == "rise") {
    // Wait for irq, which may rise only after the B response of a record that came in meanwhile
    unsigned before = env_.completions_total();
    uint64_t timeout = get(args, "timeout", env_.watchdog_limit);
    if (!env_.wait_until([&] { return env_.irq(); }, timeout)) {
      uint32_t status = env_.read_ok(reg::kIrqStatus);
      uint32_t enable = env_.read_ok(reg::kIrqEnable);
      throw TestAbort("irq never rose within " + std::to_string(timeout) + " cycles, IRQ_STATUS " + hex(status) +
                      " IRQ_ENABLE " + hex(enable) + ", " + std::to_string(env_.completions_total() - before) +
                      " records since the command");
    }
    if (env_.completions_total() == before) checks.fail("irq rose before the B response of any new record");
  } else if (command == "irq") {
    bool level = env_.irq();
    if (words.size() > 1 && level != (number(words[1]) != 0)) {
      checks.fail("irq is " + std::to_string(level) + ", expected " + words[1]);
    }
  } else if (command == "known_issue") {
    outcome.known_issue = true;
    outcome.known_reason = line.substr(line.find("known_issue") + 12);
  } else if (command == "header") {
    if (words.size() > 1 && words[1] == "registers") {
      header_.registers(env_);
    } else if (words.size() > 1 && words[1] == "records") {
      header_.watch_records(env_);
    } else if (words.size() > 1 && words[1] == "count") {
      if (header_.records < get(args, "min", 1)) {
        checks.fail("header: only " + std::to_string(header_.records) + " records read through the header");
      }
    } else {
      throw TestAbort("header needs registers, records or count");
    }
  } else if (command == "map" && words.size() > 1 && words[1] == "sweep") {
    sweep_map();
  } else if (command == "apb") {
    env_.apb_prot = static_cast<unsigned>(get(args, "pprot", 0)) & 7;
  } else if (command == "watchdog") {
    env_.watchdog_limit = number(words.at(1));
  } else if (command == "print") {
    std::printf("  %s\n", line.substr(line.find("print") + 6).c_str());
  } else {
    throw TestAbort("unknown command '" + command + "'");
  }
}

// One descriptor per submit line, or count= of them with consecutive seeds

void CommandRunner::submit(const std::vector<std::string>& words, const Args& args) {
  (void)words;
  unsigned count = static_cast<unsigned>(get(args, "count", 1));
  for (unsigned repeat = 0; repeat < count; repeat++) {
    submit_count_++;
    mct::Job job;
    unsigned q = static_cast<unsigned>(get(args, "q", 0));
    if (q >= env_.build.num_queues) throw TestAbort("queue " + std::to_string(q) + " is not in this build");
    uint64_t seed = get(args, "seed", 1000 + submit_count_) + repeat;

    // Descriptor fields, zero when omitted except scale, it_max and algo
    job.op = pick(args, "op", mct::kOpDecode, {"dec", "enc"});
    job.algo = pick(args, "algo", mct::kAlgoLogMap, {"maxlog", "logmap"});
    job.crc = pick(args, "crc", mct::kCrcNone, {"none", "poly1", "poly2"});
    job.stop = pick(args, "stop", mct::kStopNone, {"none", "crc", "stability", "either"});
    job.harq = pick(args, "harq", mct::kHarqNone, {"none", "store", "combine"});
    job.rv = static_cast<unsigned>(get(args, "rv", 0));
    job.tag = static_cast<unsigned>(get(args, "tag", submit_count_ & 0xFFFF));
    job.k = static_cast<unsigned>(get(args, "k", 0));
    job.filler = static_cast<unsigned>(get(args, "filler", 0));
    if (args.count("f1") && args.at("f1") == "auto") {
      mct::pick_qpp(job.k, seed, job.f1, job.f2);
    } else {
      job.f1 = static_cast<unsigned>(get(args, "f1", 0));
      job.f2 = static_cast<unsigned>(get(args, "f2", 0));
    }
    job.e = static_cast<unsigned>(get(args, "e", 0));
    job.ncb = static_cast<unsigned>(get(args, "ncb", 0));
    if (has(args, "scale")) {
      const std::string& text = args.at("scale");
      double value = std::stod(text);
      bool fraction = text.find('.') != std::string::npos || value <= 1.0;
      job.scale = static_cast<unsigned>(fraction ? std::lround(value * 16) : std::lround(value));
    }
    job.it_min = static_cast<unsigned>(get(args, "it_min", 0));
    job.it_max = static_cast<unsigned>(get(args, "it_max", 8));
    encode_.adjust_job(args, job);

    // Duo-binary fields, with N, P0 and P1 in the k, f1 and f2 fields
    unsigned code = pick(args, "code", job.code, {"lte", "db"});
    if (code > 1) throw TestAbort("code must be lte or db");
    bool duo_binary = code == 1;
    DuoBinaryFields duo_binary_fields;
    if (duo_binary && job.code == mct::kCodeDuoBinary) duo_binary_fields = duo_binary_fields_of(job);
    if (duo_binary) {
      job.k = static_cast<unsigned>(get(args, "n", job.k));
      job.f1 = static_cast<unsigned>(get(args, "p0", job.f1));
      job.f2 = static_cast<unsigned>(get(args, "p1", job.f2));
      duo_binary_fields.p2 = static_cast<unsigned>(get(args, "p2", duo_binary_fields.p2));
      duo_binary_fields.p3 = static_cast<unsigned>(get(args, "p3", duo_binary_fields.p3));
      if (has(args, "rate") && !duo_binary_rate(args.at("rate"), duo_binary_fields)) {
        throw TestAbort("no puncturing patterns for rate=" + args.at("rate"));
      }
      duo_binary_fields.y_pattern = static_cast<unsigned>(get(args, "y_pattern", duo_binary_fields.y_pattern));
      duo_binary_fields.y_period = static_cast<unsigned>(get(args, "y_period", duo_binary_fields.y_period));
      duo_binary_fields.w_pattern = static_cast<unsigned>(get(args, "w_pattern", duo_binary_fields.w_pattern));
      duo_binary_fields.w_period = static_cast<unsigned>(get(args, "w_period", duo_binary_fields.w_period));
      for (unsigned period : {duo_binary_fields.y_period, duo_binary_fields.w_period}) {
        if (period < 1 || period > 16) throw TestAbort("puncturing periods are 1 to 16 couples");
      }
      if (!has(args, "e")) job.e = duo_binary_e(job.k, duo_binary_fields);
      fill_duo_binary_job(duo_binary_fields, job);
    }

    // Buffers, placed by the testbench when omitted
    bool decode = job.op != mct::kOpEncode;
    unsigned kw = kw_of(job.k);
    unsigned information_bits = duo_binary ? 2 * job.k : job.k;
    uint64_t in_bytes = decode ? std::max(job.e, 1u) : std::max(information_bits / 8, 1u);
    uint64_t out_bytes = decode ? std::max(information_bits / 8, 1u) : std::max((job.e + 7) / 8, 1u);
    const char* in_key = has(args, "llr") ? "llr" : "in";
    job.in_addr = has(args, in_key) ? number(args.at(in_key)) : env_.allocate(in_bytes);
    if (has(args, "harq_in")) {
      job.harq_in_addr = args.at("harq_in") == "last" ? last_harq_out_ : number(args.at("harq_in"));
    } else if (job.harq == mct::kHarqCombine) {
      job.harq_in_addr = env_.allocate(kw);
    }
    if (has(args, "harq_out")) {
      job.harq_out_addr = args.at("harq_out") == "same" ? job.harq_in_addr : number(args.at("harq_out"));
    } else if (job.harq == mct::kHarqStore || job.harq == mct::kHarqCombine) {
      job.harq_out_addr = env_.allocate(kw);
    }
    job.out_addr = has(args, "out") ? number(args.at("out")) : env_.allocate(out_bytes);
    // A gap after encode output, so a write past ceil(E/8) bytes never lands in the next buffer
    if (!decode) env_.allocate(64);

    // Raw overrides for the reserved-bit and field-range cases
    mct::DescriptorWords descriptor = mct::pack_descriptor(job);
    if (duo_binary) apply_duo_binary(duo_binary_fields, descriptor);
    if (has(args, "rsvd")) {
      const std::string& spec = args.at("rsvd");
      size_t colon = spec.find(':');
      unsigned word = static_cast<unsigned>(number(spec.substr(0, colon)));
      unsigned bit = static_cast<unsigned>(number(spec.substr(colon + 1)));
      descriptor.at(word) |= 1u << bit;
    }
    if (has(args, "raw")) {
      const std::string& spec = args.at("raw");
      size_t colon = spec.find(':');
      descriptor.at(number(spec.substr(0, colon))) = static_cast<uint32_t>(number(spec.substr(colon + 1)));
    }

    PendingJob pending;
    pending.queue = q;
    pending.job = job;
    pending.words = descriptor;
    pending.reason = mct::validate_descriptor(descriptor, /*with_duobinary=*/true);

    // Expected kind
    std::string expect = has(args, "expect") ? args.at("expect") : "model";
    if (expect.rfind("dma_error:", 0) == 0) {
      pending.kind = Expect::kDmaError;
      pending.expect_reason = static_cast<unsigned>(number(expect.substr(10)));
    } else if (expect == "flushed") {
      pending.kind = Expect::kFlushed;
    } else if (expect == "fetch_error") {
      pending.kind = Expect::kFetchError;
    } else if (expect == "aborted") {
      pending.kind = Expect::kAborted;
    } else if (expect == "retire") {
      pending.must_finish = true;
    } else if (expect == "lost") {
      pending.kind = Expect::kLost;
    } else if (expect.rfind("invalid:", 0) == 0) {
      unsigned wanted = static_cast<unsigned>(number(expect.substr(8)));
      if (pending.reason != wanted) {
        checks.fail("harness: model gives reason " + std::to_string(pending.reason) + " for a case written for " +
                    std::to_string(wanted));
      }
    } else if (expect != "model") {
      throw TestAbort("unknown expect=" + expect);
    }

    if (has(args, "partial")) pending.expect_partial = get(args, "partial", 0) != 0;

    // Images and expected results from the model
    mct::JobImages images;
    bool chained = false;
    if (pending.reason == 0) {
      mct::ImageOptions options;
      options.seed = seed;
      options.crc_attach = pick(args, "crc_attach", job.crc, {"none", "poly1", "poly2"});
      options.noiseless = get(args, "noiseless", 0) != 0;
      options.ebn0_db = has(args, "snr") ? std::stod(args.at("snr")) : kDefaultEbN0;
      options.random_harq_in = !(has(args, "harq_src") && args.at("harq_src") == "tx");
      images = mct::make_job_images(job, env_.live_tables, options);

      // Every n-th HARQ input byte at -128, which the block reads as -127
      unsigned stride = static_cast<unsigned>(get(args, "harq_m128", 0));
      for (size_t i = 0; stride && i < images.harq_in.size(); i += stride) images.harq_in[i] = 0x80;
      encode_.adjust_images(args, job, seed, images);
      if (decode && job.harq == mct::kHarqCombine) {
        auto found = env_.harq_images.find(job.harq_in_addr);
        if (found != env_.harq_images.end()) {
          images.harq_in = found->second;
          chained = true;
        }
      }
    }
    pending.expected = mct::expect_job(descriptor, images.in, images.harq_in, env_.live_tables,
                                       env_.build.num_siso, /*with_duobinary=*/true);
    if (pending.reason == 0 && pending.kind == Expect::kModel && pending.expected.writes_harq_out) {
      auto earlier = env_.harq_images.find(job.harq_out_addr);
      if (earlier != env_.harq_images.end()) pending.harq_old = earlier->second;
      env_.harq_images[job.harq_out_addr] = pending.expected.harq_out;
    }
    if (job.harq_out_addr) last_harq_out_ = job.harq_out_addr;

    // Error injection aimed at this job
    if (!env_.queues[q].configured) env_.setup_queue(q, 5, 5, true);
    for (auto& injection : injections_) {
      ErrorRule rule = injection.rule;
      const QueueState& state = env_.queues[q];
      uint64_t low = 0;
      uint64_t size = 0;
      if (injection.buffer == "llr" || injection.buffer == "in") {
        low = job.in_addr;
        size = in_bytes;
      } else if (injection.buffer == "harq_in") {
        low = job.harq_in_addr;
        size = kw;
      } else if (injection.buffer == "harq_out") {
        low = job.harq_out_addr;
        size = kw;
      } else if (injection.buffer == "out") {
        low = job.out_addr;
        size = out_bytes;
      } else if (injection.buffer == "desc") {
        low = state.sq_base + 64ull * (state.sq_tail % state.sq_entries());
        size = 64;
      } else if (injection.buffer == "cpl") {
        unsigned slot = (state.cq_written + static_cast<unsigned>(state.pending.size())) % state.cq_entries();
        low = state.cq_base + 16ull * slot;
        size = 16;
      } else {
        throw TestAbort("unknown inject buffer " + injection.buffer);
      }
      rule.low = low;
      rule.high = low + size;
      env_.memory.add_error(rule);
    }
    injections_.clear();

    queue_jobs_[q]++;
    if (pending.expected.writes_harq_out) {
      env_.watch_low[0] = job.harq_out_addr;
      env_.watch_high[0] = job.harq_out_addr + pending.expected.harq_out.size();
      env_.watch_bytes[0] = 0;
    }
    env_.watch_low[1] = job.out_addr;
    env_.watch_high[1] = job.out_addr + out_bytes;
    env_.watch_bytes[1] = 0;
    encode_.note_submit(args, pending, images);
    env_.submit(pending, images, chained);
  }
}

// queue N pause | resume | flush | abort | enable | disable | weight=W | setup | coalesce

void CommandRunner::queue_command(const std::vector<std::string>& words, const Args& args) {
  if (words.size() < 2) throw TestAbort("queue needs an index");
  unsigned q = static_cast<unsigned>(number(words[1]));
  if (q >= env_.build.num_queues) throw TestAbort("queue " + words[1] + " is not in this build");
  bool expect_error = std::find(words.begin(), words.end(), "err") != words.end();
  uint32_t control_address = reg::queue(q, reg::kQCtrl);
  QueueState& state = env_.queues[q];
  auto modify = [&](uint32_t clear, uint32_t set) {
    uint32_t control = (env_.read_ok(control_address) & ~clear) | set;
    ApbResult result = env_.apb_write(control_address, control);
    if (result.error != expect_error) checks.fail("Q_CTRL write to queue " + words[1] + " PSLVERR " + std::to_string(result.error));
    if (result.error) return;
    bool pause = (control >> 1) & 1;
    state.enabled = control & 1;
    if (state.flushing) {
      state.resume_pending = !pause;
    } else {
      state.paused = pause;
    }
  };
  // With frozen=N, no acceptance after the write, so SQ_HEAD as read right after it must hold N cycles
  auto check_frozen = [&]() {
    if (!has(args, "frozen")) return;
    uint32_t head_address = reg::queue(q, reg::kSqHead);
    uint32_t head = env_.read_ok(head_address);
    env_.wait_cycles(get(args, "frozen", 0));
    uint32_t later = env_.read_ok(head_address);
    if (later != head) {
      checks.fail("queue " + words[1] + " SQ_HEAD moved from " + std::to_string(head) + " to " +
                  std::to_string(later) + " after the Q_CTRL write");
    }
  };
  std::string action = words.size() > 2 ? words[2] : "";
  if (has(args, "weight")) {
    modify(0xF00, static_cast<uint32_t>(get(args, "weight", 1) & 0xF) << 8);
  } else if (action == "pause") {
    modify(0, 2);
    check_frozen();
  } else if (action == "resume") {
    modify(2, 0);
  } else if (action == "enable") {
    modify(0, 1);
  } else if (action == "disable") {
    modify(1, 0);
    check_frozen();
  } else if (action == "flush" || action == "abort") {
    bool flush = action == "flush";
    uint32_t head_before = env_.read_ok(reg::queue(q, reg::kSqHead));
    env_.begin_stop(q, flush, head_before);
    encode_.before_stop(q, head_before);
    uint32_t command = static_cast<uint32_t>(get(args, "value", flush ? 1 : 2));
    ApbResult result = env_.apb_write(reg::queue(q, reg::kQCmd), command);
    if (result.error != expect_error) checks.fail("Q_CMD " + action + " PSLVERR " + std::to_string(result.error));
    uint32_t head_after = flush ? head_before : env_.read_ok(reg::queue(q, reg::kSqHead));
    env_.end_stop(q, flush, head_after, result.error);
    encode_.after_stop(q, flush, result.error);
  } else if (action == "hold" || action == "release") {
    state.hold_cq = action == "hold";
  } else if (action == "setup") {
    env_.setup_queue(q, static_cast<unsigned>(get(args, "sq", 5)), static_cast<unsigned>(get(args, "cq", 5)),
                     get(args, "enable", 1) != 0, get(args, "sq_base", 0), get(args, "cq_base", 0));
  } else if (action == "coalesce") {
    uint32_t value = static_cast<uint32_t>(get(args, "count", 1) & 0xFF) |
                     static_cast<uint32_t>(get(args, "timer", 0) & 0xFFFF) << 16;
    env_.write_ok(reg::queue(q, reg::kIrqCoalesce), value);
  } else {
    throw TestAbort("unknown queue action '" + action + "'");
  }
}

// Fence or unfence a set of engines, optionally waiting for the acknowledge

void CommandRunner::fence(bool set, const Args& args, bool expect_error) {
  std::string range = has(args, "siso") ? args.at("siso") : "";
  unsigned engines = env_.build.num_siso;
  uint32_t mask = 0;
  if (range == "all") {
    mask = engines >= 32 ? 0xFFFFFFFF : (1u << engines) - 1;
  } else if (range.rfind("from:", 0) == 0) {
    for (unsigned e = static_cast<unsigned>(number(range.substr(5))); e < engines; e++) mask |= 1u << e;
  } else if (range.rfind("top:", 0) == 0) {
    unsigned count = static_cast<unsigned>(number(range.substr(4)));
    for (unsigned e = engines - count; e < engines; e++) mask |= 1u << e;
  } else {
    size_t dash = range.find('-');
    unsigned first = static_cast<unsigned>(number(range.substr(0, dash)));
    unsigned last = dash == std::string::npos ? first : static_cast<unsigned>(number(range.substr(dash + 1)));
    for (unsigned e = first; e <= last; e++) mask |= 1u << e;
  }
  ApbResult result = env_.apb_write(set ? reg::kFenceSet : reg::kFenceClear, mask);
  if (result.error != expect_error) {
    checks.fail(std::string(set ? "FENCE_SET " : "FENCE_CLEAR ") + hex(mask) + " PSLVERR " + std::to_string(result.error));
  }
  if (set && !expect_error && get(args, "wait_ack", 0)) {
    uint64_t start = cycle_count;
    uint32_t ack = 0;
    while (((ack = env_.read_ok(reg::kFenceAck)) & mask) != mask) {
      env_.wait_cycles(16);
      if (cycle_count - start > env_.watchdog_limit) {
        throw TestAbort("FENCE_ACK reads " + hex(ack) + " after " + std::to_string(cycle_count - start) +
                        " cycles, short of " + hex(mask) + " (FENCE_MASK " + hex(env_.read_ok(reg::kFenceMask)) +
                        "); " + env_.describe_busy());
      }
    }
  }
}

// read NAME [value=V] [mask=M] [err] / write NAME VALUE [strb=S] [err]

void CommandRunner::register_access(const std::vector<std::string>& words, const Args& args) {
  if (words.size() < 2) throw TestAbort(words[0] + " needs a register");
  uint32_t address = register_address(words[1]);
  bool expect_error = std::find(words.begin(), words.end(), "err") != words.end();
  if (words[0] == "write") {
    if (words.size() < 3) throw TestAbort("write needs a value");
    uint32_t data = static_cast<uint32_t>(number(words[2]));
    ApbResult result = env_.apb_write(address, data, static_cast<unsigned>(get(args, "strb", 0xF)));
    if (result.error != expect_error) {
      checks.fail("write " + hex(data) + " to " + words[1] + ": PSLVERR " + std::to_string(result.error) +
                  ", expected " + std::to_string(expect_error));
    }
    return;
  }
  ApbResult result = env_.apb_read(address);
  if (result.error != expect_error) {
    checks.fail("read " + words[1] + ": PSLVERR " + std::to_string(result.error) + ", expected " +
                std::to_string(expect_error));
  }
  if (!has(args, "value") && !expect_error) std::printf("  %s = %s\n", words[1].c_str(), hex(result.data).c_str());
  if (has(args, "value")) {
    uint32_t expected = 0;
    if (args.at("value") == "build") {
      expected = env_.build.num_siso | env_.build.num_queues << 8 | env_.build.axi_bits << 16;
    } else {
      expected = static_cast<uint32_t>(build_number(args.at("value"), env_.build.name));
    }
    uint32_t mask = static_cast<uint32_t>(get(args, "mask", 0xFFFFFFFF));
    if ((result.data & mask) != (expected & mask)) {
      checks.fail("read " + words[1] + " gave " + hex(result.data) + ", expected " + hex(expected) +
                  " under mask " + hex(mask));
    }
  }
}

void CommandRunner::poll(const std::vector<std::string>& words, const Args& args) {
  uint32_t address = register_address(words.at(1));
  uint32_t mask = static_cast<uint32_t>(get(args, "mask", 0xFFFFFFFF));
  uint32_t value = static_cast<uint32_t>(get(args, "value", 0));
  uint64_t timeout = get(args, "timeout", env_.watchdog_limit);
  uint64_t start = cycle_count;
  auto done = [&](uint32_t seen) {
    return has(args, "above") ? seen > get(args, "above", 0) : (seen & mask) == value;
  };
  uint32_t seen = 0;
  while (!done(seen = env_.read_ok(address))) {
    env_.wait_cycles(8);
    if (cycle_count - start > timeout) {
      std::string wanted = has(args, "above") ? "above " + args.at("above") : hex(value) + " under mask " + hex(mask);
      throw TestAbort("poll " + words[1] + " for " + wanted + " timed out after " + std::to_string(timeout) +
                      " cycles, last read " + hex(seen));
    }
  }
}

void CommandRunner::memory_config(const Args& args) {
  if (has(args, "place")) env_.place_buffers(get(args, "place", 0));
  env_.memory.latency_mean = static_cast<int>(get(args, "latency", env_.memory.latency_mean));
  env_.memory.stall_percent = static_cast<int>(get(args, "stall", env_.memory.stall_percent));
  env_.memory.interleave_reads = get(args, "interleave", env_.memory.interleave_reads) != 0;
  if (has(args, "seed")) env_.memory.seed(get(args, "seed", 1));
}

// inject BUFFER resp=slverr|decerr [beat=N] [count=N], aimed at the next submitted job
void CommandRunner::inject(const std::vector<std::string>& words, const Args& args) {
  if (words.size() < 2) throw TestAbort("inject needs a buffer");
  if (words[1] == "clear") {
    env_.memory.clear_errors();
    injections_.clear();
    return;
  }
  if (words[1] == "range") {
    ErrorRule rule;
    rule.write = get(args, "write", 0) != 0;
    rule.low = get(args, "lo", 0);
    rule.high = get(args, "hi", 0);
    rule.resp = has(args, "resp") && args.at("resp") == "decerr" ? kDecErr : kSlvErr;
    rule.beat = static_cast<int>(get(args, "beat", static_cast<uint64_t>(-1)));
    rule.remaining = static_cast<int>(get(args, "count", static_cast<uint64_t>(-1)));
    env_.memory.add_error(rule);
    return;
  }
  Injection injection;
  injection.buffer = words[1];
  injection.rule.write = words[1] == "harq_out" || words[1] == "out" || words[1] == "cpl";
  std::string resp = has(args, "resp") ? args.at("resp") : "slverr";
  injection.rule.resp = resp == "decerr" ? kDecErr : kSlvErr;
  injection.rule.beat = static_cast<int>(get(args, "beat", static_cast<uint64_t>(-1)));
  injection.rule.remaining = static_cast<int>(get(args, "count", static_cast<uint64_t>(-1)));
  injections_.push_back(injection);
}

// perf clear / perf report name=N k=K [target=T] [idle_target=I] [idle_max=M] [not_ready_max=R]
//   [running_min=N] [drain_min=N]
// Bits per clock are printed whenever k is given, and checked only against a target

void CommandRunner::perf(const std::vector<std::string>& words, const Args& args, TestOutcome& outcome) {
  if (words.size() > 1 && words[1] == "clear") {
    env_.write_ok(reg::kPerfCtrl, 1);
    return;
  }
  // The counters run on while they are read one by one, so each bound below reads its smaller
  // side first: PERF_ENGINE_BUSY before PERF_BUSY, PERF_IDLE_MAX before PERF_IDLE_READY, and
  // PERF_CYCLES last of all
  uint32_t engine_busy = env_.read_ok(reg::kPerfEngineBusy);
  uint32_t busy = env_.read_ok(reg::kPerfBusy);
  uint32_t idle_max = env_.read_ok(reg::kPerfIdleMax);
  uint32_t idle_ready = env_.read_ok(reg::kPerfIdleReady);
  uint32_t idle_not_ready = env_.read_ok(reg::kPerfIdleNotReady);
  uint32_t running_max = env_.read_ok(reg::kPerfRunningMax);
  uint32_t drain_wait = env_.read_ok(reg::kPerfDrainWait);
  uint32_t blocks = env_.read_ok(reg::kPerfBlocks);
  uint32_t cycles = env_.read_ok(reg::kPerfCycles);
  std::string name = has(args, "name") ? args.at("name") : "perf";
  double k = static_cast<double>(get(args, "k", 0));
  char text[400];
  std::snprintf(text, sizeof text,
                "%s %s: cycles %u busy %u blocks %u idle_ready %u idle_not_ready %u idle_max %u engine_busy %u "
                "running_max %u drain_wait %u",
                name.c_str(), env_.build.name, cycles, busy, blocks, idle_ready, idle_not_ready, idle_max, engine_busy,
                running_max, drain_wait);
  std::string note = text;
  if (blocks == 0 || cycles == 0) checks.fail(name + ": PERF counters show no decoded block");
  if (has(args, "target") && cycles) {
    double bits_per_clock = k * blocks / cycles;
    double target = per_build(args.at("target"), env_.build.name);
    std::snprintf(text, sizeof text, ", %.3f bits/clock (target %.2f, %s)", bits_per_clock, target,
                  bits_per_clock >= target ? "met" : "MISSED");
    note += text;
    if (bits_per_clock < target) {
      checks.fail(name + ": " + std::to_string(bits_per_clock) + " bits/clock, below the target " +
                  std::to_string(target));
    }
  } else if (k > 0 && cycles) {
    std::snprintf(text, sizeof text, ", %.3f bits/clock", k * blocks / cycles);
    note += text;
  }
  if (has(args, "idle_target") && blocks > 1) {
    double per_boundary = static_cast<double>(idle_ready) / (blocks - 1);
    double target = per_build(args.at("idle_target"), env_.build.name);
    double not_ready = static_cast<double>(idle_not_ready) / (blocks - 1);
    std::snprintf(text, sizeof text,
                  ", %.1f idle-ready cycles per block boundary (target %.0f, %s), %.1f idle-not-ready",
                  per_boundary, target, per_boundary <= target ? "met" : "MISSED", not_ready);
    note += text;
    if (per_boundary > target) {
      checks.fail(name + ": " + std::to_string(per_boundary) +
                  " idle-ready cycles per block boundary, above the target " + std::to_string(target));
    }
  }
  if (has(args, "idle_max")) {
    double limit = per_build(args.at("idle_max"), env_.build.name);
    std::snprintf(text, sizeof text, ", largest idle-ready gap %u cycles (limit %.0f)", idle_max, limit);
    note += text;
    if (idle_max > limit) {
      checks.fail(name + ": PERF_IDLE_MAX " + std::to_string(idle_max) + " above " + args.at("idle_max"));
    }
  }
  if (has(args, "not_ready_max")) {
    double limit = per_build(args.at("not_ready_max"), env_.build.name);
    std::snprintf(text, sizeof text, ", idle-not-ready %u cycles in all (limit %.0f)", idle_not_ready, limit);
    note += text;
    if (idle_not_ready > limit) {
      checks.fail(name + ": PERF_IDLE_NOT_READY " + std::to_string(idle_not_ready) + " above " +
                  args.at("not_ready_max"));
    }
  }
  // Half-iteration of a duo-binary block from two runs of one N at different iteration counts. The
  // difference in busy cycles per block drops the block's start and end, which do not depend on it_max.
  unsigned iterations = static_cast<unsigned>(get(args, "iterations", 0));
  if (has(args, "save") && blocks) {
    saved_busy_[args.at("save")] = {static_cast<double>(busy) / blocks, iterations, busy, blocks};
  }

  // Blocks that decode at once keep the array busy for less time than the same blocks one by one
  if (has(args, "overlap_from")) {
    auto found = saved_busy_.find(args.at("overlap_from"));
    if (found == saved_busy_.end()) throw TestAbort("perf report: nothing saved as " + args.at("overlap_from"));
    const BusyPerBlock& alone = found->second;
    double ratio = alone.total ? static_cast<double>(busy) / alone.total : 0.0;
    if (!has(args, "overlap_max")) throw TestAbort("perf report: overlap_from needs overlap_max");
    double limit = std::stod(args.at("overlap_max"));
    std::snprintf(text, sizeof text, ", busy %.2f of the %u cycles of one block at a time (limit %.2f, %s)", ratio,
                  alone.total, limit, ratio <= limit ? "met" : "MISSED");
    note += text;
    if (alone.blocks != blocks) {
      checks.fail(name + ": " + std::to_string(blocks) + " blocks against " + std::to_string(alone.blocks) +
                  " in the run saved as " + args.at("overlap_from"));
    }
    if (ratio > limit) {
      checks.fail(name + ": PERF_BUSY " + std::to_string(busy) + " is " + std::to_string(ratio) +
                  " of the busy cycles of the same blocks one at a time, above " + args.at("overlap_max") +
                  ", so they did not decode at once");
    }
  }
  if (has(args, "half_from") && blocks) {
    auto found = saved_busy_.find(args.at("half_from"));
    if (found == saved_busy_.end()) throw TestAbort("perf report: nothing saved as " + args.at("half_from"));
    const BusyPerBlock& base = found->second;
    if (iterations <= base.iterations) throw TestAbort("perf report: half_from needs more iterations than its base");
    double half = (static_cast<double>(busy) / blocks - base.cycles) / (2.0 * (iterations - base.iterations));
    unsigned n = static_cast<unsigned>(get(args, "n", 0));
    mct::LaneGeometry geometry = mct::db_lane_geometry(n, env_.build.num_siso);
    double target = geometry.m + geometry.last_window_steps + 14;
    std::snprintf(text, sizeof text, ", half-iteration %.1f cycles (N %u, P %u, M %u, L %u, target %.0f, %s)", half, n,
                  geometry.p, geometry.m, geometry.last_window_steps, target, half <= target ? "met" : "MISSED");
    note += text;
    if (half > target) {
      checks.fail(name + ": half-iteration " + std::to_string(half) + " cycles, above M + L + 14 = " +
                  std::to_string(target));
    }
  }
  if (has(args, "running_min") && running_max < get(args, "running_min", 0)) {
    checks.fail(name + ": PERF_RUNNING_MAX " + std::to_string(running_max) + ", fewer blocks at once than " +
                args.at("running_min"));
  }
  if (has(args, "drain_min") && drain_wait < get(args, "drain_min", 0)) {
    checks.fail(name + ": PERF_DRAIN_WAIT " + std::to_string(drain_wait) + ", below " + args.at("drain_min"));
  }
  if (running_max > mct::pack_segments(env_.build.num_siso)) {
    checks.fail(name + ": PERF_RUNNING_MAX " + std::to_string(running_max) + " above the blocks a build can run at once");
  }
  if (engine_busy > static_cast<uint64_t>(busy) * env_.build.num_siso) {
    checks.fail(name + ": PERF_ENGINE_BUSY above S times PERF_BUSY");
  }
  if (idle_max > idle_ready) checks.fail(name + ": PERF_IDLE_MAX above PERF_IDLE_READY");
  if (busy > cycles) checks.fail(name + ": PERF_BUSY above PERF_CYCLES");
  std::printf("  TARGET %s\n", note.c_str());
  outcome.notes.push_back(note);
}

// Random (f1, f2) pairs, valid ones to decode and invalid ones to fail rule 6
void CommandRunner::random_qpp(const Args& args) {
  Random random(get(args, "seed", 1));
  unsigned count = static_cast<unsigned>(get(args, "count", 8));
  bool invalid = get(args, "invalid", 0) != 0;
  unsigned k_max = static_cast<unsigned>(get(args, "k_max", 6144));
  for (unsigned i = 0; i < count; i++) {
    unsigned k = 0;
    unsigned f1 = 0;
    unsigned f2 = 0;
    while (true) {
      k = 40 + 8 * static_cast<unsigned>(random.below((k_max - 40) / 8 + 1));
      unsigned step = radical(k);
      if (invalid && step == 2) continue;
      do {
        f1 = 1 + 2 * static_cast<unsigned>(random.below(k / 2));
      } while (gcd(f1, k) != 1);
      if (!invalid) {
        f2 = step * static_cast<unsigned>(random.below((k - 1) / step + 1));
        break;
      }
      f2 = 2 * static_cast<unsigned>(random.below(k / 2));
      if (f2 % step != 0) break;
    }
    if (mct::qpp_is_permutation(k, f1, f2) == invalid) {
      checks.fail("harness: model and testbench disagree on QPP K " + std::to_string(k) + " f1 " +
                  std::to_string(f1) + " f2 " + std::to_string(f2));
    }
    std::string line = "submit q=" + std::to_string(get(args, "q", 0)) + " k=" + std::to_string(k) +
                       " f1=" + std::to_string(f1) + " f2=" + std::to_string(f2) + " e=" +
                       std::to_string(3 * k + 12) + " it_max=" + std::to_string(get(args, "it_max", 1)) +
                       " seed=" + std::to_string(get(args, "seed", 1) * 100 + i);
    if (invalid) line += " expect=invalid:6";
    TestOutcome unused;
    run_line(line, unused);
  }
}

// Completion shares while every listed queue still has work
void CommandRunner::check_share(const Args& args) {
  std::vector<unsigned> list;
  std::vector<double> weights;
  std::stringstream queues(args.at("queues"));
  std::stringstream weight_text(args.at("weights"));
  std::string item;
  while (std::getline(queues, item, ',')) list.push_back(static_cast<unsigned>(number(item)));
  while (std::getline(weight_text, item, ',')) weights.push_back(std::stod(item));
  double tolerance = has(args, "tol") ? std::stod(args.at("tol")) : 0.15;
  std::map<unsigned, unsigned> seen;
  unsigned total = 0;
  for (unsigned q : env_.completion_order) {
    if (std::find(list.begin(), list.end(), q) == list.end()) continue;
    seen[q]++;
    total++;
    if (seen[q] == queue_jobs_[q]) break;
  }
  double weight_sum = std::accumulate(weights.begin(), weights.end(), 0.0);
  std::string summary;
  for (size_t i = 0; i < list.size(); i++) {
    double share = total ? static_cast<double>(seen[list[i]]) / total : 0.0;
    double expected = weights[i] / weight_sum;
    char text[120];
    std::snprintf(text, sizeof text, " q%u %.2f (weight share %.2f)", list[i], share, expected);
    summary += text;
    if (std::fabs(share - expected) > tolerance) checks.fail("queue shares off:" + summary);
  }
  std::printf("  share over %u completions:%s\n", total, summary.c_str());
}

// Acceptance order under weighted round-robin while every listed queue is eligible. Decode jobs
// complete in acceptance order, so the record order is the grant order. The first grants, while the
// job table fills faster than heads are fetched, may skip a turn and are passed over (skip=N).
void CommandRunner::check_grant_order(const Args& args) {
  std::vector<unsigned> list;
  std::vector<unsigned> weights;
  std::stringstream queues(args.at("queues"));
  std::stringstream weight_text(args.at("weights"));
  std::string item;
  while (std::getline(queues, item, ',')) list.push_back(static_cast<unsigned>(number(item)));
  while (std::getline(weight_text, item, ',')) weights.push_back(static_cast<unsigned>(number(item)));
  if (list.size() != weights.size()) throw TestAbort("grant_order needs one weight per queue");
  std::vector<unsigned> pattern;
  for (size_t i = 0; i < list.size(); i++) pattern.insert(pattern.end(), weights[i], list[i]);

  // Grants up to the one that takes some queue's last descriptor
  std::vector<unsigned> order;
  std::map<unsigned, unsigned> seen;
  for (unsigned q : env_.completion_order) {
    if (std::find(list.begin(), list.end(), q) == list.end()) continue;
    order.push_back(q);
    if (++seen[q] == queue_jobs_[q]) break;
  }
  size_t skip = static_cast<size_t>(get(args, "skip", 16));
  size_t minimum = static_cast<size_t>(get(args, "min", 3 * pattern.size()));
  size_t best = 0;
  for (size_t start = 0; start <= skip && start < order.size(); start++) {
    for (size_t phase = 0; phase < pattern.size(); phase++) {
      size_t length = 0;
      while (start + length < order.size() && order[start + length] == pattern[(phase + length) % pattern.size()]) {
        length++;
      }
      if (start + length == order.size() && order.size() - start >= minimum) {
        std::printf("  grant order follows the weights over %zu grants after %zu\n", length, start);
        return;
      }
      best = std::max(best, length);
    }
  }
  std::string text;
  for (size_t i = 0; i < std::min<size_t>(order.size(), 60); i++) text += std::to_string(order[i]);
  checks.fail("grant order breaks the weighted round-robin rule (longest run " + std::to_string(best) + " of " +
              std::to_string(order.size()) + "): " + text);
}

// Every word address of the APB space against the register map of the build: a read of a mapped
// address completes without PSLVERR and a write-only one reads 0, while a read of an unmapped address,
// and a write of an unmapped address or a read-only register, gets PSLVERR
void CommandRunner::sweep_map() {
  enum Access { kNone, kReadOnly, kWriteOnly, kReadWrite };
  auto access_of = [&](uint32_t address) {
    static const std::map<uint32_t, Access> global = {
        {reg::kId, kReadOnly},          {reg::kVersion, kReadOnly},       {reg::kBuild, kReadOnly},
        {reg::kStatus, kReadOnly},      {reg::kError, kReadWrite},        {reg::kIrqStatus, kReadWrite},
        {reg::kIrqEnable, kReadWrite},  {reg::kCrcPoly1, kReadWrite},     {reg::kCrcPoly2, kReadWrite},
        {reg::kApply, kWriteOnly},      {reg::kLiveCrcPoly1, kReadOnly},  {reg::kLiveCrcPoly2, kReadOnly},
        {reg::kFenceSet, kWriteOnly},   {reg::kFenceClear, kWriteOnly},   {reg::kFenceMask, kReadOnly},
        {reg::kFenceAck, kReadOnly},    {reg::kPerfCtrl, kWriteOnly},     {reg::kPerfCycles, kReadOnly},
        {reg::kPerfBusy, kReadOnly},    {reg::kPerfBlocks, kReadOnly},    {reg::kPerfIdleReady, kReadOnly},
        {reg::kPerfIdleNotReady, kReadOnly}, {reg::kPerfIdleMax, kReadOnly}, {reg::kPerfEngineBusy, kReadOnly},
        {reg::kPerfRunningMax, kReadOnly},   {reg::kPerfDrainWait, kReadOnly}};
    static const Access queue_access[16] = {kReadWrite, kWriteOnly, kReadOnly, kReadWrite, kReadWrite, kReadWrite,
                                            kReadWrite, kReadOnly,  kReadWrite, kReadWrite, kReadWrite, kReadOnly,
                                            kReadWrite, kReadWrite, kReadOnly,  kReadOnly};
    uint32_t queues_end = reg::kQueueBase + reg::kQueueStride * env_.build.num_queues;
    uint32_t stats_end = reg::kQStatBase + reg::kQueueStride * env_.build.num_queues;
    if (address >= reg::kColPerm && address < reg::kColPerm + 32) return kReadWrite;
    if (address >= reg::kLiveColPerm && address < reg::kLiveColPerm + 32) return kReadOnly;
    if (address >= reg::kQueueBase && address < queues_end) return queue_access[(address % reg::kQueueStride) / 4];
    if (address >= reg::kQStatBase && address < stats_end) {
      uint32_t offset = address % reg::kQueueStride;
      if (offset == reg::kQStatCtrl) return kWriteOnly;
      return offset <= reg::kQStatEarlyStop ? kReadOnly : kNone;
    }
    auto found = global.find(address);
    return found == global.end() ? kNone : found->second;
  };

  unsigned mapped = 0;
  unsigned refused = 0;
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    Access access = access_of(address);
    ApbResult read = env_.apb_read(address);
    if (read.error != (access == kNone)) {
      checks.fail("read of " + hex(address) + " PSLVERR " + std::to_string(read.error) + ", expected " +
                  std::to_string(access == kNone));
    }
    if (access == kWriteOnly && read.data != 0) {
      checks.fail("write-only register at " + hex(address) + " reads " + hex(read.data));
    }
    if (access != kNone) mapped++;
    if (access != kNone && access != kReadOnly) continue;
    ApbResult write = env_.apb_write(address, 0xFFFFFFFF);
    if (!write.error) checks.fail("write of " + hex(address) + " completed without PSLVERR");
    refused++;
  }
  std::printf("  register map: %u mapped words, %u writes refused\n", mapped, refused);
}

// reset [cycles=N] [first_read=REG value=V]
void CommandRunner::reset(const Args& args) {
  env_.assert_reset();
  injections_.clear();
  env_.memory.clear_errors();
  queue_jobs_.clear();
  env_.ticks(get(args, "cycles", 5));
  env_.release_reset();
  env_.ticks(2);
  if (has(args, "first_read")) {
    uint32_t address = register_address(args.at("first_read"));
    ApbResult result = env_.apb_read(address);
    uint32_t expected = static_cast<uint32_t>(get(args, "value", 0));
    if (result.error || result.data != expected) {
      checks.fail("APB read of " + args.at("first_read") + " in the first cycle after reset gave " +
                  hex(result.data) + (result.error ? " with PSLVERR" : "") + ", expected " + hex(expected));
    }
  }
}

}  // namespace tb
