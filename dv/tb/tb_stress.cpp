// Seeded random traffic and queue commands for the top-level testbench
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <numeric>
#include <vector>

#include "tb_commands.h"

namespace tb {

namespace {

constexpr unsigned kSizes[] = {40, 64, 104, 256, 512, 1024, 2048, 6144};
constexpr uint32_t kPolynomials[] = {0x864CFB, 0x800063, 0x8A6B9D, 0xC52F07};
constexpr size_t kLogLines = 40;

uint64_t get_number(const std::map<std::string, std::string>& args, const char* key, uint64_t fallback) {
  auto found = args.find(key);
  return found == args.end() ? fallback : std::strtoull(found->second.c_str(), nullptr, 0);
}

}  // namespace

// stress seed=S steps=N [k_max=K] [abort=0] [min_aborted=N] [min_flushed=N] [log=1]
void CommandRunner::stress(const Args& args, TestOutcome& outcome) {
  Random random(get_number(args, "seed", 1));
  unsigned steps = static_cast<unsigned>(get_number(args, "steps", 200));
  unsigned k_max = static_cast<unsigned>(get_number(args, "k_max", 2048));
  bool log = get_number(args, "log", 0) != 0;
  bool stops = get_number(args, "abort", 1) != 0;
  unsigned queues = env_.build.num_queues;
  std::deque<std::string> recent;
  bool reported = checks.failures() != 0;

  auto run = [&](const std::string& line) {
    if (log) std::printf("  > %s\n", line.c_str());
    recent.push_back(line);
    if (recent.size() > kLogLines) recent.pop_front();
    run_line(line, outcome);
    if (!reported && checks.failures() != 0) {
      reported = true;
      std::printf("  stimulus up to the first failure:\n");
      for (const auto& text : recent) std::printf("  > %s\n", text.c_str());
    }
  };
  auto pick = [&](unsigned bound) { return static_cast<unsigned>(random.below(bound)); };
  auto queue_name = [&](unsigned q) { return std::to_string(q); };

  // Small rings, so that full rings and flushes that wait for slots come up
  for (unsigned q = 0; q < queues; q++) {
    if (!env_.queues[q].configured) {
      run("queue " + queue_name(q) + " setup sq=" + std::to_string(2 + pick(3)) + " cq=" + std::to_string(1 + pick(3)));
    }
  }

  // One decode descriptor with K of at least k_least where k_max allows, an invalid one now and then
  auto descriptor = [&](unsigned q, unsigned k_least) {
    unsigned k_floor = kSizes[0];
    for (unsigned size : kSizes) {
      if (size <= k_max && size <= k_least) k_floor = size;
    }
    unsigned k = 0;
    do {
      k = kSizes[pick(8)];
    } while (k > k_max || k < k_floor || (k == 6144 && pick(4) != 0));
    unsigned e = k + pick(3 * k + 12);
    if (pick(3) == 0) e = 3 * k + 12;
    std::string line = "submit q=" + queue_name(q) + " k=" + std::to_string(k) + " e=" + std::to_string(e);
    unsigned fault = pick(100);
    if (fault < 4) {
      line += " f1=2 f2=4";
    } else if (fault < 7) {
      line += " f1=auto rsvd=5:" + std::to_string(pick(32));
    } else if (fault < 9) {
      line += " f1=auto it_max=0";
    } else {
      line += " f1=auto";
    }
    line += " rv=" + std::to_string(pick(4));
    line += pick(2) ? " algo=logmap" : " algo=maxlog scale=0.75";
    const char* harq[] = {"none", "store", "combine"};
    line += std::string(" harq=") + harq[pick(3)];
    const char* crc[] = {"none", "poly1", "poly2"};
    const char* stop[] = {"none", "crc", "stability", "either"};
    line += std::string(" crc=") + crc[pick(3)] + " stop=" + stop[pick(4)];
    if (fault >= 9) line += " it_min=" + std::to_string(pick(2)) + " it_max=" + std::to_string(2 + pick(4));
    const char* snr[] = {"0.5", "1.5", "3", "8"};
    line += std::string(" snr=") + snr[pick(4)] + " seed=" + std::to_string(random.below(1000000));
    run(line);
  };

  // A running queue with descriptors outstanding, else any queue with some, else q. An abort
  // of a paused queue stops nothing, so running queues come first.
  auto busy_queue = [&](unsigned q) {
    std::vector<unsigned> busy;
    std::vector<unsigned> running;
    for (unsigned other = 0; other < queues; other++) {
      const QueueState& queue = env_.queues[other];
      if (queue.pending.empty()) continue;
      busy.push_back(other);
      if (queue.enabled && !queue.paused && !queue.flushing) running.push_back(other);
    }
    if (!running.empty()) return running[pick(static_cast<unsigned>(running.size()))];
    return busy.empty() ? q : busy[pick(static_cast<unsigned>(busy.size()))];
  };

  for (unsigned step = 0; step < steps; step++) {
    env_.settle_flushes();
    unsigned q = pick(queues);
    QueueState& state = env_.queues[q];
    unsigned action = pick(100);

    if (action < 36) {
      if (!env_.ring_has_room(q) || (state.flushing && state.pending.size() < 2)) continue;
      descriptor(q, 0);
    } else if (action < 52) {
      run("wait " + std::to_string(50 + pick(3000)));
    } else if (action < 60) {
      run("queue " + queue_name(q) + (pick(2) ? " pause" : " resume"));
    } else if (action < 63) {
      run("queue " + queue_name(q) + " weight=" + std::to_string(1 + pick(15)));
    } else if (action < 67) {
      if (stops) run("queue " + queue_name(busy_queue(q)) + " abort");
    } else if (action < 70) {
      if (stops) run("queue " + queue_name(busy_queue(q)) + " flush");
    } else if (action < 76) {
      // Long blocks into a running queue, aborted while they are fetched, recovered or decoded
      if (!stops || state.flushing) continue;
      if (!state.enabled) run("queue " + queue_name(q) + " enable");
      if (state.paused) run("queue " + queue_name(q) + " resume");
      unsigned count = 1 + pick(3);
      for (unsigned i = 0; i < count && env_.ring_has_room(q); i++) descriptor(q, 512);
      run("wait " + std::to_string(pick(800)));
      run("queue " + queue_name(q) + " abort");
    } else if (action < 79) {
      // Descriptors rung into a paused queue and flushed before it accepts them, then a resume
      // as a driver would send it, so that the queue does not stay paused
      if (!stops || state.flushing) continue;
      run("queue " + queue_name(q) + " pause");
      unsigned count = 1 + pick(3);
      for (unsigned i = 0; i < count && env_.ring_has_room(q); i++) descriptor(q, 0);
      run("wait " + std::to_string(pick(100)));
      run("queue " + queue_name(q) + " flush");
      run("queue " + queue_name(q) + " resume");
    } else if (action < 83) {
      // Fence a part of the array, refused when no engine would stay unfenced, or lift every fence
      unsigned engines = env_.build.num_siso;
      if (pick(2)) {
        unsigned first = pick(engines);
        unsigned last = first + pick(engines - first);
        if (first == 0 && last == engines - 1) last--;
        uint32_t all = (1u << engines) - 1;
        uint32_t range = ((2u << last) - 1) & ~((1u << first) - 1);
        bool refused = ((env_.read_ok(reg::kFenceMask) | range) & all) == all;
        run("fence siso=" + std::to_string(first) + "-" + std::to_string(last) +
            (refused ? " err" : pick(3) ? "" : " wait_ack=1"));
      } else {
        run("unfence siso=0-" + std::to_string(engines - 1));
      }
    } else if (action < 85) {
      // New tables once every submitted descriptor is accepted, since a job captures them at acceptance
      bool accepted = true;
      for (unsigned other = 0; other < queues && accepted; other++) {
        if (!env_.queues[other].configured) continue;
        accepted = env_.read_ok(reg::queue(other, reg::kSqHead)) == env_.queues[other].sq_tail;
      }
      if (!accepted) continue;
      std::vector<unsigned> order(32);
      std::iota(order.begin(), order.end(), 0);
      for (unsigned i = 31; i > 0; i--) std::swap(order[i], order[pick(i + 1)]);
      run("write CRC_POLY1 " + hex(kPolynomials[pick(4)]));
      run("write CRC_POLY2 " + hex(kPolynomials[pick(4)]));
      for (unsigned word = 0; word < 8; word++) {
        uint32_t value = 0;
        for (unsigned i = 0; i < 4; i++) value |= order[4 * word + i] << (8 * i);
        run("write COLPERM" + std::to_string(word) + " " + hex(value));
      }
      run("write APPLY 1");
    } else if (action < 89) {
      // Ring move of a drained queue, or a refused one while the queue still has work
      if (state.pending.empty() && !state.flushing) {
        bool was_enabled = state.enabled;
        run("queue " + queue_name(q) + " disable");
        run("poll Q_STATUS(" + queue_name(q) + ") mask=0x1 value=0x1 timeout=20000");
        run("queue " + queue_name(q) + " setup sq=" + std::to_string(1 + pick(4)) + " cq=" + std::to_string(pick(4)) +
            " enable=" + (was_enabled ? "1" : "0"));
      } else if (!state.pending.empty() && state.enabled) {
        run("write CQ_SIZE(" + queue_name(q) + ") " + std::to_string(pick(5)) + " err");
        run("write SQ_BASE_LO(" + queue_name(q) + ") 0x00040000 err");
      }
    } else if (action < 92) {
      run("qstat check q=" + queue_name(q));
    } else {
      run("wait " + std::to_string(pick(200)));
    }
  }

  // Let everything finish
  run("unfence siso=0-" + std::to_string(env_.build.num_siso - 1));
  for (unsigned q = 0; q < queues; q++) {
    if (!env_.queues[q].enabled) run("queue " + queue_name(q) + " enable");
    run("queue " + queue_name(q) + " resume");
  }
  run("wait idle");

  // Totals before the final snapshot, to show which paths the seed reached
  QueueStats total;
  for (unsigned q = 0; q < queues; q++) {
    const QueueStats& stats = env_.queues[q].stats;
    total.ok += stats.ok;
    total.crc_fail += stats.crc_fail;
    total.invalid += stats.invalid;
    total.aborted += stats.aborted;
    total.flushed += stats.flushed;
    total.early_stop += stats.early_stop;
  }
  std::printf("  stress seed %llu: ok %u crc_fail %u invalid %u aborted %u flushed %u early_stop %u\n",
              static_cast<unsigned long long>(get_number(args, "seed", 1)), total.ok, total.crc_fail,
              total.invalid, total.aborted, total.flushed, total.early_stop);
  run("qstat check");

  // A mix that no longer reaches the stop paths fails rather than passing quietly
  unsigned min_aborted = static_cast<unsigned>(get_number(args, "min_aborted", 0));
  unsigned min_flushed = static_cast<unsigned>(get_number(args, "min_flushed", 0));
  if (total.aborted < min_aborted || total.flushed < min_flushed) {
    checks.fail("stress reached " + std::to_string(total.aborted) + " ABORTED and " +
                std::to_string(total.flushed) + " FLUSHED records, below the " +
                std::to_string(min_aborted) + " and " + std::to_string(min_flushed) + " asked for");
  }
}

// mix seed=S blocks=N [it_max=I] [stops=0] [fences=0] [min_aborted=N] [min_flushed=N] [log=1]
// Whole-array and packed decode blocks of both codes in turn, each kind walking its sizes from the
// smallest to the largest, over every queue, with fences, aborts and flushes between them
void CommandRunner::mix(const Args& args, TestOutcome& outcome) {
  static const char* const kRates[] = {"1/3", "2/5", "1/2", "2/3", "3/4", "4/5", "6/7"};
  Random random(get_number(args, "seed", 1));
  unsigned blocks = static_cast<unsigned>(get_number(args, "blocks", 40));
  unsigned it_max = static_cast<unsigned>(get_number(args, "it_max", 4));
  bool log = get_number(args, "log", 0) != 0;
  bool stops = get_number(args, "stops", 1) != 0;
  bool fences = get_number(args, "fences", 1) != 0;
  unsigned queues = env_.build.num_queues;
  unsigned engines = env_.build.num_siso;
  std::deque<std::string> recent;
  bool reported = checks.failures() != 0;

  auto run = [&](const std::string& line) {
    if (log) std::printf("  > %s\n", line.c_str());
    recent.push_back(line);
    if (recent.size() > kLogLines) recent.pop_front();
    run_line(line, outcome);
    if (!reported && checks.failures() != 0) {
      reported = true;
      std::printf("  stimulus up to the first failure:\n");
      for (const auto& text : recent) std::printf("  > %s\n", text.c_str());
    }
  };
  auto pick = [&](unsigned bound) { return static_cast<unsigned>(random.below(bound)); };

  // Every legal size of both codes by information bits, split by the group the model gives it
  struct Size {
    unsigned code;
    unsigned value;
  };
  std::vector<Size> packed;
  std::vector<Size> whole;
  std::vector<std::pair<unsigned, Size>> sizes;
  for (unsigned k = 40; k <= 6144; k += 8) sizes.push_back({k, {mct::kCodeLte, k}});
  for (unsigned n = mct::kDbMinCouples; n <= mct::kDbMaxCouples; n += 4) {
    if (n % 7) sizes.push_back({2 * n, {mct::kCodeDuoBinary, n}});
  }
  std::stable_sort(sizes.begin(), sizes.end(),
                   [](const auto& a, const auto& b) { return a.first < b.first; });
  for (const auto& [bits, size] : sizes) {
    (mct::group_size(size.code, size.value, engines).g < engines ? packed : whole).push_back(size);
  }
  if (packed.empty() || whole.empty()) throw TestAbort("mix: this build has no packed or no whole-array size");
  auto walk = [&](const std::vector<Size>& list, unsigned step, unsigned count) {
    return list[count > 1 ? static_cast<size_t>(step) * (list.size() - 1) / (count - 1) : 0];
  };

  auto descriptor = [&](unsigned q, const Size& size) {
    std::string line = "submit q=" + std::to_string(q);
    if (size.code == mct::kCodeDuoBinary) {
      mct::ArpParams params;
      params.n = size.value;
      do {
        params.p0 = pick(size.value);
        params.p1 = pick(size.value);
        params.p2 = pick(size.value);
        params.p3 = pick(size.value);
      } while (!mct::arp_is_permutation(params));
      line += " code=db n=" + std::to_string(size.value) + " p0=" + std::to_string(params.p0) +
              " p1=" + std::to_string(params.p1) + " p2=" + std::to_string(params.p2) +
              " p3=" + std::to_string(params.p3) + " rate=" + kRates[pick(7)];
    } else {
      unsigned k = size.value;
      unsigned e = pick(3) ? 3 * k + 12 : k + pick(3 * k + 12);
      const char* harq[] = {"none", "store", "combine"};
      line += " k=" + std::to_string(k) + " f1=auto e=" + std::to_string(e) + " rv=" + std::to_string(pick(4)) +
              " harq=" + harq[pick(3)];
    }
    line += pick(2) ? " algo=logmap" : " algo=maxlog scale=0.75";
    const char* crc[] = {"none", "poly1", "poly2"};
    const char* stop[] = {"none", "crc", "stability", "either"};
    const char* snr[] = {"0.5", "1.5", "3", "8"};
    line += std::string(" crc=") + crc[pick(3)] + " stop=" + stop[pick(4)] + " it_min=" + std::to_string(pick(2)) +
            " it_max=" + std::to_string(2 + pick(it_max - 1)) + " snr=" + snr[pick(4)] +
            " seed=" + std::to_string(random.below(1000000));
    run(line);
  };

  for (unsigned q = 0; q < queues; q++) {
    if (!env_.queues[q].configured) run("queue " + std::to_string(q) + " setup sq=3 cq=3");
  }

  // A flush ends in our model only when it is settled, so settle it before asking whether the queue
  // takes descriptors again. Without this, once every queue has been flushed with nothing left
  // pending, no ring would ever open.
  auto ring_open = [&](unsigned q) {
    env_.settle_flush(q, false);
    return env_.ring_has_room(q) && !env_.queues[q].flushing;
  };

  unsigned half = (blocks + 1) / 2;
  for (unsigned index = 0; index < blocks; index++) {
    env_.settle_flushes();
    const Size& size = index % 2 ? walk(whole, index / 2, blocks / 2) : walk(packed, index / 2, half);
    unsigned q = pick(queues);
    uint64_t wait_start = cycle_count;
    while (!ring_open(q)) {
      if (cycle_count - wait_start > env_.watchdog_limit) {
        std::string state;
        for (unsigned other = 0; other < queues; other++) {
          state += std::string(state.empty() ? "" : "; ") + env_.describe_queue(other) +
                   (env_.ring_has_room(other) ? ", ring has room" : ", ring full");
        }
        throw TestAbort("no submission ring took a descriptor in " + std::to_string(cycle_count - wait_start) +
                        " cycles: " + state);
      }
      run("wait 64");
      q = pick(queues);
    }
    descriptor(q, size);

    unsigned action = pick(100);
    if (action < 40) {
      continue;
    } else if (action < 60) {
      run("wait " + std::to_string(50 + pick(1500)));
    } else if (action < 68) {
      if (!fences) continue;
      unsigned first = pick(engines);
      unsigned last = first + pick(std::min(engines - first, engines / 2));
      if (first == 0 && last == engines - 1) last--;
      uint32_t all = (1u << engines) - 1;
      uint32_t range = ((2u << last) - 1) & ~((1u << first) - 1);
      bool refused = ((env_.read_ok(reg::kFenceMask) | range) & all) == all;
      run("fence siso=" + std::to_string(first) + "-" + std::to_string(last) + (refused ? " err" : ""));
    } else if (action < 74) {
      if (fences) run("unfence siso=all");
    } else if (action < 82) {
      // An abort of a queue with work, soon after its descriptors are rung in
      if (!stops) continue;
      std::vector<unsigned> busy;
      for (unsigned other = 0; other < queues; other++) {
        const QueueState& state = env_.queues[other];
        if (!state.pending.empty() && state.enabled && !state.paused && !state.flushing) busy.push_back(other);
      }
      if (busy.empty()) continue;
      run("wait " + std::to_string(pick(600)));
      run("queue " + std::to_string(busy[pick(static_cast<unsigned>(busy.size()))]) + " abort");
    } else if (action < 88) {
      // A paused queue takes one or two blocks and is flushed before it accepts them
      if (!stops || env_.queues[q].flushing) continue;
      run("queue " + std::to_string(q) + " pause");
      for (unsigned count = 1 + pick(2); count > 0 && env_.ring_has_room(q); count--) {
        descriptor(q, pick(2) ? walk(packed, pick(half), half) : walk(whole, pick(blocks / 2), blocks / 2));
      }
      run("wait " + std::to_string(pick(100)));
      run("queue " + std::to_string(q) + " flush");
      run("queue " + std::to_string(q) + " resume");
    } else {
      run("wait " + std::to_string(pick(200)));
    }
  }

  if (fences) run("unfence siso=all");
  for (unsigned q = 0; q < queues; q++) run("queue " + std::to_string(q) + " resume");
  run("wait idle");

  QueueStats total;
  for (unsigned q = 0; q < queues; q++) {
    const QueueStats& stats = env_.queues[q].stats;
    total.ok += stats.ok;
    total.crc_fail += stats.crc_fail;
    total.aborted += stats.aborted;
    total.flushed += stats.flushed;
    total.early_stop += stats.early_stop;
  }
  std::printf("  mix seed %llu: %zu packed and %zu whole-array sizes, ok %u crc_fail %u aborted %u flushed %u "
              "early_stop %u\n",
              static_cast<unsigned long long>(get_number(args, "seed", 1)), packed.size(), whole.size(), total.ok,
              total.crc_fail, total.aborted, total.flushed, total.early_stop);
  run("qstat check");
  unsigned min_aborted = static_cast<unsigned>(get_number(args, "min_aborted", 0));
  unsigned min_flushed = static_cast<unsigned>(get_number(args, "min_flushed", 0));
  if (total.aborted < min_aborted || total.flushed < min_flushed) {
    checks.fail("mix reached " + std::to_string(total.aborted) + " ABORTED and " + std::to_string(total.flushed) +
                " FLUSHED records, below the " + std::to_string(min_aborted) + " and " + std::to_string(min_flushed) +
                " asked for");
  }
}

}  // namespace tb
