// Decoder unit bench: code block buffer and decoder core against the reference model
#include <cctype>
#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <deque>
#include <functional>
#include <limits>
#include <map>
#include <memory>
#include <numeric>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vmct_decoder_tb_top.h"
#include "Vmct_decoder_tb_top__Dpi.h"
#include "decoder_groups.h"
#include "mct_model.h"
#include "verilated.h"

#ifndef NUM_SISO
#define NUM_SISO 16
#endif
#ifndef AXI_DATA_W
#define AXI_DATA_W 256
#endif
#ifndef CB_ADDR_W
#error "CB_ADDR_W comes from mct_pkg through the Makefile"
#endif

using namespace mct;

namespace {

constexpr unsigned kNumSiso = NUM_SISO;
constexpr unsigned kBusBytes = AXI_DATA_W / 8;
constexpr unsigned kJobSlots = 8;
constexpr unsigned kCbAddrW = CB_ADDR_W;
constexpr uint32_t kAllEngines = kNumSiso >= 32 ? 0xFFFFFFFFu : (1u << kNumSiso) - 1;

// Code block pool of the build: two of the largest regions plus an eighth of one
unsigned pool_words() { return store_words(kNumSiso).cb_pool; }
constexpr uint64_t kCaseCycleLimit = 400000;
constexpr uint64_t kPackCycleLimit = 150000;
constexpr unsigned kDmaChannelOutput = 4;

// A packed block must commit within this many cycles of a free group of its size
constexpr uint64_t kCommitBudget = 64;

struct Case {
  std::string group;
  std::string name;
  unsigned code = kCodeLte;
  unsigned k = 40;  // N couples for the duo-binary code
  unsigned filler = 0;
  unsigned e = 0;  // 0 for 3 (K + 4)
  unsigned algo = kAlgoLogMap;
  unsigned scale = 16;
  unsigned stop = kStopNone;
  unsigned crc = kCrcNone;
  unsigned crc_attach = kCrcNone;
  unsigned it_min = 0;
  unsigned it_max = 4;
  double ebn0_db = 0.8;
  bool noiseless = false;
  bool saturated = false;
  uint32_t fence_mask = 0;
  int fence_after = -1;  // cycles after commit to change the fence, -1 to fence before
  unsigned dma_resp = 0;
  uint64_t seed = 1;

  // Duo-binary ARP parameters, drawn from the seed unless given
  bool arp_given = false;
  unsigned arp_p[4] = {0, 0, 0, 0};
  unsigned y_pattern = 1;
  unsigned y_period = 1;
  unsigned w_pattern = 1;
  unsigned w_period = 1;
  // The model must stop before it_max and after iteration 1, or exactly at it_min when the
  // rule would hold earlier
  bool stop_early = false;
};

bool duobinary(const Case& c) { return c.code == kCodeDuoBinary; }

enum class AbortPoint { kBeforeCommit, kCycles, kHalfWrites, kOutputRequest, kNever };

// A first block aborted at a point, then a next block with other K, P, algorithm and polynomial.
// With kNever the two blocks simply run back to back.
struct AbortCase {
  std::string group = "abort";
  std::string name;
  Case first;
  Case next;
  AbortPoint point = AbortPoint::kCycles;
  unsigned half = 0;  // half-iteration (from 0) whose writes start the count
  int running_half = -1;  // half-iteration that must still run at the abort, if not that one
  unsigned share_num = 1;
  unsigned share_den = 2;
  unsigned delay = 0;  // cycles after that, or after the commit with kCycles
  unsigned fence_lead = 0;
  uint32_t fence_mask = 0;
  bool aborted = true;
  bool stale_verdict = false;
};

// A first block reset a number of cycles after its commit, once for every delay of a range,
// and each time a next block that must decode exactly
struct ResetCase {
  std::string name;
  Case first;
  Case next;
  unsigned from = 0;
  unsigned span = 1;
};

// One block of a packed case
struct PackBlock {
  Case c;
  bool skip = false;         // skip set, as after a failed rate recovery
  bool abort_early = false;  // abort bit already set when the block is offered
  int abort_half = -1;       // aborted once this half-iteration (from 0) wrote a share of its positions
  unsigned abort_num = 1;
  unsigned abort_den = 2;
  int reported_before = -1;  // block that must still decode when this one is reported
};

enum class Trigger { kStart, kHalfWrites, kAcknowledged, kAfter };

// A change of the global fence mask. Steps fire in order, each once.
struct FenceStep {
  Trigger trigger = Trigger::kStart;
  unsigned block = 0;  // block whose writes start a kHalfWrites step
  unsigned half = 0;
  unsigned num = 1;
  unsigned den = 2;
  uint32_t acknowledged = 0;  // engines whose acknowledge starts a kAcknowledged step
  unsigned delay = 0;         // cycles after the trigger, or after the step before for kAfter
  uint32_t mask = 0;          // global fence mask from the step on
  uint32_t during = 0;        // blocks that must still decode when the step fires
  uint32_t held = 0;          // engines that must stay unacknowledged while block held_by decodes
  int held_by = -1;
};

// Several blocks offered in order, each packed into a group of its size where one is free
struct PackCase {
  std::string group;
  std::string name;
  std::vector<PackBlock> blocks;
  std::vector<FenceStep> fences;
  unsigned concurrent = 1;  // blocks that must decode at once at some point
  unsigned preload = 0;     // blocks loaded before the first offer, 0 for as many as the pool holds
  bool count_decoded = false;  // perf_block must pulse once for each block offered without a skip or abort
};

// A packed case reset a number of cycles after one of its commits, once for every delay, and
// each time a second packed case that must decode exactly
struct PackResetCase {
  std::string group;
  std::string name;
  PackCase first;
  PackCase next;
  unsigned block = 0;
  std::vector<unsigned> delays;
};

// Extrinsic writes and code block reads of one block. Writes are sorted into half-iterations
// by position, and reads place the block in its region and engine group.
struct ExtTracker {
  bool duobinary = false;
  unsigned positions = 0;
  LaneGeometry geometry;
  unsigned rows = 0;
  unsigned group_size = kNumSiso;
  unsigned base = 0;
  unsigned words = 0;
  bool region_live = false;
  int group = -1;
  unsigned reads = 0;
  unsigned reads_outside = 0;
  uint64_t first_read = 0;
  uint64_t last_read = 0;
  std::vector<unsigned> count;
  std::vector<std::vector<int>> value;
  std::vector<unsigned> writes;
  std::vector<uint64_t> done_cycle;
  uint64_t last_write = 0;
  unsigned stray = 0;
  std::string first_stray;

  uint64_t last_access() const { return std::max(last_read, last_write); }
  uint32_t engines() const {
    if (group < 0) return 0;
    const uint32_t bits = group_size >= 32 ? 0xFFFFFFFFu : (1u << group_size) - 1;
    return bits << (static_cast<unsigned>(group) * group_size);
  }
};

uint64_t cycle = 0;
constexpr unsigned kMaxHalves = 32;

// Trackers of the blocks of the running case, and accesses that belong to none of them
std::vector<ExtTracker*> trackers;
unsigned orphans = 0;
std::string first_orphan;

void orphan(const std::string& text) {
  if (orphans++ == 0) first_orphan = text + " at cycle " + std::to_string(cycle);
}

// Engine monitors in elaboration order, and the starts of work seen while a packed case runs
std::vector<std::string> engine_paths;
std::vector<unsigned> engine_numbers;
std::vector<std::pair<int, uint64_t>> engine_starts;
bool engine_log = false;

// Paths compared with their numbers by value, so that g[10] sorts after g[9]
bool natural_less(const std::string& a, const std::string& b) {
  size_t i = 0, j = 0;
  while (i < a.size() && j < b.size()) {
    if (std::isdigit(static_cast<unsigned char>(a[i])) && std::isdigit(static_cast<unsigned char>(b[j]))) {
      size_t ei = i, ej = j;
      while (ei < a.size() && std::isdigit(static_cast<unsigned char>(a[ei]))) ++ei;
      while (ej < b.size() && std::isdigit(static_cast<unsigned char>(b[ej]))) ++ej;
      const unsigned long x = std::stoul(a.substr(i, ei - i)), y = std::stoul(b.substr(j, ej - j));
      if (x != y) return x < y;
      i = ei;
      j = ej;
    } else {
      if (a[i] != b[j]) return a[i] < b[j];
      ++i;
      ++j;
    }
  }
  return a.size() - i < b.size() - j;
}

// Engine index of every monitor, from its place among the sorted paths
unsigned engine_number(int id) {
  if (engine_numbers.size() != engine_paths.size()) {
    std::vector<unsigned> order(engine_paths.size());
    std::iota(order.begin(), order.end(), 0u);
    std::sort(order.begin(), order.end(),
              [](unsigned x, unsigned y) { return natural_less(engine_paths[x], engine_paths[y]); });
    engine_numbers.assign(engine_paths.size(), 0);
    for (unsigned i = 0; i < order.size(); ++i) engine_numbers[order[i]] = i;
  }
  return engine_numbers[static_cast<unsigned>(id)];
}

// Duo-binary extrinsic bits in each half of a row
constexpr unsigned kDbHalfBits = 12;
constexpr int kDbHalfMask = (1 << kDbHalfBits) - 1;

// Duo-binary lanes: the largest P not above S with 4P dividing N and 16 couples a lane
LaneGeometry couple_geometry(unsigned n) {
  LaneGeometry geometry;
  for (unsigned p = kNumSiso; p >= 1; --p) {
    if (n % (4 * p) == 0 && n / p >= kDbWindow) {
      geometry.p = p;
      break;
    }
  }
  if (geometry.p == 0) return geometry;
  geometry.m = n / geometry.p;
  geometry.windows = geometry.m / kDbWindow;
  geometry.last_window_steps = kDbWindow + geometry.m % kDbWindow;
  return geometry;
}

// Position of a bank word in the block's group layout, -1 for a word that holds nothing of it.
// A position is a step, or one half of a couple's row.
int tracker_position(const ExtTracker& t, unsigned half, unsigned bank, unsigned word) {
  const unsigned size = t.group_size, p = t.geometry.p;
  if (p == 0) return -1;
  const unsigned sub_block = word % p;
  const unsigned row = word / p * size + (bank % size + size - sub_block) % size;
  if (row >= t.rows) return -1;
  if (t.duobinary) return static_cast<int>(2 * (sub_block * t.geometry.m + row) + half);
  return static_cast<int>(sub_block * t.geometry.m + 2 * row + half);
}

// The interface specification's rules 14 to 16
bool arp_valid(const ArpParams& params) {
  const unsigned n = params.n;
  if (n < kDbMinCouples || n > kDbMaxCouples || n % 4 != 0 || n % 7 == 0) return false;
  if (params.p0 >= n || params.p1 >= n || params.p2 >= n || params.p3 >= n) return false;
  if (std::gcd(params.p0, n / 4) != 1) return false;
  const unsigned q[4] = {0, n / 2 + params.p1, params.p2, n / 2 + params.p3};
  unsigned classes = 0;
  for (unsigned c = 0; c < 4; ++c) classes |= 1u << ((params.p0 * c + q[c] + 1) % 4);
  return classes == 0xF;
}

ArpParams draw_arp(unsigned n, uint64_t seed) {
  Rng rng(seed);
  ArpParams params;
  params.n = n;
  do {
    params.p0 = 1 + rng.below(n - 1);
    params.p1 = rng.below(n);
    params.p2 = rng.below(n);
    params.p3 = rng.below(n);
  } while (!arp_valid(params));
  return params;
}

struct ArpSeed {
  unsigned lane_q0[16] = {};
  unsigned increment_q[4] = {};
  unsigned increment_r[4] = {};
};

// Increments d(c) = (P0 + Q((c + 1) mod 4) - Q(c)) mod N with Q = 0, N/2 + P1, P2, N/2 + P3
ArpSeed arp_seed(const ArpParams& params, const LaneGeometry& geometry) {
  const unsigned n = params.n;
  const unsigned q[4] = {0, (n / 2 + params.p1) % n, params.p2 % n, (n / 2 + params.p3) % n};
  ArpSeed seed;
  for (unsigned lane = 0; lane < geometry.p; ++lane) seed.lane_q0[lane] = lane * params.p0 % geometry.p;
  for (unsigned c = 0; c < 4; ++c) {
    const unsigned d = (params.p0 + q[(c + 1) % 4] + n - q[c]) % n;
    seed.increment_q[c] = d / geometry.m;
    seed.increment_r[c] = d % geometry.m;
  }
  return seed;
}

// Walk the seed the way the address unit does, from remainder 1, against the model's permutation
bool arp_seed_walks(const ArpParams& params, const LaneGeometry& geometry, const ArpSeed& seed) {
  unsigned remainder = 1;
  std::vector<unsigned> quotient(seed.lane_q0, seed.lane_q0 + geometry.p);
  for (unsigned j = 0; j < geometry.m; ++j) {
    for (unsigned lane = 0; lane < geometry.p; ++lane) {
      if (quotient[lane] * geometry.m + remainder != arp(params, lane * geometry.m + j)) return false;
    }
    const unsigned c = j % 4;
    remainder += seed.increment_r[c];
    const unsigned carry = remainder >= geometry.m ? 1 : 0;
    remainder -= carry * geometry.m;
    for (auto& q : quotient) q = (q + seed.increment_q[c] + carry) % geometry.p;
  }
  return true;
}

}  // namespace

// A write belongs to the block that most recently started reading in the bank's group
void ext_write(int half, int bank, int word, int value) {
  ExtTracker* owner = nullptr;
  for (ExtTracker* t : trackers) {
    if (t->group < 0 || static_cast<unsigned>(bank) / t->group_size != static_cast<unsigned>(t->group)) continue;
    if (owner == nullptr || t->first_read > owner->first_read) owner = t;
  }
  if (owner == nullptr) {
    orphan("extrinsic write to half " + std::to_string(half) + " bank " + std::to_string(bank) + " word " +
           std::to_string(word) + " with no block in its group");
    return;
  }
  ExtTracker& t = *owner;
  const int x = tracker_position(t, static_cast<unsigned>(half), static_cast<unsigned>(bank),
                                 static_cast<unsigned>(word));
  if (x < 0 || t.count[x] >= kMaxHalves) {
    if (t.stray++ == 0) {
      std::ostringstream text;
      text << "extrinsic write outside the block: half " << half << " bank " << bank << " word "
           << word << " at cycle " << cycle;
      t.first_stray = text.str();
    }
    return;
  }
  t.last_write = cycle;
  const unsigned h = t.count[x]++;
  t.value[h][x] = t.duobinary ? value & kDbHalfMask : static_cast<int8_t>(value & 0xFF);
  if (++t.writes[h] == t.positions) t.done_cycle[h] = cycle;
}

// A read belongs to the block whose region holds the address, and its first read places it
void cb_read(int bank, int addr) {
  ExtTracker* owner = nullptr;
  for (ExtTracker* t : trackers) {
    if (t->region_live && static_cast<unsigned>(addr) >= t->base &&
        static_cast<unsigned>(addr) < t->base + t->words) {
      owner = t;
      break;
    }
  }
  if (owner == nullptr) {
    orphan("code block read of bank " + std::to_string(bank) + " at address " + std::to_string(addr) +
           " outside every held region");
    return;
  }
  const int group = bank / static_cast<int>(owner->group_size);
  if (owner->group < 0) {
    owner->group = group;
    owner->first_read = cycle;
  }
  if (group != owner->group) ++owner->reads_outside;
  ++owner->reads;
  owner->last_read = cycle;
}

int engine_register(const char* path) {
  engine_paths.emplace_back(path);
  return static_cast<int>(engine_paths.size() - 1);
}

void engine_start(int id) {
  if (engine_log) engine_starts.push_back({id, cycle});
}

namespace {

// Model side of one block: stimulus, expected results and its place in the bench
struct Prepared {
  Case c;
  Job job;
  DecoderInput input;
  DecoderConfig config;
  DbDecoderInput db_input;
  DbDecoderConfig db_config;
  DecoderResult expected;
  // Bank value of every position in every half-iteration, and the same for a run one
  // iteration longer. A position is a step, or one half of a couple's row.
  std::vector<std::vector<int>> expected_ext;
  std::vector<std::vector<int>> reference_ext;
  LaneGeometry geometry;
  groups::Grouping grouping;
  QppSeed seed;
  ArpSeed arp;
  unsigned positions = 0;
  unsigned out_bytes = 0;
  uint32_t crc_poly = 0;
  unsigned words = 0;
  unsigned slot = 0;
  uint64_t out_addr = 0;
  unsigned base = 0;
  bool skip = false;
  std::string setup;  // why the stimulus cannot be used, empty when it can
};

// Model run of a prepared block with other stop settings
DecoderResult model_decode(const Prepared& p, unsigned stop, unsigned it_min, unsigned it_max, bool keep) {
  if (duobinary(p.c)) {
    DbDecoderConfig config = p.db_config;
    config.stop = stop;
    config.it_min = it_min;
    config.it_max = it_max;
    config.keep_extrinsics = keep;
    return db_decode_fixed(config, p.db_input);
  }
  DecoderConfig config = p.config;
  config.stop = stop;
  config.it_min = it_min;
  config.it_max = it_max;
  config.keep_extrinsics = keep;
  return decode_fixed(config, p.input);
}

// Bank values of the model's extrinsics. A couple's Le(01), Le(10) and Le(11) are packed
// from bit 0 up over 12 bits of the even half and 12 bits of the odd half.
std::vector<std::vector<int>> bank_values(const Prepared& p, const std::vector<std::vector<int8_t>>& extrinsics) {
  std::vector<std::vector<int>> values;
  for (const auto& half : extrinsics) {
    std::vector<int> row(p.positions);
    if (duobinary(p.c)) {
      for (unsigned j = 0; 2 * j < p.positions; ++j) {
        const uint32_t packed = uint32_t{static_cast<uint8_t>(half[3 * j])} |
                                uint32_t{static_cast<uint8_t>(half[3 * j + 1])} << 8 |
                                uint32_t{static_cast<uint8_t>(half[3 * j + 2])} << 16;
        row[2 * j] = static_cast<int>(packed & kDbHalfMask);
        row[2 * j + 1] = static_cast<int>(packed >> kDbHalfBits);
      }
    } else {
      for (unsigned x = 0; x < p.positions; ++x) row[x] = half[x];
    }
    values.push_back(std::move(row));
  }
  return values;
}

std::string position_text(const Prepared& p, unsigned x, int expected, int seen) {
  char text[120];
  if (duobinary(p.c)) {
    std::snprintf(text, sizeof text, "couple %u %s half expected 0x%03x seen 0x%03x", x / 2,
                  x % 2 ? "odd" : "even", expected, seen);
  } else {
    std::snprintf(text, sizeof text, "position %u expected %d seen %d", x, expected, seen);
  }
  return text;
}

// Code parameters of a failing case
std::string code_text(const Prepared& p) {
  char text[160];
  if (duobinary(p.c)) {
    std::snprintf(text, sizeof text, "P0=%u P1=%u P2=%u P3=%u y=%u/%u w=%u/%u", p.job.f1, p.job.f2,
                  p.job.p2, p.job.p3, p.job.y_pattern, p.job.y_period, p.job.w_pattern, p.job.w_period);
  } else {
    std::snprintf(text, sizeof text, "f1=%u f2=%u", p.job.f1, p.job.f2);
  }
  return text;
}

// Block size, lanes and group as the case lines give them
std::string size_text(const Prepared& p) {
  std::string text = (duobinary(p.c) ? "N=" : "K=") + std::to_string(p.c.k) + " P=" + std::to_string(p.geometry.p);
  if (p.grouping.size != kNumSiso) text += " G=" + std::to_string(p.grouping.size);
  return text;
}

// One code block buffer write of the fill: a position of each stream, in one bank copy
struct FillWrite {
  unsigned half = 0;
  unsigned bank = 0;
  unsigned word = 0;
  int data[3] = {0, 0, 0};
};

// Rate recovery writes a block of group size G into every one of the S/G groups of its region
unsigned fill_copies(const Prepared& p) { return kNumSiso / p.grouping.size; }

// Step x of sub-block b = floor(x/M) sits at row floor((x - bM)/2), in the half of its parity.
// Couple j takes a whole row, A, Y1 and Y2 in the even half and B, W1 and W2 in the odd one,
// with stream 2 holding the parity of interleaved step j.
FillWrite fill_write(const Prepared& p, unsigned unit, unsigned copy, unsigned size) {
  FillWrite w;
  unsigned sub_block = 0, row = 0;
  if (duobinary(p.c)) {
    const unsigned couple = unit / 2;
    const DbDecoderInput& in = p.db_input;
    const std::vector<int>* streams[2][3] = {{&in.a, &in.y1, &in.y2}, {&in.b, &in.w1, &in.w2}};
    w.half = unit % 2;
    sub_block = couple / p.geometry.m;
    row = couple - sub_block * p.geometry.m;
    for (unsigned s = 0; s < 3; ++s) w.data[s] = (*streams[w.half][s])[couple];
  } else {
    const std::vector<int>* streams[3] = {&p.input.sys, &p.input.par1, &p.input.par2};
    sub_block = unit / p.geometry.m;
    const unsigned offset = unit - sub_block * p.geometry.m;
    w.half = offset % 2;
    row = offset / 2;
    for (unsigned s = 0; s < 3; ++s) w.data[s] = (*streams[s])[unit];
  }
  const BankLocation location = groups::group_location(sub_block, row, size, p.geometry.p);
  w.bank = copy * size + location.bank;
  w.word = location.word;
  return w;
}

FillWrite fill_write(const Prepared& p, unsigned unit, unsigned copy) {
  return fill_write(p, unit, copy, p.grouping.size);
}

ExtTracker make_tracker(const Prepared& p) {
  ExtTracker t;
  t.duobinary = duobinary(p.c);
  t.positions = p.positions;
  t.geometry = p.geometry;
  t.rows = p.grouping.rows;
  t.group_size = p.grouping.size;
  t.base = p.base;
  t.words = p.words;
  t.count.assign(p.positions, 0);
  t.value.assign(kMaxHalves, std::vector<int>(p.positions, 0));
  t.writes.assign(kMaxHalves, 0);
  t.done_cycle.assign(kMaxHalves, 0);
  return t;
}

unsigned popcount(uint32_t value) { return static_cast<unsigned>(__builtin_popcount(value)); }

std::string engines_text(uint32_t engines) {
  if (engines == 0) return "none";
  const unsigned low = static_cast<unsigned>(__builtin_ctz(engines));
  const unsigned high = 31 - static_cast<unsigned>(__builtin_clz(engines));
  if (low == high) return std::to_string(low);
  if (popcount(engines) == high - low + 1) return std::to_string(low) + " to " + std::to_string(high);
  std::string text;
  for (unsigned e = 0; e < 32; ++e) {
    if ((engines >> e) & 1u) text += (text.empty() ? "" : ",") + std::to_string(e);
  }
  return text;
}

// The group layout, taken over the whole array, must be the model's layout and its region,
// and the bench's inverse must find every position in the block's own group
void check_layout(Prepared& p) {
  if (p.grouping.size == 0 || p.grouping.p != p.geometry.p) {
    p.setup = "the model's group rule gives no group or other lanes";
    return;
  }
  const bool db = duobinary(p.c);
  const unsigned model_words = db ? db_region_words(p.geometry, kNumSiso) : region_words(p.geometry, kNumSiso);
  if (((p.grouping.rows - 1) / kNumSiso + 1) * p.geometry.p != model_words) {
    p.setup = "whole-array region size differs from the model's";
    return;
  }
  ExtTracker own = make_tracker(p);
  own.group = 0;
  for (unsigned unit = 0; unit < p.positions; ++unit) {
    const FillWrite w = fill_write(p, unit, 0, kNumSiso);
    BankLocation theirs;
    if (db) {
      theirs = db_bank_location(unit / 2, p.geometry, kNumSiso);
      theirs.half = unit % 2;
    } else {
      theirs = bank_location(unit, p.geometry, kNumSiso);
    }
    const FillWrite mine = fill_write(p, unit, 0);
    if (w.bank != theirs.bank || w.word != theirs.word || w.half != theirs.half ||
        tracker_position(own, mine.half, mine.bank, mine.word) != static_cast<int>(unit)) {
      p.setup = "position " + std::to_string(unit) + " layout differs from the model's or has no inverse";
      return;
    }
  }
}

// A stop case must stop early, after more than one iteration, to show its rule, and a stop
// held back by it_min must hold earlier
void check_stop_rule(Prepared& p) {
  const Case& c = p.c;
  if (!c.stop_early || !p.setup.empty()) return;
  if (c.it_min == 0 && (p.expected.iterations < 2 || p.expected.iterations >= c.it_max)) {
    p.setup = "the model stops after " + std::to_string(p.expected.iterations) + " of " +
              std::to_string(c.it_max) + " iterations, so the stop rule is not shown";
  }
  if (c.it_min > 0 &&
      (p.expected.iterations != c.it_min || model_decode(p, c.stop, 0, c.it_max, false).iterations >= c.it_min)) {
    p.setup = "the stop rule does not hold before it_min";
  }
}

// Duo-binary block: stimulus and expected values from the model, lanes, layout and ARP
// seeds from their definitions, each checked against the model's own helpers
void prepare_duobinary(Prepared& p) {
  const Case& c = p.c;
  const unsigned n = c.k;
  ArpParams params;
  if (c.arp_given) {
    params.n = n;
    params.p0 = c.arp_p[0];
    params.p1 = c.arp_p[1];
    params.p2 = c.arp_p[2];
    params.p3 = c.arp_p[3];
  } else {
    params = draw_arp(n, c.seed);
  }
  p.job.code = kCodeDuoBinary;
  p.job.k = n;
  p.job.f1 = params.p0;
  p.job.f2 = params.p1;
  p.job.p2 = params.p2;
  p.job.p3 = params.p3;
  p.job.y_pattern = c.y_pattern;
  p.job.y_period = c.y_period;
  p.job.w_pattern = c.w_pattern;
  p.job.w_period = c.w_period;
  p.job.e = db_coded_length(n, puncturing(p.job));
  p.job.algo = c.algo;
  p.job.scale = c.scale;
  p.job.stop = c.stop;
  p.job.crc = c.crc;
  p.job.it_min = c.it_min;
  p.job.it_max = c.it_max;
  p.positions = 2 * n;
  p.out_bytes = n / 4;
  if (!arp_valid(params) || !arp_is_permutation(params)) {
    p.setup = "N and the ARP parameters break rules 14 to 16";
    return;
  }

  // Stimulus
  Tables tables;
  ImageOptions options;
  options.seed = c.seed;
  options.crc_attach = c.crc_attach;
  options.noiseless = c.noiseless;
  options.ebn0_db = c.ebn0_db;
  const JobImages images = make_job_images(p.job, tables, options);
  if (c.saturated) {
    Rng rng(c.seed);
    p.db_input.n = n;
    for (auto* stream : {&p.db_input.a, &p.db_input.b, &p.db_input.y1, &p.db_input.w1, &p.db_input.y2,
                         &p.db_input.w2}) {
      stream->resize(n);
      for (auto& v : *stream) v = rng.below(2) ? kChannelMax : -kChannelMax;
    }
  } else {
    const std::vector<int8_t> llrs(images.in.begin(), images.in.end());
    p.db_input = db_rate_recover(n, puncturing(p.job), llrs);
  }

  // Expected results, and one half-iteration past the last as for the LTE code
  p.db_config.arp = params;
  p.db_config.num_siso = kNumSiso;
  p.db_config.algo = c.algo;
  p.db_config.scale = c.scale;
  p.db_config.it_min = c.it_min;
  p.db_config.it_max = c.it_max;
  p.db_config.stop = c.stop;
  p.db_config.crc = c.crc;
  p.db_config.crc_poly = c.crc == kCrcPoly1 ? tables.crc_poly1 : c.crc == kCrcPoly2 ? tables.crc_poly2 : 0;
  p.db_config.keep_extrinsics = true;
  p.crc_poly = p.db_config.crc_poly;
  p.expected = db_decode_fixed(p.db_config, p.db_input);
  p.expected_ext = bank_values(p, p.expected.extrinsics);
  p.reference_ext = bank_values(p, model_decode(p, kStopNone, 0, p.expected.iterations + 1, true).extrinsics);

  // Lanes, group, region and seeds
  p.geometry = couple_geometry(n);
  const LaneGeometry model = db_lane_geometry(n, kNumSiso);
  if (p.geometry.p != model.p || p.geometry.m != model.m || p.geometry.windows != model.windows ||
      p.geometry.last_window_steps != model.last_window_steps) {
    p.setup = "lane geometry differs from the model's";
    return;
  }
  p.grouping = groups::grouping(p.geometry, true, n, kNumSiso);
  p.words = p.grouping.words;
  check_layout(p);
  p.arp = arp_seed(params, p.geometry);
  if (!arp_seed_walks(params, p.geometry, p.arp)) p.setup = "ARP seed does not walk the model's permutation";
  check_stop_rule(p);
}

Prepared prepare(const Case& c) {
  Prepared p;
  p.c = c;
  p.slot = static_cast<unsigned>(c.seed % kJobSlots);
  p.out_addr = 0x4000 + 64 * (c.seed % 16);
  if (duobinary(c)) {
    prepare_duobinary(p);
    return p;
  }

  p.job.k = c.k;
  p.job.filler = c.filler;
  p.job.e = c.e != 0 ? c.e : 3 * (c.k + 4);
  pick_qpp(c.k, c.seed, p.job.f1, p.job.f2);
  p.job.algo = c.algo;
  p.job.scale = c.scale;
  p.job.stop = c.stop;
  p.job.crc = c.crc;
  p.job.it_min = c.it_min;
  p.job.it_max = c.it_max;
  Tables tables;

  ImageOptions options;
  options.seed = c.seed;
  options.crc_attach = c.crc_attach;
  options.noiseless = c.noiseless;
  options.ebn0_db = c.ebn0_db;
  const JobImages images = make_job_images(p.job, tables, options);
  if (c.saturated) {
    // Random full-scale values everywhere push every metric spread to its bound
    Rng rng(c.seed);
    p.input.k = c.k;
    for (auto* stream : {&p.input.sys, &p.input.par1, &p.input.par2}) {
      stream->resize(c.k);
      for (auto& v : *stream) v = rng.below(2) ? kChannelMax : -kChannelMax;
    }
    for (int t = 0; t < kTailSteps; ++t) {
      p.input.tail.sys1[t] = rng.below(2) ? kChannelMax : -kChannelMax;
      p.input.tail.par1[t] = rng.below(2) ? kChannelMax : -kChannelMax;
      p.input.tail.sys2[t] = rng.below(2) ? kChannelMax : -kChannelMax;
      p.input.tail.par2[t] = rng.below(2) ? kChannelMax : -kChannelMax;
    }
  } else {
    const std::vector<int8_t> llrs(images.in.begin(), images.in.end());
    p.input = rate_recover(p.job, llrs, {}, tables).input;
  }

  p.config.k = c.k;
  p.config.f1 = p.job.f1;
  p.config.f2 = p.job.f2;
  p.config.num_siso = kNumSiso;
  p.config.algo = c.algo;
  p.config.scale = c.scale;
  p.config.it_min = c.it_min;
  p.config.it_max = c.it_max;
  p.config.stop = c.stop;
  p.config.crc = c.crc;
  p.config.crc_poly = c.crc == kCrcPoly1 ? tables.crc_poly1 : c.crc == kCrcPoly2 ? tables.crc_poly2 : 0;
  p.config.keep_extrinsics = true;
  p.crc_poly = p.config.crc_poly;
  p.positions = c.k;
  p.out_bytes = c.k / 8;
  p.expected = decode_fixed(p.config, p.input);

  // The decoder may start the next half-iteration before its stop decision, so we
  // also keep the extrinsics of one half-iteration past the last
  p.expected_ext = bank_values(p, p.expected.extrinsics);
  p.reference_ext = bank_values(p, model_decode(p, kStopNone, 0, p.expected.iterations + 1, true).extrinsics);

  p.geometry = lane_geometry(c.k, kNumSiso);
  p.seed = qpp_seed(c.k, p.job.f1, p.job.f2, p.geometry);
  p.grouping = groups::grouping(p.geometry, false, c.k, kNumSiso);
  p.words = p.grouping.words;
  check_layout(p);
  check_stop_rule(p);
  return p;
}

using Expect = std::function<void(bool, const std::string&)>;

struct OutRequest {
  uint64_t addr;
  unsigned beats;
  unsigned received;
};

struct OutResponse {
  uint64_t due;
  unsigned resp;
  uint64_t addr;
};

// Bench state of one block of a packed case
struct Flight {
  const PackBlock* spec = nullptr;
  Prepared p;
  ExtTracker t;
  bool allocated = false;
  bool ready = false;
  bool offered = false;
  bool committed = false;
  bool released = false;
  unsigned fill_step = 0;
  bool tail_done = false;
  uint64_t offer_cycle = 0;
  uint64_t commit_cycle = 0;
  uint64_t result_cycle = 0;
  uint64_t release_cycle = 0;
  unsigned release_words = 0;
  unsigned results = 0;
  unsigned iterations = 0;
  bool aborted = false;
  bool crc_checked = false;
  bool crc_pass = false;
  bool dma_error = false;
  unsigned dma_reason = 0;
  unsigned requests = 0;
  unsigned responses = 0;
  unsigned responses_at_result = 0;
  bool abort_raised = false;
  uint64_t abort_cycle = 0;
  unsigned writes_at_abort = 0;

  bool takes_group() const { return !spec->skip && !spec->abort_early; }
};

// Where a packed case stops early, unchecked, for a reset
struct StopPoint {
  unsigned block = 0;
  unsigned delay = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(new Vmct_decoder_tb_top(context)), rng_(77) {
    clear_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < 5; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  int passed = 0;
  int failed = 0;
  std::vector<std::string> half_lengths;
  std::vector<std::string> abort_gaps;
  std::vector<std::string> pair_gaps;
  std::vector<std::string> pack_lines;

  void run(const Case& c);
  void run_abort(const AbortCase& a);
  void run_reset(const ResetCase& r);
  void run_pack(const PackCase& pc);
  void run_pack_reset(const PackResetCase& r);

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vmct_decoder_tb_top> top_;
  Rng rng_;
  int assertions_ = 0;  // assertion failures before the case
  unsigned pack_cases_ = 0;

  // Assertion failures since the last call, which fail the case that saw them
  std::string new_assertions() {
    const int count = context_->errorCount() - assertions_;
    assertions_ = context_->errorCount();
    return count == 0 ? "" : std::to_string(count) + " assertion failures";
  }

  // Output client state
  std::deque<OutRequest> requests_;
  std::deque<OutResponse> responses_;
  std::deque<std::pair<std::vector<uint8_t>, std::pair<uint32_t, bool>>> beats_;
  std::map<uint64_t, uint8_t> memory_;
  unsigned responses_sent_ = 0;
  unsigned protocol_errors_ = 0;
  std::string first_protocol_error_;
  uint64_t busy_cycles_ = 0;
  bool trace_ = std::getenv("DEC_TRACE") != nullptr;
  bool stuck_ = false;

  // A packed case answers each output buffer with its own block's response
  std::function<unsigned(uint64_t)> response_of_;
  std::function<void(uint64_t)> on_request_;
  std::function<void(uint64_t)> on_response_;

  void clear_inputs() {
    top_->alloc_valid = 0;
    top_->alloc_words = 0;
    top_->fill_en = 0;
    top_->tail_en = 0;
    top_->cfg_valid = 0;
    top_->cfg_pending = 0;
    top_->out_req_ready = 0;
    top_->out_ready = 0;
    top_->out_rsp_valid = 0;
    top_->out_rsp_resp = 0;
    top_->fence_mask = 0;
    top_->abort_bits = 0;
  }

  void clear_output() {
    memory_.clear();
    requests_.clear();
    responses_.clear();
    beats_.clear();
    responses_sent_ = 0;
    protocol_errors_ = 0;
    busy_cycles_ = 0;
  }

  // Reset pulse of three cycles with every bench input idle
  void reset_design() {
    clear_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    tick();
    trackers.clear();
    stuck_ = false;
  }

  void protocol_error(const std::string& text) {
    if (protocol_errors_++ == 0) first_protocol_error_ = text + " at cycle " + std::to_string(cycle);
  }

  // Drive the output client, then one clock edge
  void serve_output(unsigned resp) {
    top_->out_req_ready = rng_.below(4) != 0;
    top_->out_ready = rng_.below(3) != 0;
    top_->out_rsp_valid = 0;
    if (!responses_.empty() && responses_.front().due <= cycle) {
      top_->out_rsp_valid = 1;
      top_->out_rsp_resp = responses_.front().resp;
    }
  }

  void sample_output() {
    if (top_->out_rsp_valid) {
      if (on_response_) on_response_(responses_.front().addr);
      responses_.pop_front();
      ++responses_sent_;
      if (trace_) std::printf("trace cycle %llu response %u\n", static_cast<unsigned long long>(cycle), responses_sent_);
    }
    if (top_->out_req_valid && top_->out_req_ready) {
      const uint64_t addr = top_->out_req_addr;
      const unsigned beats = top_->out_req_beats;
      if (addr % kBusBytes != 0 || beats == 0) protocol_error("output request misaligned or empty");
      requests_.push_back({addr, beats, 0});
      if (on_request_) on_request_(addr);
      if (trace_) std::printf("trace cycle %llu request 0x%llx beats %u\n", static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(addr), beats);
    }
    if (top_->out_valid && top_->out_ready) {
      std::vector<uint8_t> data(kBusBytes);
      for (unsigned i = 0; i < kBusBytes; ++i) {
        data[i] = static_cast<uint8_t>(top_->out_data[i / 4] >> (8 * (i % 4)));
      }
      beats_.push_back({data, {static_cast<uint32_t>(top_->out_strb), top_->out_last != 0}});
    }
  }

  void match_beats(unsigned resp) {
    while (!beats_.empty()) {
      OutRequest* request = nullptr;
      for (auto& r : requests_) {
        if (r.received < r.beats) {
          request = &r;
          break;
        }
      }
      if (request == nullptr) return;
      const auto& beat = beats_.front();
      const uint64_t base = request->addr + uint64_t{request->received} * kBusBytes;
      for (unsigned i = 0; i < kBusBytes; ++i) {
        if ((beat.second.first >> i) & 1u) memory_[base + i] = beat.first[i];
      }
      const bool last = ++request->received == request->beats;
      if (beat.second.second != last) protocol_error("output last flag does not match beats");
      if (last) {
        const uint64_t previous = responses_.empty() ? cycle : responses_.back().due;
        const unsigned answer = response_of_ ? response_of_(request->addr) : resp;
        responses_.push_back({std::max(previous, cycle) + 1 + rng_.below(24), answer, request->addr});
      }
      beats_.pop_front();
    }
    while (!requests_.empty() && requests_.front().received == requests_.front().beats) {
      requests_.pop_front();
    }
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    ++cycle;
  }

  // Settle inputs, sample the handshakes of this cycle, then clock
  void step(unsigned resp) {
    top_->clk = 0;
    top_->eval();
    sample_output();
    if (top_->perf_busy) ++busy_cycles_;
    top_->clk = 1;
    top_->eval();
    ++cycle;
    match_beats(resp);
    serve_output(resp);
  }

  bool load(Prepared& p);
  void drive_fill(const FillWrite& w, unsigned base);
  void drive_tails(const Prepared& p);
  void drive_cfg(const Prepared& p);
  void check_output(const Prepared& p, const Expect& expect);
  void check_extrinsics(const Prepared& p, const ExtTracker& t, const Expect& expect);
  void check_partial_extrinsics(const Prepared& p, const ExtTracker& t, const Expect& expect);
  std::string play_pack(const PackCase& pc, unsigned slot_base, const StopPoint* stop, std::string* summary);
  void check_placement(const std::vector<std::unique_ptr<Flight>>& flights,
                       const std::vector<std::pair<uint64_t, uint32_t>>& masks, const PackCase& pc,
                       const Expect& expect, std::string* summary);

  bool fail(const Case& c, const std::string& what) {
    ++failed;
    std::printf("FAIL %s: %s\n", c.name.c_str(), what.c_str());
    return false;
  }
};

void Bench::drive_fill(const FillWrite& w, unsigned base) {
  uint32_t half = 0, bank = 0, data = 0;
  uint64_t addr = 0;
  for (unsigned s = 0; s < 3; ++s) {
    half |= w.half << s;
    bank |= w.bank << (4 * s);
    addr |= uint64_t{base + w.word} << ((kCbAddrW + 1) * s);
    data |= (w.data[s] & 0x3F) << (6 * s);
  }
  top_->fill_en = 7;
  top_->fill_half = half;
  top_->fill_bank = bank;
  top_->fill_addr = addr;
  top_->fill_data = data;
}

void Bench::drive_tails(const Prepared& p) {
  auto pack_tail = [](const int values[kTailSteps]) {
    uint32_t word = 0;
    for (int t = 0; t < kTailSteps; ++t) word |= (values[t] & 0x3F) << (6 * t);
    return word;
  };
  top_->tail_en = 1;
  top_->tail_slot = p.slot;
  top_->tail_sys1 = pack_tail(p.input.tail.sys1);
  top_->tail_par1 = pack_tail(p.input.tail.par1);
  top_->tail_sys2 = pack_tail(p.input.tail.sys2);
  top_->tail_par2 = pack_tail(p.input.tail.par2);
}

bool Bench::load(Prepared& p) {
  if (stuck_) {
    fail(p.c, "not run, an earlier case left a handshake pending");
    return false;
  }
  if (p.words > pool_words() || p.words >= (1u << kCbAddrW)) {
    fail(p.c, "region of " + std::to_string(p.words) + " words does not fit the code block pool");
    return false;
  }

  // Allocate a region
  const uint64_t start = cycle;
  top_->alloc_valid = 1;
  top_->alloc_words = p.words;
  top_->cfg_pending = 1;
  while (true) {
    top_->clk = 0;
    top_->eval();
    const bool granted = top_->alloc_ready;
    p.base = top_->alloc_base;
    tick();
    if (granted) break;
    if (cycle - start > 1000) {
      // Valid must not drop before its transfer, so every later case is skipped
      fail(p.c, "allocation of " + std::to_string(p.words) + " words never granted");
      stuck_ = true;
      return false;
    }
  }
  top_->alloc_valid = 0;

  // One write per stream and cycle, in every group of the region
  for (unsigned unit = 0; unit < p.positions; ++unit) {
    for (unsigned copy = 0; copy < fill_copies(p); ++copy) {
      drive_fill(fill_write(p, unit, copy), p.base);
      tick();
    }
  }
  top_->fill_en = 0;

  // A duo-binary block has no tails
  if (!duobinary(p.c)) {
    drive_tails(p);
    tick();
    top_->tail_en = 0;
  }
  return true;
}

// Block configuration with seeds computed from their definition
void Bench::drive_cfg(const Prepared& p) {
  uint64_t lane_q0 = 0, lane_c = 0;
  for (unsigned b = 0; b < 16; ++b) {
    lane_q0 |= uint64_t{p.seed.lane_q0[b]} << (4 * b);
    lane_c |= uint64_t{p.seed.lane_c[b]} << (4 * b);
  }
  uint64_t arp_lane_q0 = 0, arp_increment_r = 0;
  uint32_t arp_increment_q = 0;
  for (unsigned b = 0; b < 16; ++b) arp_lane_q0 |= uint64_t{p.arp.lane_q0[b]} << (4 * b);
  for (unsigned c = 0; c < 4; ++c) {
    arp_increment_q |= p.arp.increment_q[c] << (4 * c);
    arp_increment_r |= uint64_t{p.arp.increment_r[c]} << (12 * c);
  }
  top_->cfg_code = duobinary(p.c) ? 1 : 0;
  top_->cfg_arp_lane_q0 = arp_lane_q0;
  top_->cfg_arp_increment_q = arp_increment_q;
  top_->cfg_arp_increment_r = arp_increment_r;
  top_->cfg_skip = p.skip ? 1 : 0;
  top_->cfg_slot = p.slot;
  top_->cfg_k = p.c.k;
  top_->cfg_p = p.geometry.p;
  top_->cfg_group_log = p.grouping.log;
  top_->cfg_m = p.geometry.m;
  top_->cfg_windows = p.geometry.windows;
  // One couple is one radix-4 step
  top_->cfg_last_window_r4 = duobinary(p.c) ? p.geometry.last_window_steps : p.geometry.last_window_steps / 2;
  top_->cfg_f1 = p.job.f1;
  top_->cfg_f2 = p.job.f2;
  top_->cfg_lane_q0 = lane_q0;
  top_->cfg_lane_c = lane_c;
  top_->cfg_delta_q0 = p.seed.delta_q0;
  top_->cfg_delta_r0 = p.seed.delta_r0;
  top_->cfg_second_q = p.seed.second_q;
  top_->cfg_second_r = p.seed.second_r;
  top_->cfg_algo = p.c.algo;
  top_->cfg_scale = p.c.scale;
  top_->cfg_it_min = p.c.it_min;
  top_->cfg_it_max = p.c.it_max;
  top_->cfg_stop = p.c.stop;
  top_->cfg_crc = p.c.crc;
  top_->cfg_crc_poly = p.crc_poly;
  top_->cfg_cb_base = p.base;
  top_->cfg_out_addr = p.out_addr;
}

// Output bytes of a block that completed, and the iteration they match if they differ
void Bench::check_output(const Prepared& p, const Expect& expect) {
  const unsigned bytes = p.out_bytes;
  unsigned byte_errors = 0;
  std::string first_byte;
  for (unsigned i = 0; i < bytes; ++i) {
    const auto found = memory_.find(p.out_addr + i);
    const int seen = found == memory_.end() ? -1 : found->second;
    if (seen != p.expected.bytes[i]) {
      if (byte_errors++ == 0) {
        first_byte = "byte " + std::to_string(i) + " expected " + std::to_string(p.expected.bytes[i]) +
                     " seen " + std::to_string(seen);
      }
    }
  }
  if (p.c.dma_resp < 2) {
    expect(byte_errors == 0, std::to_string(byte_errors) + " output bytes differ, first " + first_byte);
  }
  if (byte_errors != 0 && bytes <= 256) {
    std::vector<uint8_t> seen(bytes, 0);
    for (unsigned i = 0; i < bytes; ++i) {
      const auto found = memory_.find(p.out_addr + i);
      if (found != memory_.end()) seen[i] = found->second;
    }
    for (unsigned j = 1; j <= 15; ++j) {
      if (model_decode(p, kStopNone, 0, j, false).bytes == seen) {
        expect(false, "output equals the model decisions after iteration " + std::to_string(j));
      }
    }
  }
}

// Extrinsics of every half-iteration of a block that ran to its end
void Bench::check_extrinsics(const Prepared& p, const ExtTracker& t, const Expect& expect) {
  const unsigned positions = p.positions;
  const unsigned halves = static_cast<unsigned>(p.expected_ext.size());
  expect(t.stray == 0, t.first_stray);
  unsigned incomplete = 0, differing = 0;
  for (unsigned h = 0; h < kMaxHalves; ++h) {
    const unsigned count = t.writes[h];
    if (h == halves) {
      unsigned wrong = 0;
      for (unsigned x = 0; x < positions; ++x) {
        if (t.count[x] > h && t.value[h][x] != p.reference_ext[h][x]) ++wrong;
      }
      expect(wrong == 0, std::to_string(wrong) + " extrinsics differ in the half-iteration after the last");
      continue;
    }
    if (h > halves) {
      expect(count == 0, "extrinsic writes in half-iteration " + std::to_string(h + 1) +
                             ", two past the last");
      continue;
    }
    if (h + 1 == halves && count == 0) continue;
    if (count != positions) {
      if (incomplete++ == 0) {
        expect(false, "half-iteration " + std::to_string(h + 1) + " wrote " + std::to_string(count) +
                          " of " + std::to_string(positions) + " positions");
      }
      continue;
    }
    unsigned mismatches = 0;
    std::string first;
    for (unsigned x = 0; x < positions; ++x) {
      if (t.value[h][x] != p.expected_ext[h][x]) {
        if (mismatches++ == 0) first = position_text(p, x, p.expected_ext[h][x], t.value[h][x]);
      }
    }
    if (mismatches != 0 && differing++ == 0) {
      expect(false, "half-iteration " + std::to_string(h + 1) + ": " + std::to_string(mismatches) +
                        " extrinsics differ, first " + first);
    }
  }
  if (incomplete > 1) expect(false, std::to_string(incomplete) + " half-iterations incomplete");
  if (differing > 1) expect(false, std::to_string(differing) + " half-iterations differ");
}

// Extrinsics of a block cut short: every value written matches its half-iteration
void Bench::check_partial_extrinsics(const Prepared& p, const ExtTracker& t, const Expect& expect) {
  expect(t.stray == 0, t.first_stray);
  const unsigned halves = static_cast<unsigned>(p.reference_ext.size());
  unsigned wrong = 0, beyond = 0;
  std::string first;
  for (unsigned h = 0; h < kMaxHalves; ++h) {
    for (unsigned x = 0; x < p.positions; ++x) {
      if (t.count[x] <= h) continue;
      if (h >= halves) {
        ++beyond;
      } else if (t.value[h][x] != p.reference_ext[h][x]) {
        if (wrong++ == 0) {
          first = "half-iteration " + std::to_string(h + 1) + " " +
                  position_text(p, x, p.reference_ext[h][x], t.value[h][x]);
        }
      }
    }
  }
  expect(wrong == 0, std::to_string(wrong) + " extrinsics of the aborted block differ, first " + first);
  expect(beyond == 0, std::to_string(beyond) + " extrinsic writes past the aborted block's last half-iteration");
}

void Bench::run(const Case& c) {
  Prepared p = prepare(c);
  if (!p.setup.empty()) {
    fail(c, p.setup);
    return;
  }
  if (!load(p)) return;
  new_assertions();
  const uint64_t start = cycle;
  drive_cfg(p);
  if (c.fence_after < 0) top_->fence_mask = c.fence_mask;

  ExtTracker tracker = make_tracker(p);
  tracker.region_live = true;
  trackers = {&tracker};
  orphans = 0;
  clear_output();

  // Offer, commit and run to the result
  top_->cfg_valid = 1;
  top_->cfg_pending = 0;
  serve_output(c.dma_resp);
  uint64_t commit_cycle = 0;
  bool committed = false, have_result = false, released = false;
  unsigned release_words = 0, responses_at_result = 0;
  unsigned iterations = 0, result_slot = 0;
  bool aborted = false, crc_checked = false, crc_pass = false, dma_error = false;
  unsigned dma_reason = 0;
  uint64_t result_cycle = 0;
  while (!(have_result && released && responses_.empty())) {
    if (cycle - start > kCaseCycleLimit) {
      const std::string assertions = new_assertions();
      fail(c, std::string("timeout, committed ") + (committed ? "yes" : "no") + ", result " +
                  (have_result ? "yes" : "no") + (assertions.empty() ? "" : ", " + assertions));
      trackers.clear();
      stuck_ = !committed;
      top_->cfg_valid = committed ? 0 : 1;
      return;
    }
    top_->clk = 0;
    top_->eval();
    if (top_->commit && top_->cfg_valid) {
      committed = true;
      commit_cycle = cycle;
    }
    if (top_->release_valid) {
      if (released) protocol_error("second release");
      released = true;
      release_words = top_->release_words;
      tracker.region_live = false;
    }
    if (top_->result_valid) {
      if (have_result) protocol_error("second result");
      have_result = true;
      result_cycle = cycle;
      if (trace_) std::printf("trace cycle %llu result\n", static_cast<unsigned long long>(cycle));
      iterations = top_->result_iterations;
      result_slot = top_->result_slot;
      aborted = top_->result_aborted;
      crc_checked = top_->result_crc_checked;
      crc_pass = top_->result_crc_pass;
      dma_error = top_->result_dma_error;
      dma_reason = top_->result_dma_reason;
    }
    const bool drop_valid = top_->commit && top_->cfg_valid;
    const bool result_now = top_->result_valid;
    step(c.dma_resp);

    // A response in the same cycle as the result counts as before it
    if (result_now) responses_at_result = responses_sent_;
    if (drop_valid) top_->cfg_valid = 0;
    if (committed && c.fence_after >= 0 && cycle - commit_cycle == static_cast<uint64_t>(c.fence_after)) {
      top_->fence_mask = c.fence_mask;
    }
  }
  for (int i = 0; i < 40; ++i) step(c.dma_resp);
  trackers.clear();
  top_->out_req_ready = 0;
  top_->out_ready = 0;

  // Results
  std::ostringstream problems;
  const Expect expect = [&](bool ok, const std::string& text) {
    if (!ok) problems << text << "; ";
  };
  const DecoderResult& expected = p.expected;
  const unsigned expected_responses = responses_sent_;
  expect(iterations == expected.iterations,
         "iterations expected " + std::to_string(expected.iterations) + " seen " + std::to_string(iterations));
  expect(crc_checked == expected.crc_checked, "crc_checked differs");
  expect(crc_pass == expected.crc_pass,
         std::string("crc_pass expected ") + (expected.crc_pass ? "1" : "0"));
  expect(result_slot == p.slot, "slot differs");
  expect(!aborted, "reported aborted without an abort");
  const bool error_expected = c.dma_resp >= 2;
  expect(dma_error == error_expected, std::string("dma_error expected ") + (error_expected ? "1" : "0"));
  if (error_expected) {
    const unsigned reason = kDmaChannelOutput + (c.dma_resp == 3 ? 128 : 0);
    expect(dma_reason == reason, "dma_reason expected " + std::to_string(reason) + " seen " +
                                     std::to_string(dma_reason));
  }
  expect(release_words == p.words, "release of " + std::to_string(release_words) + " words, expected " +
                                        std::to_string(p.words));
  expect(responses_at_result == expected_responses && expected_responses > 0,
         "result before the last output response");
  expect(protocol_errors_ == 0, first_protocol_error_);
  expect(orphans == 0, first_orphan);
  expect(tracker.reads_outside == 0, std::to_string(tracker.reads_outside) + " code block reads outside the block's group");
  const std::string assertions = new_assertions();
  expect(assertions.empty(), assertions);

  check_output(p, expect);
  unsigned outside = 0;
  for (const auto& entry : memory_) {
    if (entry.first < p.out_addr || entry.first >= p.out_addr + p.out_bytes) ++outside;
  }
  expect(outside == 0, std::to_string(outside) + " bytes written outside the output buffer");
  check_extrinsics(p, tracker, expect);

  // Fence acknowledge once idle
  if (c.fence_mask != 0) {
    expect((top_->fence_ack & c.fence_mask) == c.fence_mask, "fence_ack incomplete after the block");
  }
  top_->fence_mask = 0;
  for (int i = 0; i < 8; ++i) tick();

  // Half-iteration length from the completion of successive halves
  const unsigned halves = static_cast<unsigned>(expected.extrinsics.size());
  if (halves >= 4 && tracker.writes[2] == p.positions && tracker.writes[halves - 2] == p.positions) {
    const double span = static_cast<double>(tracker.done_cycle[halves - 2] - tracker.done_cycle[1]);
    const double per_half = span / (halves - 3);
    char text[200];
    std::snprintf(text, sizeof text,
                  "%s: %s, %.1f cycles per half-iteration, %llu busy cycles for %u halves, "
                  "commit to result %llu cycles",
                  c.name.c_str(), size_text(p).c_str(), per_half,
                  static_cast<unsigned long long>(busy_cycles_), halves,
                  static_cast<unsigned long long>(result_cycle - commit_cycle));
    half_lengths.push_back(text);
  }

  const std::string text = problems.str();
  if (text.empty()) {
    ++passed;
    std::printf("PASS %s (%s, %u iterations)\n", c.name.c_str(), size_text(p).c_str(),
                expected.iterations);
  } else {
    ++failed;
    std::printf("FAIL %s (%s %s algo=%u scale=%u stop=%u crc=%u it_min=%u it_max=%u seed=%llu): %s\n",
                c.name.c_str(), size_text(p).c_str(), code_text(p).c_str(), c.algo, c.scale, c.stop,
                c.crc, c.it_min, c.it_max, static_cast<unsigned long long>(c.seed), text.c_str());
  }
  std::fflush(stdout);
}

// A block aborted at a chosen point, then a different block that must decode exactly
void Bench::run_abort(const AbortCase& a) {
  Prepared first = prepare(a.first);
  Prepared next = prepare(a.next);
  next.slot = (first.slot + 1) % kJobSlots;
  next.out_addr = first.out_addr + 0x10000;
  const unsigned k = first.c.k;
  const unsigned positions = first.positions;

  // Stimulus that cannot show what the case is named after fails it
  std::string setup = !first.setup.empty() ? first.setup : next.setup;
  if (next.c.k == k || next.geometry.p == first.geometry.p || next.c.algo == first.c.algo ||
      next.crc_poly == first.crc_poly) {
    setup = "the next block shares K, P, algorithm or polynomial with the first";
  }
  if (a.stale_verdict && first.c.stop == kStopStability) {
    if (first.expected.iterations != 2 || first.c.it_max == 2) {
      setup = "the first block would not stop on its first compare";
    }
  } else if (a.stale_verdict && !(first.expected.iterations == 1 && first.expected.crc_pass)) {
    setup = "the first block would not stop on its first CRC";
  }
  if (a.stale_verdict && next.expected.iterations < 2) setup = "the next block stops after one iteration";
  if (a.point == AbortPoint::kHalfWrites && 2 * first.expected.iterations <= a.half) {
    setup = "the first block ends before the half-iteration of the abort";
  }
  if (!setup.empty()) {
    fail(a.first, setup);
    return;
  }
  if (!load(first) || !load(next)) return;
  new_assertions();

  ExtTracker first_tracker = make_tracker(first);
  ExtTracker next_tracker = make_tracker(next);
  first_tracker.region_live = true;
  next_tracker.region_live = true;
  trackers = {&first_tracker, &next_tracker};
  orphans = 0;
  clear_output();

  // A bit that is already set when the block is offered
  bool abort_raised = false;
  uint64_t abort_cycle = 0;
  if (a.point == AbortPoint::kBeforeCommit) {
    top_->abort_bits = 1u << first.slot;
    abort_raised = true;
    abort_cycle = cycle;
    for (int i = 0; i < 2; ++i) step(0);
  }

  drive_cfg(first);
  top_->cfg_valid = 1;
  top_->cfg_pending = 0;
  serve_output(0);

  struct Seen {
    unsigned slot, iterations;
    bool aborted, crc_checked, crc_pass, dma_error;
    uint64_t cycle;
    unsigned responses;
  };
  std::vector<Seen> results;
  std::vector<unsigned> releases;
  unsigned commits = 0;
  uint64_t commit_cycle[2] = {0, 0};
  bool request_seen = false;
  uint64_t trigger_cycle = 0, abort_due = 0;
  bool triggered = false;
  unsigned writes_at_abort = 0;
  const unsigned threshold = std::max(1u, positions * a.share_num / a.share_den);
  const uint64_t start = cycle;

  while (!(results.size() == 2 && releases.size() == 2 && responses_.empty())) {
    if (cycle - start > kCaseCycleLimit) {
      const std::string assertions = new_assertions();
      fail(a.first, a.name + ": timeout with " + std::to_string(commits) + " commits and " +
                        std::to_string(results.size()) + " results" +
                        (assertions.empty() ? "" : ", " + assertions));
      trackers.clear();
      stuck_ = commits < 2;
      top_->abort_bits = 0;
      return;
    }
    top_->clk = 0;
    top_->eval();
    const bool committing = top_->commit && top_->cfg_valid;
    if (top_->out_req_valid) request_seen = true;
    if (top_->release_valid) {
      (releases.empty() ? first_tracker : next_tracker).region_live = false;
      releases.push_back(top_->release_words);
    }
    if (top_->result_valid) {
      results.push_back({static_cast<unsigned>(top_->result_slot),
                         static_cast<unsigned>(top_->result_iterations), top_->result_aborted != 0,
                         top_->result_crc_checked != 0, top_->result_crc_pass != 0,
                         top_->result_dma_error != 0, cycle, 0});
    }
    if (committing && commits < 2) commit_cycle[commits++] = cycle;
    const bool result_now = top_->result_valid;
    step(0);
    if (result_now) results.back().responses = responses_sent_;

    // The next block is ready as soon as the first is committed
    if (committing && commits == 1) {
      drive_cfg(next);
    } else if (committing && commits == 2) {
      top_->cfg_valid = 0;
    }

    // Abort trigger, with the fence change ahead of it when the case has one
    if (!triggered && commits == 1) {
      if (a.point == AbortPoint::kCycles) {
        triggered = cycle - commit_cycle[0] >= a.delay;
      } else if (a.point == AbortPoint::kHalfWrites) {
        if (trigger_cycle == 0 && first_tracker.writes[a.half] >= threshold) trigger_cycle = cycle;
        triggered = trigger_cycle != 0 && cycle - trigger_cycle >= a.delay;
      }
    }
    if (!triggered && a.point == AbortPoint::kOutputRequest && request_seen) triggered = true;
    if (triggered && abort_due == 0 && !abort_raised) {
      abort_due = cycle + a.fence_lead;
      if (a.fence_mask != 0) top_->fence_mask = a.fence_mask;
    }
    if (!abort_raised && abort_due != 0 && cycle >= abort_due) {
      abort_raised = true;
      abort_cycle = cycle;
      const unsigned running = a.running_half >= 0 ? a.running_half
                               : a.point == AbortPoint::kHalfWrites ? a.half : 0;
      writes_at_abort = commits == 1 ? first_tracker.writes[running] : positions;
      top_->abort_bits = 1u << first.slot;
    }
  }
  for (int i = 0; i < 40; ++i) step(0);
  trackers.clear();
  top_->out_req_ready = 0;
  top_->out_ready = 0;

  std::ostringstream problems;
  const Expect expect = [&](bool ok, const std::string& text) {
    if (!ok) problems << text << "; ";
  };
  expect(abort_raised || a.point == AbortPoint::kNever, "the abort point was never reached");
  expect(protocol_errors_ == 0, first_protocol_error_);
  expect(orphans == 0, first_orphan);
  expect(first_tracker.reads_outside == 0 && next_tracker.reads_outside == 0,
         "code block reads outside a block's group");
  const std::string assertions = new_assertions();
  expect(assertions.empty(), assertions);
  expect(releases.size() == 2 && releases[0] == first.words && releases[1] == next.words,
         "releases not in commit order with the regions' word counts");

  // Results come with their slot, in any order
  const Seen* first_seen = nullptr;
  const Seen* next_seen = nullptr;
  for (const Seen& r : results) {
    if (r.slot == first.slot && first_seen == nullptr) first_seen = &r;
    else if (r.slot == next.slot && next_seen == nullptr) next_seen = &r;
  }
  expect(results.size() == 2 && first_seen != nullptr && next_seen != nullptr,
         "not one result with each block's slot");
  long long gap = -1;
  if (problems.str().empty()) {
    const Seen& r = *first_seen;
    if (a.aborted) {
      expect(r.aborted, "first block not reported aborted");
      expect(r.iterations == 0 && !r.crc_checked && !r.crc_pass && !r.dma_error,
             "aborted block reported with iterations or flags");
      unsigned written = 0;
      for (unsigned i = 0; i < first.out_bytes; ++i) written += memory_.count(first.out_addr + i);
      expect(written == 0, std::to_string(written) + " output bytes written for the aborted block");
      check_partial_extrinsics(first, first_tracker, expect);
      if (a.point == AbortPoint::kBeforeCommit) {
        expect(first_tracker.reads == 0 && first_tracker.last_write == 0, "a block committed aborted was decoded");
        expect(r.cycle - commit_cycle[0] <= 8, "a block committed aborted was not reported at once");
      } else {
        expect(writes_at_abort < positions, "the abort came after the half-iteration it was meant for");
      }

      // Idle array cycles from the abort point to the next block's first code block read
      const uint64_t active_end = std::max(first_tracker.last_read, first_tracker.last_write);
      const uint64_t abort_point = std::max({abort_cycle, commit_cycle[0], active_end});
      gap = static_cast<long long>(next_tracker.first_read) - static_cast<long long>(abort_point) - 1;
      expect(next_tracker.reads > 0 && gap >= 0 && gap <= 64,
             "idle array cycles after the abort " + std::to_string(gap) + ", budget 64");
    } else {
      expect(!r.aborted, "a retiring block was reported aborted");
      expect(r.iterations == first.expected.iterations, "first block iterations expected " +
                                                            std::to_string(first.expected.iterations) +
                                                            " seen " + std::to_string(r.iterations));
      expect(r.crc_checked == first.expected.crc_checked && r.crc_pass == first.expected.crc_pass,
             "first block CRC flags differ");
      expect(r.responses >= 1, "first block reported before its output response");
      check_output(first, expect);
      check_extrinsics(first, first_tracker, expect);
    }

    const Seen& n = *next_seen;
    expect(!n.aborted, "next block reported aborted");
    expect(n.iterations == next.expected.iterations, "next block iterations expected " +
                                                         std::to_string(next.expected.iterations) +
                                                         " seen " + std::to_string(n.iterations));
    expect(n.crc_checked == next.expected.crc_checked && n.crc_pass == next.expected.crc_pass,
           "next block CRC flags differ");
    expect(!n.dma_error, "next block reported an output error");
    expect(n.responses == responses_sent_, "next block reported before its output response");
    check_output(next, expect);
    check_extrinsics(next, next_tracker, expect);

    unsigned outside = 0;
    for (const auto& entry : memory_) {
      const bool in_next = entry.first >= next.out_addr && entry.first < next.out_addr + next.out_bytes;
      const bool in_first =
          !a.aborted && entry.first >= first.out_addr && entry.first < first.out_addr + first.out_bytes;
      if (!in_next && !in_first) ++outside;
    }
    expect(outside == 0, std::to_string(outside) + " bytes written outside the output buffers");
  }
  if (a.fence_mask != 0) {
    expect((top_->fence_ack & a.fence_mask) == a.fence_mask, "fence_ack incomplete after the next block");
  }
  top_->fence_mask = 0;
  top_->abort_bits = 0;
  for (int i = 0; i < 8; ++i) tick();

  const std::string text = problems.str();
  char figures[200];
  std::snprintf(figures, sizeof figures, "first %s, next %s with %u iterations", size_text(first).c_str(),
                size_text(next).c_str(), next.expected.iterations);
  if (text.empty()) {
    ++passed;
    std::printf("PASS %s (%s)\n", a.name.c_str(), figures);
    if (gap >= 0) {
      abort_gaps.push_back(a.name + ": " + std::to_string(gap) + " idle array cycles from the abort point");
    }
    if (a.point == AbortPoint::kNever && next_tracker.reads > 0) {
      const uint64_t first_end = first_tracker.last_access();
      pair_gaps.push_back(a.name + ": " +
                          std::to_string(static_cast<long long>(next_tracker.first_read) -
                                         static_cast<long long>(first_end) - 1) +
                          " array cycles from the first block's last access to the next block's first read");
    }
  } else {
    ++failed;
    std::printf("FAIL %s (%s, seeds %llu and %llu): %s\n", a.name.c_str(), figures,
                static_cast<unsigned long long>(first.c.seed),
                static_cast<unsigned long long>(next.c.seed), text.c_str());
  }
  std::fflush(stdout);
}

void Bench::run_reset(const ResetCase& r) {
  std::ostringstream problems;
  unsigned failing = 0;
  int first_failing = -1;
  for (unsigned delay = r.from; delay < r.from + r.span && !stuck_; ++delay) {
    Prepared first = prepare(r.first);
    Prepared next = prepare(r.next);
    next.slot = (first.slot + 1) % kJobSlots;
    if (!first.setup.empty() || !next.setup.empty()) {
      fail(r.first, !first.setup.empty() ? first.setup : next.setup);
      return;
    }
    if (!load(first)) return;

    // First block, reset in mid-decode
    ExtTracker first_tracker = make_tracker(first);
    first_tracker.region_live = true;
    trackers = {&first_tracker};
    clear_output();
    drive_cfg(first);
    top_->cfg_valid = 1;
    top_->cfg_pending = 0;
    serve_output(0);
    uint64_t commit_cycle = 0;
    bool committed = false;
    const uint64_t start = cycle;
    while (!committed || cycle - commit_cycle < delay) {
      if (cycle - start > kCaseCycleLimit) {
        stuck_ = true;
        trackers.clear();
        fail(r.first, "first block never committed");
        return;
      }
      top_->clk = 0;
      top_->eval();
      const bool commit_now = top_->commit && top_->cfg_valid;
      if (commit_now) {
        committed = true;
        commit_cycle = cycle;
      }
      step(0);
      if (commit_now) top_->cfg_valid = 0;
    }
    reset_design();

    // Next block from a clean bench
    if (!load(next)) return;
    ExtTracker tracker = make_tracker(next);
    tracker.region_live = true;
    trackers = {&tracker};
    orphans = 0;
    clear_output();
    drive_cfg(next);
    top_->cfg_valid = 1;
    serve_output(0);
    bool have_result = false, released = false;
    unsigned iterations = 0, release_words = 0;
    bool aborted = false, crc_checked = false, crc_pass = false;
    const uint64_t next_start = cycle;
    bool timed_out = false;
    while (!(have_result && released && responses_.empty())) {
      if (cycle - next_start > kCaseCycleLimit) {
        timed_out = true;
        break;
      }
      top_->clk = 0;
      top_->eval();
      const bool commit_now = top_->commit && top_->cfg_valid;
      if (top_->release_valid) {
        released = true;
        release_words = top_->release_words;
        tracker.region_live = false;
      }
      if (top_->result_valid) {
        have_result = true;
        iterations = top_->result_iterations;
        aborted = top_->result_aborted;
        crc_checked = top_->result_crc_checked;
        crc_pass = top_->result_crc_pass;
      }
      step(0);
      if (commit_now) top_->cfg_valid = 0;
    }
    for (int i = 0; i < 40 && !timed_out; ++i) step(0);
    trackers.clear();
    top_->out_req_ready = 0;
    top_->out_ready = 0;

    std::ostringstream found;
    const Expect expect = [&](bool ok, const std::string& text) {
      if (!ok) found << text << "; ";
    };
    if (timed_out) {
      expect(false, "no result");
      stuck_ = true;
    } else {
      expect(!aborted, "reported aborted");
      expect(iterations == next.expected.iterations, "iterations expected " +
                                                         std::to_string(next.expected.iterations) +
                                                         " seen " + std::to_string(iterations));
      expect(crc_checked == next.expected.crc_checked && crc_pass == next.expected.crc_pass,
             "CRC flags differ");
      expect(release_words == next.words, "release of " + std::to_string(release_words) + " words");
      expect(protocol_errors_ == 0, first_protocol_error_);
      expect(orphans == 0, first_orphan);
      check_output(next, expect);
      check_extrinsics(next, tracker, expect);
    }
    for (int i = 0; i < 8; ++i) tick();
    if (!found.str().empty()) {
      if (failing++ == 0) {
        first_failing = static_cast<int>(delay);
        problems << found.str();
      }
    }
  }

  char figures[200];
  std::snprintf(figures, sizeof figures, "first K=%u, next K=%u, reset %u to %u cycles after commit",
                r.first.k, r.next.k, r.from, r.from + r.span - 1);
  if (failing == 0 && !stuck_) {
    ++passed;
    std::printf("PASS %s (%s)\n", r.name.c_str(), figures);
  } else {
    ++failed;
    std::printf("FAIL %s (%s): %u delays fail, first at %d cycles: %s\n", r.name.c_str(), figures, failing,
                first_failing, problems.str().c_str());
  }
  std::fflush(stdout);
}

// Plays a packed case the way the context unit and rate recovery would: each block is given
// its region and filled into every group of it, blocks are offered in order, and results and
// releases are taken as they come. Returns the problems found, empty when the case passed.
std::string Bench::play_pack(const PackCase& pc, unsigned slot_base, const StopPoint* stop,
                             std::string* summary) {
  const unsigned n = static_cast<unsigned>(pc.blocks.size());
  if (n == 0 || n > kJobSlots) return "a packed case needs 1 to 8 blocks";
  std::vector<std::unique_ptr<Flight>> flights;
  for (unsigned i = 0; i < n; ++i) {
    auto f = std::make_unique<Flight>();
    f->spec = &pc.blocks[i];
    f->p = prepare(pc.blocks[i].c);
    if (!f->p.setup.empty()) return "block " + std::to_string(i) + ": " + f->p.setup;
    if (f->p.words > pool_words()) return "block " + std::to_string(i) + " does not fit the code block pool";
    f->p.skip = f->spec->skip;
    f->p.slot = (slot_base + i) % kJobSlots;
    f->p.out_addr = 0x100000ull * (i + 1) + 64 * (pc.blocks[i].c.seed % 16);
    f->t = make_tracker(f->p);
    f->tail_done = duobinary(f->p.c) || f->spec->skip;
    if (f->spec->abort_half >= 0 && 2 * f->p.expected.iterations <= static_cast<unsigned>(f->spec->abort_half)) {
      return "block " + std::to_string(i) + " ends before the half-iteration of its abort";
    }
    flights.push_back(std::move(f));
  }
  for (const FenceStep& s : pc.fences) {
    if (s.mask == kAllEngines) return "a fence step leaves no engine unfenced";
  }

  // Blocks that fit the pool together are loaded before the first offer
  unsigned preload = 0, held_words = 0;
  while (preload < n && held_words + flights[preload]->p.words <= pool_words()) {
    held_words += flights[preload++]->p.words;
  }
  if (pc.preload != 0) preload = std::min(preload, pc.preload);

  if (stuck_) reset_design();
  new_assertions();
  clear_output();
  trackers.clear();
  for (auto& f : flights) trackers.push_back(&f->t);
  orphans = 0;
  engine_starts.clear();
  engine_log = true;
  auto owner_of = [&](uint64_t addr) -> Flight* {
    for (auto& f : flights) {
      if (addr >= f->p.out_addr && addr < f->p.out_addr + f->p.out_bytes) return f.get();
    }
    return nullptr;
  };
  response_of_ = [&](uint64_t addr) -> unsigned {
    const Flight* f = owner_of(addr);
    return f == nullptr ? 0 : f->p.c.dma_resp;
  };
  on_request_ = [&](uint64_t addr) {
    if (Flight* f = owner_of(addr)) ++f->requests;
  };
  on_response_ = [&](uint64_t addr) {
    if (Flight* f = owner_of(addr)) ++f->responses;
  };
  auto finish = [&]() {
    engine_log = false;
    response_of_ = nullptr;
    on_request_ = nullptr;
    on_response_ = nullptr;
  };

  // Fence state: the mask from each cycle on, and per engine the cycle after its acknowledge
  // first showed while its fence held
  const uint64_t start = cycle;
  uint32_t mask = 0;
  std::vector<std::pair<uint64_t, uint32_t>> masks = {{start, 0}};
  std::vector<uint64_t> fired(pc.fences.size(), 0);
  std::vector<std::vector<uint64_t>> held_ack(pc.fences.size(), std::vector<uint64_t>(kNumSiso, 0));
  unsigned next_fence = 0;
  uint64_t fence_trigger = 0;
  std::vector<uint64_t> ack_since(kNumSiso, 0);

  // Counters of the decoder, sampled every cycle of the case
  std::vector<uint8_t> blocks_seen, drain_seen;
  unsigned decoded_pulses = 0;
  unsigned counter_errors = 0;
  std::string first_counter_error;
  auto counter_error = [&](const std::string& text) {
    if (counter_errors++ == 0) first_counter_error = text + " at cycle " + std::to_string(cycle);
  };
  unsigned late_work = 0;
  std::string first_late_work;
  size_t starts_seen = 0;
  uint32_t ack = 0;

  for (auto& f : flights) {
    if (f->spec->abort_early) {
      f->abort_raised = true;
      f->abort_cycle = cycle;
    }
  }

  unsigned loading = 0, offered = 0, ready_count = 0, releases = 0;
  uint64_t alloc_wait = 0;
  bool started = false, timed_out = false;
  std::ostringstream problems;
  const Expect expect = [&](bool ok, const std::string& text) {
    if (!ok) problems << text << "; ";
  };
  serve_output(0);

  while (true) {
    if (stop != nullptr && flights[stop->block]->committed &&
        cycle - flights[stop->block]->commit_cycle >= stop->delay) {
      finish();
      trackers.clear();
      return "";
    }
    bool done = loading == n && releases == n && responses_.empty();
    for (auto& f : flights) done = done && f->results > 0;
    if (done) break;
    if (cycle - start > kPackCycleLimit) {
      timed_out = true;
      break;
    }

    // Fence steps in order
    if (next_fence < pc.fences.size()) {
      const FenceStep& s = pc.fences[next_fence];
      if (fence_trigger == 0) {
        bool hit = false;
        if (s.trigger == Trigger::kStart) {
          hit = true;
        } else if (s.trigger == Trigger::kAfter) {
          hit = next_fence > 0;
        } else if (s.trigger == Trigger::kHalfWrites) {
          const Flight& f = *flights[s.block];
          hit = f.committed && f.t.writes[s.half] >= std::max(1u, f.p.positions * s.num / s.den);
        } else if (s.trigger == Trigger::kAcknowledged) {
          hit = (ack & s.acknowledged) == s.acknowledged;
        }
        if (hit) fence_trigger = cycle;
      }
      if (fence_trigger != 0 && cycle - fence_trigger >= s.delay) {
        mask = s.mask;
        top_->fence_mask = mask;
        masks.push_back({cycle, mask});
        fired[next_fence++] = cycle;
        fence_trigger = 0;
        if (next_fence < pc.fences.size() && pc.fences[next_fence].trigger == Trigger::kAfter) fence_trigger = cycle;
      }
    }

    // Rate recovery: allocation, fill and tails of one block at a time
    top_->alloc_valid = 0;
    top_->fill_en = 0;
    top_->tail_en = 0;
    Flight* loader = loading < n ? flights[loading].get() : nullptr;
    const unsigned fill_total = loader == nullptr || loader->spec->skip
                                    ? 0
                                    : loader->p.positions * fill_copies(loader->p);
    bool filling = false, tailing = false;
    if (loader != nullptr) {
      if (!loader->allocated) {
        top_->alloc_valid = 1;
        top_->alloc_words = loader->p.words;
      } else if (loader->fill_step < fill_total) {
        const unsigned copies = fill_copies(loader->p);
        drive_fill(fill_write(loader->p, loader->fill_step / copies, loader->fill_step % copies), loader->p.base);
        filling = true;
      } else if (!loader->tail_done) {
        drive_tails(loader->p);
        tailing = true;
      }
    }

    // Head shadow slot, pending jobs and abort bits. Offers also start when the pool holds
    // fewer regions than the sizes allow.
    alloc_wait = loader != nullptr && !loader->allocated ? alloc_wait + 1 : 0;
    started = started || ready_count >= preload || alloc_wait > 32;
    Flight* head = offered < n ? flights[offered].get() : nullptr;
    top_->cfg_valid = 0;
    if (started && head != nullptr && head->ready) {
      drive_cfg(head->p);
      top_->cfg_valid = 1;
      if (!head->offered) {
        head->offered = true;
        head->offer_cycle = cycle;
      }
    }
    bool pending = false;
    for (unsigned i = offered; i < n; ++i) pending = pending || !flights[i]->ready;
    top_->cfg_pending = pending;
    uint32_t bits = 0;
    for (auto& f : flights) {
      if (f->abort_raised) bits |= 1u << f->p.slot;
    }
    top_->abort_bits = bits;

    top_->clk = 0;
    top_->eval();

    // Handshakes of this cycle
    if (loader != nullptr) {
      if (top_->alloc_valid && top_->alloc_ready) {
        loader->allocated = true;
        loader->p.base = top_->alloc_base;
        loader->t.base = loader->p.base;
        loader->t.region_live = true;
      } else if (filling) {
        ++loader->fill_step;
      } else if (tailing) {
        loader->tail_done = true;
      }
      if (loader->allocated && loader->fill_step == fill_total && loader->tail_done) {
        loader->ready = true;
        ++loading;
        ++ready_count;
      }
    }
    if (top_->cfg_valid && top_->commit) {
      head->committed = true;
      head->commit_cycle = cycle;
      ++offered;
      if (trace_) std::printf("trace cycle %llu commit of block %u\n", static_cast<unsigned long long>(cycle), offered - 1);
    }
    Flight* reported = nullptr;
    if (top_->result_valid) {
      const unsigned slot = top_->result_slot;
      for (auto& f : flights) {
        if (f->committed && f->p.slot == slot) reported = f.get();
      }
      if (reported == nullptr) {
        protocol_error("result with slot " + std::to_string(slot) + ", which no committed block has");
      } else if (reported->results++ == 0) {
        reported->result_cycle = cycle;
        reported->iterations = top_->result_iterations;
        reported->aborted = top_->result_aborted;
        reported->crc_checked = top_->result_crc_checked;
        reported->crc_pass = top_->result_crc_pass;
        reported->dma_error = top_->result_dma_error;
        reported->dma_reason = top_->result_dma_reason;
      }
    }
    if (top_->release_valid) {
      if (releases < n) {
        Flight& f = *flights[releases++];
        f.released = true;
        f.release_cycle = cycle;
        f.release_words = top_->release_words;
        f.t.region_live = false;
      } else {
        protocol_error("release beyond the last block");
      }
    }
    blocks_seen.push_back(static_cast<uint8_t>(top_->perf_blocks));
    drain_seen.push_back(top_->perf_drain_wait);
    decoded_pulses += top_->perf_block;
    if (top_->perf_blocks > pack_segments(kNumSiso)) counter_error("perf_blocks above the segment count");
    if (top_->perf_engines > kNumSiso) counter_error("perf_engines above the engine count");
    if (top_->perf_drain_wait && top_->perf_idle_ready) counter_error("perf_drain_wait and perf_idle_ready together");
    if (top_->perf_drain_wait && !top_->cfg_valid) counter_error("perf_drain_wait with no block offered");
    ack = static_cast<uint32_t>(top_->fence_ack);
    for (unsigned e = 0; e < kNumSiso; ++e) {
      if (!((mask >> e) & 1u)) {
        ack_since[e] = 0;
      } else if (((ack >> e) & 1u) && ack_since[e] == 0) {
        ack_since[e] = cycle + 1;
      }
    }
    for (unsigned k = 0; k < next_fence; ++k) {
      for (unsigned e = 0; e < kNumSiso; ++e) {
        if (((pc.fences[k].held & ack) >> e) & 1u && held_ack[k][e] == 0) held_ack[k][e] = cycle;
      }
    }
    const bool result_now = reported != nullptr;
    step(0);

    // A response in the same cycle as the result counts as before it
    if (result_now) reported->responses_at_result = reported->responses;

    // Work given to an engine after its acknowledge
    for (; starts_seen < engine_starts.size(); ++starts_seen) {
      const unsigned e = engine_number(engine_starts[starts_seen].first);
      const uint64_t when = engine_starts[starts_seen].second;
      if (e < kNumSiso && ack_since[e] != 0 && ack_since[e] - 1 < when && late_work++ == 0) {
        first_late_work = "engine " + std::to_string(e) + " started work at cycle " + std::to_string(when) +
                          " after its acknowledge at cycle " + std::to_string(ack_since[e] - 1);
      }
    }

    // Aborts at a share of a half-iteration
    for (auto& f : flights) {
      const PackBlock& s = *f->spec;
      if (s.abort_half < 0 || !f->committed || f->abort_raised) continue;
      if (f->t.writes[s.abort_half] >= std::max(1u, f->p.positions * s.abort_num / s.abort_den)) {
        f->abort_raised = true;
        f->abort_cycle = cycle;
        f->writes_at_abort = f->t.writes[s.abort_half];
      }
    }
  }
  top_->cfg_valid = 0;
  top_->alloc_valid = 0;
  top_->fill_en = 0;
  top_->tail_en = 0;
  for (int i = 0; i < 40 && !timed_out; ++i) step(0);
  ack = static_cast<uint32_t>(top_->fence_ack);
  for (; starts_seen < engine_starts.size(); ++starts_seen) {
    const unsigned e = engine_number(engine_starts[starts_seen].first);
    if (e < kNumSiso && ack_since[e] != 0 && late_work++ == 0) {
      first_late_work = "engine " + std::to_string(e) + " started work after the case";
    }
  }
  finish();
  top_->out_req_ready = 0;
  top_->out_ready = 0;

  if (stop != nullptr) {
    trackers.clear();
    if (timed_out) reset_design();
    return timed_out ? "timeout before the reset point" : "the case ended before the reset point";
  }

  if (timed_out) {
    unsigned committed = 0, reported = 0;
    for (auto& f : flights) {
      committed += f->committed;
      reported += f->results > 0;
    }
    expect(false, "timeout with " + std::to_string(loading) + " blocks loaded, " + std::to_string(committed) +
                      " committed, " + std::to_string(reported) + " reported and " + std::to_string(releases) +
                      " released");
  }
  expect(protocol_errors_ == 0, first_protocol_error_);
  expect(orphans == 0, first_orphan);
  const std::string assertions = new_assertions();
  expect(assertions.empty(), assertions);

  // Every block against the model
  for (unsigned i = 0; i < n && !timed_out; ++i) {
    Flight& f = *flights[i];
    const PackBlock& s = *f.spec;
    const Prepared& p = f.p;
    std::ostringstream found;
    const Expect check = [&](bool ok, const std::string& text) {
      if (!ok) found << text << "; ";
    };
    unsigned written = 0;
    for (unsigned b = 0; b < p.out_bytes; ++b) written += memory_.count(p.out_addr + b);
    check(f.results == 1, std::to_string(f.results) + " results");
    if (!f.takes_group()) {
      check(f.t.reads == 0 && f.t.last_write == 0, "a skipped block was decoded");
      check(f.iterations == 0 && !f.crc_checked && !f.crc_pass, "skipped block reported with iterations or flags");
      check(!s.abort_early || f.aborted, "not reported aborted");
      check(written == 0, std::to_string(written) + " output bytes written for a skipped block");
    } else if (s.abort_half >= 0) {
      check(f.abort_raised, "the abort point was never reached");
      check(f.aborted, "not reported aborted");
      check(f.iterations == 0 && !f.crc_checked && !f.crc_pass && !f.dma_error,
            "aborted block reported with iterations or flags");
      check(written == 0, std::to_string(written) + " output bytes written for the aborted block");
      check(f.writes_at_abort < p.positions, "the abort came after the half-iteration it was meant for");
      check_partial_extrinsics(p, f.t, check);
    } else {
      check(!f.aborted, "reported aborted without an abort");
      check(f.iterations == p.expected.iterations, "iterations expected " + std::to_string(p.expected.iterations) +
                                                       " seen " + std::to_string(f.iterations));
      check(f.crc_checked == p.expected.crc_checked && f.crc_pass == p.expected.crc_pass, "CRC flags differ");
      const bool error_expected = p.c.dma_resp >= 2;
      check(f.dma_error == error_expected, std::string("dma_error expected ") + (error_expected ? "1" : "0"));
      if (error_expected) {
        const unsigned reason = kDmaChannelOutput + (p.c.dma_resp == 3 ? 128 : 0);
        check(f.dma_reason == reason, "dma_reason expected " + std::to_string(reason) + " seen " +
                                          std::to_string(f.dma_reason));
      }
      check(f.responses > 0 && f.responses_at_result == f.responses, "result before the last output response");
      check_output(p, check);
      check_extrinsics(p, f.t, check);
    }
    if (s.reported_before >= 0) {
      const Flight& other = *flights[s.reported_before];
      check(f.result_cycle < other.t.last_access(),
            "reported at cycle " + std::to_string(f.result_cycle) + ", after block " +
                std::to_string(s.reported_before) + " ended at cycle " + std::to_string(other.t.last_access()));
    }
    check(f.t.reads_outside == 0, std::to_string(f.t.reads_outside) + " code block reads outside its group");
    check(f.t.stray == 0, f.t.first_stray);
    check(f.released && f.release_words == p.words,
          "release " + std::to_string(i) + " in allocation order has " + std::to_string(f.release_words) +
              " words, expected " + std::to_string(p.words));
    check(!f.released || (f.release_cycle >= f.commit_cycle && (f.t.reads == 0 || f.release_cycle > f.t.last_read)),
          "region released at cycle " + std::to_string(f.release_cycle) + " while the block still read it");
    if (!found.str().empty()) {
      problems << "block " << i << " (" << size_text(p) << " " << code_text(p) << " stop=" << p.c.stop
               << " seed=" << p.c.seed << "): " << found.str();
    }
  }

  unsigned outside = 0;
  for (const auto& entry : memory_) outside += owner_of(entry.first) == nullptr;
  expect(outside == 0, std::to_string(outside) + " bytes written outside the output buffers");

  // Fence steps, acknowledges and work
  for (unsigned k = 0; k < pc.fences.size() && !timed_out; ++k) {
    const FenceStep& s = pc.fences[k];
    const std::string tag = "fence step " + std::to_string(k + 1) + " (mask " + engines_text(s.mask) + ")";
    expect(fired[k] != 0, tag + " never fired");
    if (fired[k] == 0) continue;
    for (unsigned b = 0; b < n; ++b) {
      if ((s.during >> b) & 1u) {
        expect(fired[k] < flights[b]->t.last_access(),
               tag + " fired at cycle " + std::to_string(fired[k]) + ", after block " + std::to_string(b) + " ended");
      }
    }
    for (unsigned e = 0; e < kNumSiso && s.held_by >= 0; ++e) {
      const uint64_t end = flights[s.held_by]->t.last_access();
      if (((s.held >> e) & 1u) && held_ack[k][e] != 0 && held_ack[k][e] <= end) {
        expect(false, tag + ": engine " + std::to_string(e) + " acknowledged at cycle " +
                          std::to_string(held_ack[k][e]) + " while block " + std::to_string(s.held_by) +
                          " still decoded with it, until cycle " + std::to_string(end));
      }
    }
  }
  expect(late_work == 0, std::to_string(late_work) + " starts of work after an acknowledge, first " + first_late_work);

  // perf_blocks counts at least the blocks seen decoding, give or take two cycles, and a head
  // that waited long for a group was counted as waiting for most of it
  for (uint64_t c = 0; c < blocks_seen.size() && !timed_out; ++c) {
    unsigned active = 0;
    for (auto& f : flights) active += f->t.group >= 0 && f->t.first_read <= start + c && f->t.last_access() >= start + c;
    unsigned most = 0;
    for (uint64_t d = c >= 2 ? c - 2 : 0; d <= c + 2 && d < blocks_seen.size(); ++d) most = std::max<unsigned>(most, blocks_seen[d]);
    if (most < active && counter_errors++ == 0) {
      first_counter_error = "perf_blocks " + std::to_string(most) + " while " + std::to_string(active) +
                            " blocks decoded at cycle " + std::to_string(start + c);
    }
  }
  for (unsigned i = 0; i < n && !timed_out; ++i) {
    const Flight& f = *flights[i];
    if (!f.takes_group() || !f.committed || f.commit_cycle - f.offer_cycle <= kCommitBudget) continue;
    uint64_t waiting = 0;
    for (uint64_t c = f.offer_cycle; c < f.commit_cycle; ++c) waiting += drain_seen[c - start];
    if (waiting + kCommitBudget < f.commit_cycle - f.offer_cycle && counter_errors++ == 0) {
      first_counter_error = "block " + std::to_string(i) + " waited " + std::to_string(f.commit_cycle - f.offer_cycle) +
                            " cycles for a group, perf_drain_wait counted " + std::to_string(waiting);
    }
  }
  if (pc.count_decoded && stop == nullptr && !timed_out) {
    unsigned decoding = 0;
    for (const PackBlock& b : pc.blocks) decoding += !b.skip && !b.abort_early && b.abort_half < 0;
    if (decoded_pulses != decoding && counter_errors++ == 0) {
      first_counter_error = "perf_block pulsed " + std::to_string(decoded_pulses) + " times for " +
                            std::to_string(decoding) + " blocks decoded to the end";
    }
  }
  expect(counter_errors == 0, std::to_string(counter_errors) + " counter errors, first " + first_counter_error);

  // The work monitor must see each decoding block start engines of its own group
  for (unsigned i = 0; i < n && !timed_out; ++i) {
    const ExtTracker& t = flights[i]->t;
    if (t.group < 0) continue;
    bool seen = false;
    for (const auto& start_of : engine_starts) {
      const unsigned e = engine_number(start_of.first);
      seen = seen || (((t.engines() >> e) & 1u) && start_of.second >= t.first_read && start_of.second <= t.last_access());
    }
    expect(seen, "block " + std::to_string(i) + ": no engine of its group started work while it decoded");
  }
  if (!timed_out && engine_paths.size() != kNumSiso) {
    expect(false, "the work monitor found " + std::to_string(engine_paths.size()) + " engines");
  }
  if (!timed_out && mask != 0) {
    expect(ack == mask, "fence_ack " + engines_text(ack) + " once idle, fence mask " + engines_text(mask));
  }

  if (!timed_out) check_placement(flights, masks, pc, expect, summary);
  if (summary != nullptr) {
    for (unsigned k = 0; k < pc.fences.size(); ++k) {
      *summary += "; fence " + engines_text(pc.fences[k].mask) + " at +" + std::to_string(fired[k] - start);
      if (pc.fences[k].held_by >= 0) {
        *summary += ", held to +" + std::to_string(flights[pc.fences[k].held_by]->t.last_access() - start);
      }
    }
  }
  trackers.clear();
  top_->fence_mask = 0;
  top_->abort_bits = 0;
  for (int i = 0; i < 8; ++i) tick();

  // A failed case may leave regions or blocks behind, so the next case starts from reset
  if (!problems.str().empty()) reset_design();
  return problems.str();
}

// Groups against the commit rule: no two running blocks share an engine, a block takes the
// free group with the most unfenced engines, it commits soon after a group of its size is
// free, and enough blocks decode at once
void Bench::check_placement(const std::vector<std::unique_ptr<Flight>>& flights,
                            const std::vector<std::pair<uint64_t, uint32_t>>& masks, const PackCase& pc,
                            const Expect& expect, std::string* summary) {
  const unsigned n = static_cast<unsigned>(flights.size());
  auto mask_at = [&](uint64_t when) {
    uint32_t value = 0;
    for (const auto& m : masks) {
      if (m.first <= when) value = m.second;
    }
    return value;
  };
  auto mask_changed = [&](uint64_t from, uint64_t to) {
    for (const auto& m : masks) {
      if (m.first > from && m.first <= to) return true;
    }
    return false;
  };
  auto group_bits = [](unsigned size, unsigned index) {
    const uint32_t bits = size >= 32 ? 0xFFFFFFFFu : (1u << size) - 1;
    return bits << (index * size);
  };
  std::ostringstream places;

  for (unsigned i = 0; i < n; ++i) {
    const Flight& f = *flights[i];
    const unsigned size = f.p.grouping.size;
    places << (i == 0 ? "" : ", ") << (duobinary(f.p.c) ? "N=" : "K=") << f.p.c.k;
    if (!f.takes_group()) {
      places << " skipped";
    } else if (f.t.group >= 0) {
      places << " on " << engines_text(f.t.engines());
    }
    const std::string tag = "block " + std::to_string(i) + " (" + size_text(f.p) + ")";

    // No engine is shared while two blocks decode
    for (unsigned j = 0; j < i; ++j) {
      const Flight& g = *flights[j];
      if (f.t.group < 0 || g.t.group < 0 || (f.t.engines() & g.t.engines()) == 0) continue;
      if (f.t.first_read <= g.t.last_access() && g.t.first_read <= f.t.last_access()) {
        expect(false, tag + " read engines " + engines_text(f.t.engines()) + " from cycle " +
                          std::to_string(f.t.first_read) + " while block " + std::to_string(j) +
                          " still worked there until cycle " + std::to_string(g.t.last_access()));
      }
    }

    // Commit soon after a group of its size was certainly free: every block before it in that
    // group has been reported. A skipped block takes no group and commits at once.
    if (f.committed) {
      uint64_t free_from = std::numeric_limits<uint64_t>::max();
      if (!f.takes_group()) {
        free_from = f.offer_cycle;
      } else {
        for (unsigned index = 0; index < kNumSiso / size; ++index) {
          const uint32_t bits = group_bits(size, index);
          uint64_t when = f.offer_cycle;
          bool known = true;
          for (unsigned j = 0; j < i; ++j) {
            const Flight& g = *flights[j];
            if (!g.takes_group()) continue;
            if (g.t.group >= 0 && (g.t.engines() & bits) == 0) continue;
            if (g.results == 0) known = false;
            else when = std::max(when, g.result_cycle + 1);
          }
          if (!known || when > f.commit_cycle || mask_changed(when >= 16 ? when - 16 : 0, f.commit_cycle)) continue;
          if (popcount(bits & ~mask_at(when)) == 0) continue;
          free_from = std::min(free_from, when);
        }
      }
      if (free_from != std::numeric_limits<uint64_t>::max() && f.commit_cycle > free_from + kCommitBudget) {
        expect(false, tag + " committed at cycle " + std::to_string(f.commit_cycle) + ", " +
                          std::to_string(f.commit_cycle - free_from) + " cycles after a group of its size was free");
      }
    }

    // The group the commit rule gives, for every way the blocks whose end is unclear may stand
    if (!f.takes_group() || f.t.group < 0) continue;
    const uint64_t at = f.commit_cycle;
    if (mask_changed(at >= 16 ? at - 16 : 0, at)) continue;
    const uint32_t fenced = mask_at(at);
    uint32_t busy = 0;
    std::vector<uint32_t> unclear;
    bool known = true;
    for (unsigned j = 0; j < i; ++j) {
      const Flight& g = *flights[j];
      if (!g.takes_group()) continue;
      const bool gone = g.results > 0 && g.result_cycle + 8 < at;
      if (g.t.group < 0) {
        known = known && gone;
      } else if (g.t.last_access() >= at) {
        busy |= g.t.engines();
      } else if (!gone) {
        unclear.push_back(g.t.engines());
      }
    }
    if (!known || unclear.size() > 6) continue;
    std::set<int> choices;
    for (unsigned subset = 0; subset < (1u << unclear.size()); ++subset) {
      uint32_t taken = busy;
      for (unsigned u = 0; u < unclear.size(); ++u) {
        if ((subset >> u) & 1u) taken |= unclear[u];
      }
      int best = -1;
      unsigned most = 0;
      for (unsigned index = 0; index < kNumSiso / size; ++index) {
        const uint32_t bits = group_bits(size, index);
        if (taken & bits) continue;
        const unsigned unfenced = popcount(bits & ~fenced);
        if (unfenced > most) {
          most = unfenced;
          best = static_cast<int>(index);
        }
      }
      choices.insert(best);
    }
    if (!choices.count(f.t.group)) {
      std::string expected;
      for (int c : choices) {
        expected += (expected.empty() ? "" : " or ") + (c < 0 ? std::string("no group") : engines_text(group_bits(size, c)));
      }
      expect(false, tag + " committed at cycle " + std::to_string(at) + " onto engines " +
                        engines_text(f.t.engines()) + ", the commit rule gives " + expected);
    }
  }

  // Blocks decoding at once, from their first read to their last access
  std::vector<std::pair<uint64_t, int>> events;
  for (const auto& f : flights) {
    if (f->t.group < 0) continue;
    events.push_back({f->t.first_read, 1});
    events.push_back({f->t.last_access() + 1, -1});
  }
  std::sort(events.begin(), events.end());
  int running = 0, most = 0;
  for (const auto& e : events) {
    running += e.second;
    most = std::max(most, running);
  }
  expect(static_cast<unsigned>(most) >= pc.concurrent,
         "at most " + std::to_string(most) + " blocks decoded at once, the case needs " + std::to_string(pc.concurrent));
  if (summary != nullptr) *summary = places.str() + "; " + std::to_string(most) + " at once";
}

void Bench::run_pack(const PackCase& pc) {
  std::string summary;
  const std::string problems = play_pack(pc, pack_cases_++, nullptr, &summary);
  if (problems.empty()) {
    ++passed;
    std::printf("PASS %s (%s)\n", pc.name.c_str(), summary.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s (%s): %s\n", pc.name.c_str(), summary.c_str(), problems.c_str());
  }
  std::fflush(stdout);
}

void Bench::run_pack_reset(const PackResetCase& r) {
  unsigned failing = 0;
  std::string first_problem;
  for (unsigned delay : r.delays) {
    StopPoint stop;
    stop.block = r.block;
    stop.delay = delay;
    std::string problems = play_pack(r.first, pack_cases_, &stop, nullptr);
    if (problems.empty()) {
      reset_design();
      problems = play_pack(r.next, pack_cases_ + 1, nullptr, nullptr);
    } else {
      problems = "before the reset: " + problems;
    }
    if (!problems.empty() && failing++ == 0) first_problem = "at " + std::to_string(delay) + " cycles: " + problems;
  }
  pack_cases_ += 2;
  char figures[160];
  std::snprintf(figures, sizeof figures, "%zu then %zu blocks, reset at %zu delays after the commit of block %u",
                r.first.blocks.size(), r.next.blocks.size(), r.delays.size(), r.block);
  if (failing == 0) {
    ++passed;
    std::printf("PASS %s (%s)\n", r.name.c_str(), figures);
  } else {
    ++failed;
    std::printf("FAIL %s (%s): %u delays fail, first %s\n", r.name.c_str(), figures, failing, first_problem.c_str());
  }
  std::fflush(stdout);
}

std::vector<ResetCase> reset_cases() {
  std::vector<ResetCase> list;
  ResetCase r;
  r.name = "reset_mid_block";
  r.first.group = r.next.group = "reset";
  r.first.name = r.next.name = r.name;
  r.first.k = 512;
  r.first.seed = 7000;
  r.next.k = 40;
  r.next.algo = kAlgoMaxLog;
  r.next.scale = 12;
  r.next.seed = 7001;
  r.from = 0;
  r.span = 64;
  list.push_back(r);
  return list;
}

std::vector<Case> all_cases() {
  std::vector<Case> cases;
  auto add = [&](const std::string& group, const std::string& name, unsigned k) -> Case& {
    Case c;
    c.group = group;
    c.name = name;
    c.k = k;
    c.seed = 1000 + cases.size();
    cases.push_back(c);
    return cases.back();
  };

  // Sizes and lane counts
  add("k40", "k40", 40).it_max = 4;
  for (unsigned k = 64; k <= 120; k += 8) add("short", "short_k" + std::to_string(k), k);
  for (unsigned p = 2; p <= kNumSiso; ++p) {
    add("lanes", "lanes_p" + std::to_string(p), 32 * p);

    // Several windows per lane with the same P
    for (unsigned k = 96 * p; k <= 6144; k += 8) {
      if (lane_geometry(k, kNumSiso).p == p) {
        add("windows", "windows_p" + std::to_string(p), k).it_max = 3;
        break;
      }
    }
  }
  for (unsigned k : {6136u, 6120u, 6104u, 6040u, 6144u}) {
    Case& c = add("k" + std::to_string(k), "k" + std::to_string(k), k);
    c.it_max = 3;
    c.ebn0_db = 0.6;
  }

  // Algorithms and scales
  for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
    for (unsigned scale : {16u, 12u, 0u}) {
      Case& c = add("algo", std::string(algo ? "logmap" : "maxlog") + "_scale" + std::to_string(scale), 1024);
      c.algo = algo;
      c.scale = scale;
      c.it_max = 4;
      c.ebn0_db = 0.7;
    }
  }

  // Saturated worst-case inputs
  for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
    Case& c = add("saturated", std::string("saturated_") + (algo ? "logmap" : "maxlog"), 2048);
    c.algo = algo;
    c.saturated = true;
    c.it_max = 6;
    Case& d = add("saturated", std::string("strong_") + (algo ? "logmap" : "maxlog"), 512);
    d.algo = algo;
    d.noiseless = true;
    d.it_max = 5;
  }

  // Fencing leaves results bit-identical
  {
    Case& a = add("fence", "fence_half", 6144);
    a.fence_mask = kNumSiso > 1 ? (1u << (kNumSiso / 2)) - 1 : 0;
    a.it_max = 2;
    Case& b = add("fence", "fence_one_left", 2048);
    b.fence_mask = (1u << kNumSiso) - 2;
    b.it_max = 2;
    Case& m = add("fence", "fence_mid_block", 6144);
    const unsigned quarter = kNumSiso >= 4 ? kNumSiso / 4 : 1;
    m.fence_mask = ((1u << quarter) - 1) << (kNumSiso - quarter);
    m.fence_after = 300;
    m.it_max = 3;
    Case& u = add("fence", "fence_odd_lanes", 6120);
    u.fence_mask = 0x5;
    u.it_max = 2;
  }

  // CRC pass and fail with both polynomials
  for (unsigned poly : {kCrcPoly1, kCrcPoly2}) {
    const std::string tag = poly == kCrcPoly1 ? "poly1" : "poly2";
    Case& pass = add("crc", "crc_pass_" + tag, 1024);
    pass.crc = poly;
    pass.crc_attach = poly;
    pass.stop = kStopCrc;
    pass.it_max = 8;
    pass.ebn0_db = 1.2;
    Case& wrong = add("crc", "crc_fail_" + tag, 1024);
    wrong.crc = poly;
    wrong.crc_attach = poly == kCrcPoly1 ? kCrcPoly2 : kCrcPoly1;
    wrong.stop = kStopCrc;
    wrong.it_max = 4;
    wrong.ebn0_db = 1.2;
    Case& noisy = add("crc", "crc_noisy_" + tag, 6144);
    noisy.crc = poly;
    noisy.crc_attach = poly;
    noisy.stop = kStopEither;
    noisy.it_max = 5;
    noisy.ebn0_db = 0.5;
  }

  // Stop rules
  {
    Case& s = add("stability", "stability", 2048);
    s.stop = kStopStability;
    s.it_max = 10;
    s.ebn0_db = 1.0;
    Case& m = add("itmin", "it_min", 1024);
    m.crc = kCrcPoly2;
    m.crc_attach = kCrcPoly2;
    m.stop = kStopCrc;
    m.it_min = 5;
    m.it_max = 8;
    m.ebn0_db = 1.5;
    Case& f = add("itmin", "filler", 1024);
    f.filler = 40;
    f.crc = kCrcPoly1;
    f.crc_attach = kCrcPoly1;
    f.stop = kStopEither;
    f.it_max = 6;
    f.ebn0_db = 1.0;
  }

  // Output write errors
  {
    Case& s = add("dmaerr", "dma_slverr", 512);
    s.dma_resp = 2;
    s.it_max = 1;
    Case& d = add("dmaerr", "dma_decerr", 512);
    d.dma_resp = 3;
    d.it_max = 1;
  }

  // Stability stops for every P, with a partial last chunk in every sub-block where some
  // size allows one. Each follows a noisy K = 6,144 block whose two iterations disagree in
  // many decisions, so the buffers differ past the end of every sub-block and the compare
  // must mask those bits.
  for (unsigned p = 1; p <= kNumSiso; ++p) {
    unsigned chosen = 0;
    for (unsigned k = 40; k <= 6144; k += 8) {
      const LaneGeometry geometry = lane_geometry(k, kNumSiso);
      if (geometry.p != p) continue;
      if (chosen == 0 || geometry.m % 32 != 0) chosen = k;
      if (geometry.m % 32 != 0) break;
    }
    if (chosen == 0) continue;
    Case& fill = add("stability", "stability_fill_p" + std::to_string(p), 6144);
    fill.it_max = 2;
    fill.ebn0_db = -1.0;
    Case& c = add("stability", "stability_p" + std::to_string(p), chosen);
    c.stop = kStopStability;
    c.it_max = 8;
    c.ebn0_db = 1.0;
  }
  for (unsigned k : {6104u, 6144u}) {
    Case& c = add("stability", "stability_k" + std::to_string(k), k);
    c.stop = kStopStability;
    c.it_max = 8;
    c.ebn0_db = 1.0;
  }

  // Stability stops that report the CRC of the same decisions, passing and failing
  {
    Case& pass = add("stability", "stability_crc_pass", 1024);
    pass.stop = kStopStability;
    pass.crc = kCrcPoly1;
    pass.crc_attach = kCrcPoly1;
    pass.it_max = 8;
    pass.ebn0_db = 1.2;
    Case& wrong = add("stability", "stability_crc_fail", 1024);
    wrong.stop = kStopStability;
    wrong.crc = kCrcPoly2;
    wrong.crc_attach = kCrcPoly1;
    wrong.it_max = 8;
    wrong.ebn0_db = 1.2;
    Case& either = add("stability", "either_no_crc", 2048);
    either.stop = kStopEither;
    either.it_max = 8;
    either.ebn0_db = 1.0;
    Case& held = add("stability", "stability_it_min", 1024);
    held.stop = kStopStability;
    held.it_min = 5;
    held.it_max = 8;
    held.ebn0_db = 2.0;
  }

  // Duo-binary blocks, after the LTE cases so that their seeds stay as they were
  auto add_db = [&](const std::string& group, const std::string& name, unsigned n) -> Case& {
    Case& c = add(group, name, n);
    c.code = kCodeDuoBinary;
    c.it_max = 4;
    return c;
  };
  auto give_arp = [](Case& c, unsigned p0, unsigned p1, unsigned p2, unsigned p3) {
    c.arp_given = true;
    c.arp_p[0] = p0;
    c.arp_p[1] = p1;
    c.arp_p[2] = p2;
    c.arp_p[3] = p3;
  };

  // Sizes. N = 48 exchanges A and B on the odd natural couples 1 and 27 at positions 0
  // and 2, N = 24 on classes 0 and 1 instead of 0 and 2, and N = 36 has an even P0.
  give_arp(add_db("db_sizes", "db_n24", 24), 5, 1, 5, 2);
  give_arp(add_db("db_sizes", "db_n36", 36), 2, 1, 2, 3);
  give_arp(add_db("db_sizes", "db_n48", 48), 13, 24, 0, 24);
  for (unsigned n : {212u, 752u, 864u}) add_db("db_sizes", "db_n" + std::to_string(n), n).ebn0_db = 0.6;

  // One window per lane, and several with a longer last window, for every P that fits.
  // No N takes 7 or 14 lanes, because N = PM would be a multiple of 7.
  for (unsigned p = 2; p <= kNumSiso; ++p) {
    if (couple_geometry(16 * p).p == p && (16 * p) % 7 != 0) {
      add_db("db_lanes", "db_lanes_p" + std::to_string(p), 16 * p);
    }
  }
  for (unsigned p = 1; p <= kNumSiso; ++p) {
    for (unsigned n = 48 * p; n <= kDbMaxCouples; n += 4) {
      const LaneGeometry geometry = couple_geometry(n);
      if (geometry.p == p && n % 7 != 0 && geometry.m % kDbWindow != 0) {
        add_db("db_windows", "db_windows_p" + std::to_string(p), n).it_max = 3;
        break;
      }
    }
  }

  // Algorithms and scales
  for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
    for (unsigned scale : {16u, 12u, 0u}) {
      Case& c = add_db("db_algo", std::string("db_") + (algo ? "logmap" : "maxlog") + "_scale" +
                                      std::to_string(scale), 752);
      c.algo = algo;
      c.scale = scale;
      c.ebn0_db = 0.6;
    }
  }

  // Punctured parity reads as 0
  {
    Case& half = add_db("db_rate", "db_rate_1_2", 212);
    half.w_pattern = 0;
    half.ebn0_db = 1.5;
    Case& two = add_db("db_rate", "db_rate_2_3", 752);
    two.y_period = 2;
    two.w_pattern = 0;
    two.ebn0_db = 2.0;
    Case& six = add_db("db_rate", "db_rate_6_7", 864);
    six.y_period = 6;
    six.w_pattern = 0;
    six.ebn0_db = 3.0;
  }

  // Full-scale inputs, where the gamma clip acts once the a-priori values grow
  for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
    Case& c = add_db("db_saturated", std::string("db_saturated_") + (algo ? "logmap" : "maxlog"), 864);
    c.algo = algo;
    c.saturated = true;
    c.it_max = 6;
    Case& d = add_db("db_saturated", std::string("db_strong_") + (algo ? "logmap" : "maxlog"), 212);
    d.algo = algo;
    d.noiseless = true;
    d.it_max = 5;
  }

  // Stop rules over the 2N decisions
  {
    Case& pass = add_db("db_stop", "db_crc_pass", 864);
    pass.crc = kCrcPoly1;
    pass.crc_attach = kCrcPoly1;
    pass.stop = kStopCrc;
    pass.stop_early = true;
    pass.it_max = 8;
    pass.ebn0_db = 1.0;
    Case& wrong = add_db("db_stop", "db_crc_fail", 864);
    wrong.crc = kCrcPoly2;
    wrong.crc_attach = kCrcPoly1;
    wrong.stop = kStopCrc;
    wrong.it_max = 4;
    wrong.ebn0_db = 1.0;
    Case& stable = add_db("db_stop", "db_stability", 752);
    stable.stop = kStopStability;
    stable.stop_early = true;
    stable.it_max = 10;
    stable.ebn0_db = 1.0;
    Case& either = add_db("db_stop", "db_either", 212);
    either.crc = kCrcPoly2;
    either.crc_attach = kCrcPoly2;
    either.stop = kStopEither;
    either.stop_early = true;
    either.it_max = 8;
    either.ebn0_db = 1.5;
    Case& held = add_db("db_stop", "db_it_min", 864);
    held.crc = kCrcPoly1;
    held.crc_attach = kCrcPoly1;
    held.stop = kStopCrc;
    held.stop_early = true;
    held.it_min = 5;
    held.it_max = 8;
    held.ebn0_db = 2.0;
    Case& reported = add_db("db_stop", "db_stability_crc_fail", 752);
    reported.stop = kStopStability;
    reported.stop_early = true;
    reported.crc = kCrcPoly2;
    reported.crc_attach = kCrcPoly1;
    reported.it_max = 8;
    reported.ebn0_db = 1.0;
  }

  // Stability stops for every P with a partial last chunk of 32 decisions in every sub-block,
  // each after a noisy LTE block that leaves the two buffers different past its end
  for (unsigned p = 1; p <= kNumSiso; ++p) {
    for (unsigned n = kDbMinCouples; n <= kDbMaxCouples; n += 4) {
      const LaneGeometry geometry = couple_geometry(n);
      if (geometry.p != p || n % 7 == 0 || geometry.m % kDbWindow == 0) continue;
      Case& fill = add("db_stability", "db_stability_fill_p" + std::to_string(p), 6144);
      fill.it_max = 2;
      fill.ebn0_db = -1.0;
      Case& c = add_db("db_stability", "db_stability_p" + std::to_string(p), n);
      c.stop = kStopStability;
      c.stop_early = true;
      c.it_max = 8;
      c.ebn0_db = 1.5;
      break;
    }
  }

  // Fencing, as for the LTE code
  {
    Case& a = add_db("db_fence", "db_fence_half", 1024);
    a.fence_mask = kNumSiso > 1 ? (1u << (kNumSiso / 2)) - 1 : 0;
    a.it_max = 2;
    Case& b = add_db("db_fence", "db_fence_one_left", 1024);
    b.fence_mask = (1u << kNumSiso) - 2;
    b.it_max = 2;
    Case& m = add_db("db_fence", "db_fence_mid_block", 1024);
    const unsigned quarter = kNumSiso >= 4 ? kNumSiso / 4 : 1;
    m.fence_mask = ((1u << quarter) - 1) << (kNumSiso - quarter);
    m.fence_after = 300;
    m.it_max = 3;
    Case& u = add_db("db_fence", "db_fence_odd_lanes", 1020);
    u.fence_mask = 0x5;
    u.it_max = 2;
  }

  // Random sizes, parameters, patterns and settings
  {
    Rng rng(4242);
    for (unsigned i = 0; i < 12; ++i) {
      unsigned n = 0;
      do {
        n = 4 * (6 + rng.below(595));
      } while (n % 7 == 0);
      Case& c = add_db("db_random", "db_random_" + std::to_string(i), n);
      c.algo = rng.below(2);
      c.scale = rng.below(17);
      c.y_period = 1 + rng.below(16);
      c.y_pattern = rng.below(1u << c.y_period);
      c.w_period = 1 + rng.below(16);
      c.w_pattern = rng.below(1u << c.w_period);
      c.crc = rng.below(3);
      c.crc_attach = rng.below(2) ? c.crc : kCrcNone;
      c.stop = c.crc == kCrcNone ? rng.below(2) * kStopStability : rng.below(4);
      c.it_min = rng.below(3);
      c.it_max = std::max(c.it_min, 1 + rng.below(5));
      c.ebn0_db = 0.5 + 0.25 * rng.below(8);
    }
  }

  // Output write errors, with an output of N/4 bytes that ends inside a beat
  {
    Case& s = add_db("db_dmaerr", "db_dma_slverr", 212);
    s.dma_resp = 2;
    s.it_max = 1;
    Case& d = add_db("db_dmaerr", "db_dma_decerr", 212);
    d.dma_resp = 3;
    d.it_max = 1;
  }

  // Largest blocks: the deepest banks of each build and the largest N
  for (unsigned n : {2368u, 2384u, 2400u}) {
    Case& c = add_db("db_large", "db_n" + std::to_string(n), n);
    c.it_max = 3;
    c.ebn0_db = 0.6;
  }
  return cases;
}

std::vector<AbortCase> abort_cases() {
  std::vector<AbortCase> list;
  uint64_t seed = 5000;
  auto block = [&](const std::string& name, unsigned k, unsigned algo, unsigned crc) {
    Case c;
    c.group = "abort";
    c.name = name;
    c.k = k;
    c.algo = algo;
    c.scale = algo == kAlgoLogMap ? 16 : 12;
    c.crc = crc;
    c.crc_attach = crc;
    c.seed = seed++;
    return c;
  };
  auto add = [&](const std::string& name, const Case& first, const Case& next) -> AbortCase& {
    AbortCase a;
    a.name = name;
    a.first = first;
    a.first.name = name;
    a.next = next;
    list.push_back(a);
    return list.back();
  };
  const uint32_t half_engines = (1u << (kNumSiso / 2)) - 1;

  // Abort while the next constituent-1 half-iteration runs ahead of a verdict that stays owed
  auto stale_verdict_abort = [](AbortCase& a, unsigned half) {
    a.point = AbortPoint::kHalfWrites;
    a.half = half;
    a.share_num = 1;
    a.share_den = 1;
    a.delay = 30;
    a.running_half = half + 1;
    a.stale_verdict = true;
  };

  // In the first half-iteration, and a few cycles after commit, still in setup
  {
    Case first = block("first", 6144, kAlgoLogMap, kCrcPoly1);
    first.it_max = 3;
    Case next = block("next", 96, kAlgoMaxLog, kCrcPoly2);
    next.stop = kStopCrc;
    next.it_max = 6;
    next.ebn0_db = 1.0;
    add("abort_first_half", first, next).delay = 40;
    Case early = block("first", 2048, kAlgoMaxLog, kCrcPoly2);
    Case after = block("next", 40, kAlgoLogMap, kCrcPoly1);
    add("abort_setup", early, after).delay = 1;
  }

  // Halfway through half-iteration 4
  {
    Case first = block("first", 120, kAlgoMaxLog, kCrcPoly2);
    first.it_max = 5;
    Case next = block("next", 6120, kAlgoLogMap, kCrcPoly1);
    next.stop = kStopEither;
    next.it_max = 4;
    next.ebn0_db = 0.7;
    AbortCase& a = add("abort_mid_block", first, next);
    a.point = AbortPoint::kHalfWrites;
    a.half = 3;
  }

  // Late in the last half-iteration, just before the block would retire
  {
    Case first = block("first", 6144, kAlgoLogMap, kCrcPoly1);
    first.it_max = 2;
    Case next = block("next", 64, kAlgoMaxLog, kCrcPoly2);
    next.it_max = 4;
    AbortCase& a = add("abort_last_half", first, next);
    a.point = AbortPoint::kHalfWrites;
    a.half = 3;
    a.share_num = 7;
    a.share_den = 8;
  }

  // Once the output write has begun the block completes normally
  {
    Case first = block("first", 2048, kAlgoLogMap, kCrcPoly1);
    first.it_max = 2;
    Case next = block("next", 104, kAlgoMaxLog, kCrcPoly2);
    next.it_max = 3;
    AbortCase& a = add("abort_retiring", first, next);
    a.point = AbortPoint::kOutputRequest;
    a.aborted = false;
  }

  // Bit already set when the shadow config is committed
  {
    Case first = block("first", 64, kAlgoMaxLog, kCrcPoly2);
    Case next = block("next", 6144, kAlgoLogMap, kCrcPoly1);
    next.stop = kStopCrc;
    next.it_max = 4;
    next.ebn0_db = 0.9;
    add("abort_at_commit", first, next).point = AbortPoint::kBeforeCommit;
  }

  // A fence change waits for the boundary that the abort also stops at
  {
    Case first = block("first", 96, kAlgoLogMap, kCrcPoly1);
    first.it_max = 6;
    Case next = block("next", 6120, kAlgoMaxLog, kCrcPoly2);
    next.it_max = 2;
    AbortCase& a = add("abort_fence", first, next);
    a.point = AbortPoint::kHalfWrites;
    a.half = 2;
    a.fence_mask = half_engines;
    a.fence_lead = 3;
  }

  // During the speculative half-iteration while a passing CRC verdict is owed. The
  // verdict still arrives and must not stop the next block, which needs several iterations.
  {
    Case first = block("first", 6144, kAlgoLogMap, kCrcPoly1);
    first.stop = kStopCrc;
    first.it_max = 6;
    first.noiseless = true;
    Case next = block("next", 112, kAlgoMaxLog, kCrcPoly2);
    next.stop = kStopCrc;
    next.it_max = 6;
    next.ebn0_db = 0.5;
    stale_verdict_abort(add("abort_verdict", first, next), 1);
  }

  // The same with a stability verdict, which is first owed after iteration 2
  {
    Case first = block("first", 4096, kAlgoMaxLog, kCrcPoly2);
    first.stop = kStopStability;
    first.it_max = 6;
    first.noiseless = true;
    Case next = block("next", 112, kAlgoLogMap, kCrcPoly1);
    next.stop = kStopStability;
    next.it_max = 6;
    next.ebn0_db = 0.5;
    stale_verdict_abort(add("abort_verdict_stability", first, next), 3);
  }

  // LTE and duo-binary blocks back to back in both orders, each offered as soon as the one
  // before is committed. In the small build every LTE block from K = 128 on has four
  // lanes, so the duo-binary sizes here take 1, 3 or 15.
  auto db_block = [&](const std::string& name, unsigned n, unsigned algo, unsigned crc) {
    Case c = block(name, n, algo, crc);
    c.group = "db_mixed";
    c.code = kCodeDuoBinary;
    return c;
  };
  auto pair = [&](const std::string& name, const Case& first, const Case& next) {
    AbortCase& a = add(name, first, next);
    a.group = "db_mixed";
    a.first.group = "db_mixed";
    a.point = AbortPoint::kNever;
    a.aborted = false;
  };
  {
    Case lte = block("first", 1024, kAlgoLogMap, kCrcPoly1);
    lte.stop = kStopCrc;
    lte.it_max = 6;
    lte.ebn0_db = 1.0;
    Case db = db_block("next", 1020, kAlgoMaxLog, kCrcPoly2);
    db.stop = kStopStability;
    db.it_max = 6;
    db.ebn0_db = 1.0;
    pair("db_lte_then_db", lte, db);
  }
  {
    Case db = db_block("first", 900, kAlgoLogMap, kCrcPoly2);
    db.stop = kStopCrc;
    db.it_max = 6;
    db.ebn0_db = 1.0;
    Case lte = block("next", 2048, kAlgoMaxLog, kCrcPoly1);
    lte.stop = kStopStability;
    lte.it_max = 6;
    lte.ebn0_db = 1.0;
    pair("db_db_then_lte", db, lte);
  }
  {
    Case small = db_block("first", 212, kAlgoMaxLog, kCrcPoly1);
    small.it_max = 3;
    Case large = db_block("next", 1024, kAlgoLogMap, kCrcPoly2);
    large.it_max = 3;
    pair("db_db_then_db", small, large);
  }

  // A duo-binary block aborted halfway through half-iteration 4, then an LTE block
  {
    Case first = db_block("first", 900, kAlgoLogMap, kCrcPoly1);
    first.it_max = 5;
    Case next = block("next", 1024, kAlgoMaxLog, kCrcPoly2);
    next.it_max = 3;
    AbortCase& a = add("db_abort_mid_block", first, next);
    a.group = "db_mixed";
    a.first.group = "db_mixed";
    a.point = AbortPoint::kHalfWrites;
    a.half = 3;
  }

  // The other abort points with a duo-binary block on one side
  auto db_abort = [&](const std::string& name, const Case& first, const Case& next) -> AbortCase& {
    AbortCase& a = add(name, first, next);
    a.group = "db_abort";
    a.first.group = "db_abort";
    return a;
  };
  {
    Case first = block("first", 6144, kAlgoLogMap, kCrcPoly1);
    first.it_max = 3;
    Case next = db_block("next", 1020, kAlgoMaxLog, kCrcPoly2);
    next.stop = kStopCrc;
    next.it_max = 6;
    next.ebn0_db = 1.0;
    db_abort("db_abort_first_half", first, next).delay = 40;
  }
  {
    Case first = db_block("first", 212, kAlgoMaxLog, kCrcPoly2);
    Case next = block("next", 1024, kAlgoLogMap, kCrcPoly1);
    next.stop = kStopCrc;
    next.it_max = 4;
    next.ebn0_db = 0.9;
    db_abort("db_abort_at_commit", first, next).point = AbortPoint::kBeforeCommit;
  }
  {
    Case first = db_block("first", 212, kAlgoLogMap, kCrcPoly1);
    first.it_max = 6;
    Case next = block("next", 6120, kAlgoMaxLog, kCrcPoly2);
    next.it_max = 2;
    AbortCase& a = db_abort("db_abort_fence", first, next);
    a.point = AbortPoint::kHalfWrites;
    a.half = 2;
    a.fence_mask = half_engines;
    a.fence_lead = 3;
  }
  {
    Case first = db_block("first", 2400, kAlgoLogMap, kCrcPoly1);
    first.stop = kStopCrc;
    first.it_max = 6;
    first.noiseless = true;
    Case next = block("next", 112, kAlgoMaxLog, kCrcPoly2);
    next.stop = kStopCrc;
    next.it_max = 6;
    next.ebn0_db = 0.5;
    stale_verdict_abort(db_abort("db_abort_verdict", first, next), 1);
  }
  {
    Case first = db_block("first", 1020, kAlgoMaxLog, kCrcPoly2);
    first.stop = kStopStability;
    first.it_max = 6;
    first.noiseless = true;
    Case next = db_block("next", 212, kAlgoLogMap, kCrcPoly1);
    next.stop = kStopStability;
    next.it_max = 6;
    next.ebn0_db = 0.5;
    stale_verdict_abort(db_abort("db_abort_verdict_stability", first, next), 3);
  }
  return list;
}


// Packed cases. Each name runs in both builds with sizes that pack there, in groups of 4, 8
// and 16 engines in the large build and of 2 and 4 in the small one.
struct PackLists {
  std::vector<PackCase> cases;
  std::vector<PackResetCase> resets;
};

uint32_t engines(std::initializer_list<unsigned> list) {
  uint32_t bits = 0;
  for (unsigned e : list) bits |= 1u << e;
  return bits;
}

PackLists pack_cases() {
  PackLists lists;
  const bool large = kNumSiso >= 16;
  uint64_t seed = 9000;

  // Algorithms alternate. A stop rule other than none must show in the model's run, after
  // more than one iteration and before it_max, so seeds and noise are stepped until it does.
  auto block = [&](unsigned code, unsigned k, unsigned stop, unsigned it_max, bool shown = true) {
    PackBlock b;
    b.c.code = code;
    b.c.k = k;
    b.c.stop = stop;
    b.c.it_max = it_max;
    b.c.seed = seed++;
    b.c.algo = b.c.seed % 2 ? kAlgoLogMap : kAlgoMaxLog;
    b.c.scale = b.c.algo == kAlgoLogMap ? 16 : 12;
    if (stop == kStopCrc || stop == kStopEither) {
      b.c.crc = b.c.seed % 4 < 2 ? kCrcPoly1 : kCrcPoly2;
      b.c.crc_attach = b.c.crc;
    }
    b.c.ebn0_db = 0.8;
    b.c.stop_early = shown && stop != kStopNone;
    for (unsigned tries = 0; b.c.stop_early && tries < 48; ++tries) {
      b.c.ebn0_db = 0.5 + 0.25 * (tries % 8);
      if (prepare(b.c).setup.empty()) break;
      b.c.seed = seed++;
    }
    return b;
  };
  auto lte = [&](unsigned k, unsigned stop = kStopNone, unsigned it_max = 4) {
    return block(kCodeLte, k, stop, it_max);
  };
  auto db = [&](unsigned n, unsigned stop = kStopNone, unsigned it_max = 4) {
    return block(kCodeDuoBinary, n, stop, it_max);
  };
  auto skipped = [](PackBlock b, int before) {
    b.skip = true;
    b.c.it_max = 1;
    b.c.stop_early = false;
    b.reported_before = before;
    return b;
  };
  auto aborted_early = [](PackBlock b, int before) {
    b.abort_early = true;
    b.c.it_max = 1;
    b.c.stop_early = false;
    b.reported_before = before;
    return b;
  };
  auto aborted = [](PackBlock b, int half, unsigned num, unsigned den) {
    b.abort_half = half;
    b.abort_num = num;
    b.abort_den = den;
    return b;
  };
  auto add = [&](const std::string& group, const std::string& name, std::vector<PackBlock> blocks,
                 unsigned concurrent) -> PackCase& {
    PackCase pc;
    pc.group = group;
    pc.name = name;
    pc.blocks = std::move(blocks);
    pc.concurrent = concurrent;
    for (auto& b : pc.blocks) {
      b.c.group = group;
      b.c.name = name;
    }
    lists.cases.push_back(pc);
    return lists.cases.back();
  };
  auto fence_at_start = [](uint32_t mask) {
    FenceStep s;
    s.mask = mask;
    return s;
  };
  auto fence_at_half = [](unsigned block, unsigned half, uint32_t mask) {
    FenceStep s;
    s.trigger = Trigger::kHalfWrites;
    s.block = block;
    s.half = half;
    s.mask = mask;
    s.during = 1u << block;
    return s;
  };
  // The fence of one engine of a running block is acknowledged, then the rest of its group is
  // fenced, which would leave the block no engine, so it keeps the mask it had
  auto keep_mask = [](unsigned block, uint32_t mask, uint32_t held) {
    FenceStep s;
    s.trigger = Trigger::kAcknowledged;
    s.acknowledged = mask & ~held;
    s.mask = mask;
    s.during = 1u << block;
    s.held = held;
    s.held_by = static_cast<int>(block);
    return s;
  };
  auto fence_after = [](unsigned delay, uint32_t mask, uint32_t during) {
    FenceStep s;
    s.trigger = Trigger::kAfter;
    s.delay = delay;
    s.mask = mask;
    s.during = during;
    return s;
  };

  // Blocks of one size in every group, with different data and stop rules
  if (large) {
    add("pack", "pack_four", {lte(128, kStopNone, 6), lte(128, kStopCrc, 8), lte(128, kStopStability, 8),
                              lte(128, kStopEither, 8)}, 4);
  } else {
    add("pack", "pack_four", {lte(64, kStopNone, 6), lte(64, kStopCrc, 8), lte(64, kStopStability, 8),
                              lte(64, kStopEither, 8)}, 2);
  }

  // Different sizes side by side: a group of 8 beside two of 4, lane counts of 1 to 8
  if (large) {
    add("pack", "pack_sizes", {lte(256), lte(128, kStopCrc, 6), lte(96), lte(160, kStopEither, 6), lte(40)}, 3);
  } else {
    add("pack", "pack_sizes", {lte(40), lte(104, kStopCrc, 6), lte(56, kStopStability, 6), lte(64)}, 2);
  }

  // Window counts and stop rules that differ between neighbours. The small build packs
  // only one window a lane, so there the last windows differ (40, 56, 44 and 36 steps).
  if (large) {
    add("pack", "pack_windows", {lte(592, kStopCrc, 6), lte(296, kStopStability, 6), lte(424),
                                 lte(488, kStopEither, 6)}, 3);
  } else {
    add("pack", "pack_windows", {lte(40), lte(112, kStopCrc, 6), lte(88, kStopStability, 6),
                                 lte(72, kStopEither, 6)}, 2);
  }

  // One engine of a packed group fenced in the middle of a half-iteration
  if (large) {
    add("pack", "pack_fence_mid", {lte(128, kStopNone, 6), lte(296, kStopNone, 6), lte(128, kStopNone, 6), lte(424)}, 4)
        .fences = {fence_at_half(1, 2, engines({5}))};
  } else {
    add("pack", "pack_fence_mid", {lte(64, kStopNone, 6), lte(104, kStopNone, 6)}, 2).fences = {
        fence_at_half(0, 2, engines({1}))};
  }

  // Blocks committed into groups with fenced engines, each into the free group with the
  // most unfenced engines
  if (large) {
    add("pack", "pack_fence_commit", {lte(128), lte(128), lte(128), lte(128), lte(96)}, 4).fences = {
        fence_at_start(engines({1, 6, 7}))};
  } else {
    add("pack", "pack_fence_commit", {lte(64), lte(40), lte(104)}, 2).fences = {fence_at_start(engines({1}))};
  }

  // A block keeps its mask when a later fence would leave its group without an engine
  if (large) {
    add("pack", "pack_fence_keep", {lte(424, kStopNone, 8), lte(488, kStopNone, 8), lte(128, kStopNone, 6),
                                    lte(296, kStopNone, 6)}, 4)
        .fences = {fence_at_half(1, 2, engines({5})), keep_mask(1, engines({4, 5, 6, 7}), engines({4, 6, 7}))};
  } else {
    add("pack", "pack_fence_keep", {lte(104, kStopNone, 8), lte(112, kStopNone, 8)}, 2).fences = {
        fence_at_half(1, 2, engines({3})), keep_mask(1, engines({2, 3}), engines({2}))};
  }

  // A fence applied to the block in group 0 while the block in group 1 keeps its old mask,
  // with sizes, windows and passes that differ between the groups
  if (large) {
    add("pack", "pack_fence_groups", {lte(424, kStopNone, 8), lte(488, kStopNone, 8), lte(128, kStopNone, 8),
                                      lte(96, kStopNone, 8)}, 4)
        .fences = {fence_at_half(1, 2, engines({5})), keep_mask(1, engines({4, 5, 6, 7}), engines({4, 6, 7})),
                   fence_after(30, engines({1, 4, 5, 6, 7}), 0x3),
                   fence_after(40, engines({1, 4, 5, 6, 7, 14}), 0xB)};
  } else {
    add("pack", "pack_fence_groups", {lte(104, kStopNone, 8), lte(112, kStopNone, 8)}, 2).fences = {
        fence_at_half(1, 2, engines({3})), keep_mask(1, engines({2, 3}), engines({2})),
        fence_after(20, engines({1, 2, 3}), 0x3)};
  }

  // A whole-array block behind packed ones waits for every group, and the blocks behind it
  // wait with it
  if (large) {
    add("pack", "pack_whole_after", {lte(128, kStopNone, 6), lte(296, kStopCrc, 6), lte(128, kStopStability, 6),
                                     lte(1544, kStopNone, 3), lte(128), lte(256)}, 3);
  } else {
    add("pack", "pack_whole_after", {lte(64, kStopNone, 6), lte(40, kStopCrc, 6), lte(1544, kStopNone, 3),
                                     lte(64)}, 2);
  }

  // Skipped whole-array blocks behind a running packed one take no group and are reported
  // at once, and the packed blocks behind them commit without waiting
  if (large) {
    add("pack", "pack_skip", {lte(488, kStopNone, 8), skipped(lte(6144), 0), lte(128, kStopNone, 6),
                              aborted_early(lte(2048), 0), lte(96, kStopCrc, 6)}, 3);
  } else {
    add("pack", "pack_skip", {lte(112, kStopNone, 8), skipped(lte(6144), 0), lte(64, kStopNone, 6),
                              aborted_early(lte(2048), 0), lte(40)}, 2);
  }

  // One packed block aborted while its neighbours run on
  if (large) {
    add("pack", "pack_abort", {lte(128, kStopNone, 6), aborted(lte(296, kStopNone, 6), 2, 1, 2), lte(424),
                               aborted(lte(128, kStopNone, 6), 0, 1, 4), lte(96, kStopStability, 6)}, 4);
  } else {
    add("pack", "pack_abort", {aborted(lte(64, kStopNone, 6), 2, 1, 2), lte(104, kStopCrc, 6),
                               aborted(lte(40, kStopNone, 6), 1, 1, 3), lte(64)}, 2);
  }

  // Whole-array blocks through the same runner: one at a time, in order
  if (large) {
    add("pack", "pack_whole", {lte(512, kStopNone, 3), aborted(lte(1024, kStopNone, 4), 2, 1, 2), skipped(lte(6144), -1),
                               lte(2048, kStopCrc, 6), db(752, kStopNone, 2)}, 1)
        .fences = {fence_at_half(3, 1, 0x00FF)};
  } else {
    add("pack", "pack_whole", {lte(128, kStopNone, 3), aborted(lte(512, kStopNone, 4), 2, 1, 2), skipped(lte(6144), -1),
                               lte(1024, kStopCrc, 6), db(752, kStopNone, 2)}, 1)
        .fences = {fence_at_half(3, 1, 0x3)};
  }

  // The same for the duo-binary code, with LTE blocks beside some of them
  if (large) {
    add("db_pack", "db_pack_four", {db(64, kStopCrc, 8), db(212, kStopStability, 6), db(24, kStopNone, 6),
                                    db(104, kStopEither, 8)}, 4);
    add("db_pack", "db_pack_sizes", {db(128), db(64, kStopCrc, 6), db(212, kStopNone, 3), db(284, kStopNone, 3),
                                     db(80, kStopStability, 6)}, 3);
  } else {
    add("db_pack", "db_pack_four", {db(40, kStopCrc, 8), db(212, kStopStability, 6), db(88), db(24, kStopEither, 8)}, 2);
    add("db_pack", "db_pack_sizes", {db(808, kStopNone, 2), db(40, kStopCrc, 6), db(152), db(36)}, 2);
  }

  // LTE and duo-binary blocks packed together, two of them with output write errors
  {
    PackBlock slverr = large ? lte(296) : db(40);
    slverr.c.dma_resp = 2;
    PackBlock decerr = large ? db(24) : db(88);
    decerr.c.dma_resp = 3;
    if (large) {
      add("db_pack", "db_pack_mixed", {lte(128, kStopCrc, 6), db(64), slverr, db(212, kStopStability, 6), lte(96), decerr}, 4);
    } else {
      add("db_pack", "db_pack_mixed", {lte(64, kStopNone, 6), slverr, lte(40, kStopCrc, 6), decerr}, 2);
    }
  }

  if (large) {
    add("db_pack", "db_pack_fence_keep", {db(104, kStopNone, 8), db(212, kStopNone, 6), db(64, kStopNone, 6),
                                          lte(128, kStopNone, 6)}, 4)
        .fences = {fence_at_half(1, 2, engines({5})), keep_mask(1, engines({4, 5, 6, 7}), engines({4, 6, 7}))};
    add("db_pack", "db_pack_fence_groups", {db(212, kStopNone, 6), db(104, kStopNone, 8), db(64, kStopNone, 8),
                                            db(24, kStopNone, 8)}, 4)
        .fences = {fence_at_half(1, 2, engines({5})), keep_mask(1, engines({4, 5, 6, 7}), engines({4, 6, 7})),
                   fence_after(30, engines({1, 4, 5, 6, 7}), 0x3),
                   fence_after(40, engines({1, 4, 5, 6, 7, 12}), 0xB)};
    add("db_pack", "db_pack_fence_commit", {db(64), db(212, kStopNone, 3), db(24), db(104)}, 4).fences = {
        fence_at_start(engines({2, 4, 5, 8, 9, 10}))};
    add("db_pack", "db_pack_whole_after", {db(64, kStopNone, 6), db(212, kStopCrc, 6), db(752, kStopNone, 3),
                                           db(24)}, 2);
    add("db_pack", "db_pack_skip", {db(212, kStopNone, 6), skipped(db(2400), 0), db(64, kStopNone, 6),
                                    aborted_early(db(1024), 0), db(24, kStopNone, 6)}, 3);
    add("db_pack", "db_pack_abort", {aborted(db(212, kStopNone, 6), 3, 1, 2), db(64, kStopNone, 6),
                                     db(104, kStopCrc, 8), aborted(db(24, kStopNone, 6), 1, 1, 3), db(128)}, 4);
  } else {
    add("db_pack", "db_pack_fence_keep", {db(88, kStopNone, 8), db(212, kStopNone, 6)}, 2).fences = {
        fence_at_half(1, 2, engines({3})), keep_mask(1, engines({2, 3}), engines({2}))};
    add("db_pack", "db_pack_fence_groups", {db(212, kStopNone, 6), db(88, kStopNone, 8)}, 2).fences = {
        fence_at_half(1, 2, engines({3})), keep_mask(1, engines({2, 3}), engines({2})),
        fence_after(20, engines({0, 2, 3}), 0x3)};
    add("db_pack", "db_pack_fence_commit", {db(40), db(24), db(88)}, 2).fences = {fence_at_start(engines({0}))};
    add("db_pack", "db_pack_whole_after", {db(40, kStopNone, 6), db(88, kStopCrc, 6), db(752, kStopNone, 3),
                                           db(24)}, 2);
    add("db_pack", "db_pack_skip", {db(212, kStopNone, 6), skipped(db(2400), 0), db(40, kStopNone, 6),
                                    aborted_early(db(1024), 0), db(24, kStopNone, 6)}, 2);
    add("db_pack", "db_pack_abort", {aborted(db(212, kStopNone, 6), 3, 1, 2), db(40, kStopNone, 6), db(88)}, 2);
  }

  // Resets while packed blocks run, after the commit of the last of them, each followed by
  // packed blocks that must decode exactly
  auto reset_case = [&](const std::string& group, const std::string& name, std::vector<PackBlock> first,
                        std::vector<PackBlock> next, std::vector<unsigned> delays) {
    PackResetCase r;
    r.group = group;
    r.name = name;
    r.first.group = r.next.group = group;
    r.first.name = r.next.name = name;
    r.first.blocks = std::move(first);
    r.next.blocks = std::move(next);
    r.next.concurrent = 2;
    r.block = static_cast<unsigned>(r.first.blocks.size() - 1);
    r.delays = std::move(delays);
    lists.resets.push_back(r);
  };
  const std::vector<unsigned> delays = {0, 1, 2, 3, 4, 6, 9, 13, 19, 28, 41, 60, 88, 129, 190};
  std::vector<unsigned> every(240);
  std::iota(every.begin(), every.end(), 0u);
  for (const bool longer : {false, true}) {
    const std::string prefix = longer ? "long_" : "";
    const std::vector<unsigned>& at = longer ? every : delays;
    if (large) {
      reset_case(prefix + "pack", prefix + "pack_reset",
                 {lte(128, kStopNone, 6), lte(296, kStopNone, 6), lte(128, kStopNone, 6), lte(96, kStopNone, 6)},
                 {lte(128, kStopCrc, 6), lte(96)}, at);
      reset_case(prefix + "db_pack", prefix + "db_pack_reset",
                 {db(64, kStopNone, 6), db(212, kStopNone, 6), db(24, kStopNone, 6), lte(128, kStopNone, 6)},
                 {db(24, kStopStability, 6), db(64)}, at);
    } else {
      reset_case(prefix + "pack", prefix + "pack_reset", {lte(64, kStopNone, 6), lte(104, kStopNone, 6)},
                 {lte(64, kStopCrc, 6), lte(40)}, at);
      reset_case(prefix + "db_pack", prefix + "db_pack_reset", {db(40, kStopNone, 6), db(88, kStopNone, 6)},
                 {db(24, kStopStability, 6), db(40)}, at);
    }
  }

  // Long cases: a stream of the smallest packed blocks filled while the others run, and
  // random sequences of both codes, whole-array and packed, with fences, aborts and skips.
  // The bench fills one copy of a position a cycle, 512 cycles for a K = 128 block of the
  // large build, so a stream keeps only two such blocks decoding.
  {
    std::vector<PackBlock> stream;
    for (unsigned i = 0; i < kJobSlots; ++i) stream.push_back(lte(large ? 128 : 64, kStopNone, 6));
    add("long_pack", "long_pack_stream", stream, 2).preload = 2;
  }
  const std::vector<unsigned> lte_sizes = large ? std::vector<unsigned>{40, 64, 96, 128, 160, 256, 296, 424, 488, 592, 1024, 1544, 6144}
                                                : std::vector<unsigned>{40, 56, 64, 104, 112, 512, 1544, 6144};
  const std::vector<unsigned> db_sizes = large ? std::vector<unsigned>{24, 64, 104, 128, 212, 284, 752, 1024}
                                               : std::vector<unsigned>{24, 40, 88, 212, 808, 752};
  Rng rng(6060);
  for (unsigned r = 0; r < 6; ++r) {
    std::vector<PackBlock> blocks;
    for (unsigned i = 0; i < kJobSlots; ++i) {
      const bool duo = rng.below(2) != 0;
      const unsigned size = duo ? db_sizes[rng.below(static_cast<unsigned>(db_sizes.size()))]
                                : lte_sizes[rng.below(static_cast<unsigned>(lte_sizes.size()))];
      const unsigned stop = rng.below(4);
      PackBlock b = block(duo ? kCodeDuoBinary : kCodeLte, size, stop, 2 + rng.below(5), false);
      b.c.ebn0_db = 0.5 + 0.25 * rng.below(8);
      const unsigned roll = rng.below(20);
      if (roll == 0) {
        b = skipped(b, -1);
      } else if (roll == 1) {
        b = aborted_early(b, -1);
      } else if (roll <= 3) {
        b = aborted(b, static_cast<int>(rng.below(2 * b.c.it_max > 1 ? 2 : 1)), 1 + rng.below(3), 4);
      }
      blocks.push_back(b);
    }
    PackCase& pc = add("long_pack", "long_pack_random_" + std::to_string(r), blocks, 1);
    pc.fences.push_back(fence_at_start(rng.below(2) ? 0 : rng.below(kAllEngines) & ~(1u << rng.below(kNumSiso))));
    for (unsigned f = rng.below(4); f > 0; --f) {
      pc.fences.push_back(fence_after(100 + rng.below(2000), rng.below(kAllEngines) & ~(1u << rng.below(kNumSiso)), 0));
    }
  }

  // PERF_BLOCKS counts the blocks decoded to the end, which leaves out the skipped block and
  // the one whose abort bit was set before its offer
  if (large) {
    add("pack", "pack_block_count", {lte(488, kStopNone, 8), skipped(lte(6144), -1), lte(128, kStopCrc, 6),
                                     aborted_early(lte(2048), -1), lte(96)}, 3)
        .count_decoded = true;
  } else {
    add("pack", "pack_block_count", {lte(112, kStopNone, 8), skipped(lte(6144), -1), lte(64, kStopCrc, 6),
                                     aborted_early(lte(2048), -1), lte(40)}, 2)
        .count_decoded = true;
  }

  return lists;
}

// The model's group rule and store depths, which the bench relies on, against the examples
// and the store table of the microarchitecture
bool check_group_rule(const std::string& name) {
  const StoreWords d = store_words(kNumSiso);
  std::ostringstream problems;
  const bool large = kNumSiso >= 16;
  const unsigned want[5] = {large ? 196u : 768u, large ? 196u : 192u, large ? 12u : 48u, large ? 416u : 1632u,
                            large ? 69u : 408u};
  const unsigned seen[5] = {d.ext_bank, d.hd, d.boundary, d.cb_pool, d.region_cap};
  for (unsigned i = 0; i < 5; ++i) {
    if (want[i] != seen[i]) problems << "store depth " << i << " is " << seen[i] << ", expected " << want[i] << "; ";
  }
  struct Example {
    bool duo;
    unsigned size, group, words;
  };
  const std::vector<Example> examples =
      large ? std::vector<Example>{{false, 128, 4, 16}, {false, 6088, 16, 0}, {true, 752, 16, 0}, {false, 1544, 16, 0}}
            : std::vector<Example>{{false, 64, 2, 16}};
  for (const Example& e : examples) {
    const LaneGeometry g = e.duo ? couple_geometry(e.size) : lane_geometry(e.size, kNumSiso);
    const groups::Grouping grouping = groups::grouping(g, e.duo, e.size, kNumSiso);
    if (grouping.size != e.group || (e.words != 0 && grouping.words != e.words)) {
      problems << (e.duo ? "N=" : "K=") << e.size << " takes G=" << grouping.size << " with " << grouping.words
               << " words; ";
    }
  }
  if (!problems.str().empty()) {
    std::printf("FAIL %s: %s\n", name.c_str(), problems.str().c_str());
    return false;
  }
  std::printf("PASS %s (store depths %u, %u, %u, pool %u, packed region cap %u)\n", name.c_str(), d.ext_bank, d.hd,
              d.boundary, d.cb_pool, d.region_cap);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // A failed assertion fails its case and the run goes on, unless a limit is given
  bool limit_given = false;
  for (int i = 1; i < argc; ++i) limit_given |= std::string(argv[i]).rfind("+verilator+error+limit+", 0) == 0;
  if (!limit_given) context->errorLimit(1 << 30);

  std::set<std::string> wanted;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+cases=", 0) == 0) {
      std::stringstream list(arg.substr(7));
      std::string item;
      while (std::getline(list, item, ',')) {
        if (!item.empty()) wanted.insert(item);
      }
    }
  }

  // "lte" and "db" select every group of one code, the duo-binary groups being the db_ ones.
  // The long_ groups run only when named, with "long" or with "all".
  auto selected = [&](const std::string& group, const std::string& name) {
    if (wanted.empty() || wanted.count("all") || wanted.count(group) || wanted.count(name)) return true;
    if (group.rfind("long_", 0) == 0) return wanted.count("long") != 0;
    return wanted.count(group.rfind("db_", 0) == 0 ? "db" : "lte") != 0;
  };

  Bench bench(context.get());
  for (const Case& c : all_cases()) {
    if (selected(c.group, c.name)) bench.run(c);
  }
  for (const AbortCase& a : abort_cases()) {
    if (selected(a.group, a.name)) bench.run_abort(a);
  }
  for (const ResetCase& r : reset_cases()) {
    if (selected(r.first.group, r.name)) bench.run_reset(r);
  }
  if (selected("pack", "pack_rule")) ++(check_group_rule("pack_rule") ? bench.passed : bench.failed);
  const PackLists packed = pack_cases();
  for (const PackCase& pc : packed.cases) {
    if (selected(pc.group, pc.name)) bench.run_pack(pc);
  }
  for (const PackResetCase& r : packed.resets) {
    if (selected(r.group, r.name)) bench.run_pack_reset(r);
  }
  for (const auto& line : bench.half_lengths) std::printf("timing %s\n", line.c_str());
  for (const auto& line : bench.abort_gaps) std::printf("abort %s\n", line.c_str());
  for (const auto& line : bench.pair_gaps) std::printf("pair %s\n", line.c_str());
  std::printf("%d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed == 0 && bench.passed > 0 ? 0 : 1;
}
