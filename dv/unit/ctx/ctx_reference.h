// Descriptor rules and derived job values, written from the specification
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <numeric>

namespace ctx_ref {

using Words = std::array<uint32_t, 16>;

enum Reason : unsigned {
  kNone = 0,
  kOp = 1,
  kKRange = 2,
  kF1Even = 3,
  kF2Odd = 4,
  kFRange = 5,
  kQppNotPerm = 6,
  kEBelowK = 7,
  kReserved = 8,
  kFiller = 9,
  kNcb = 10,
  kIter = 11,
  kScale = 12,
  kAlign = 13
};

// Fields of a descriptor, reserved bits left in the raw words
struct Descriptor {
  unsigned op = 0, algo = 1, crc = 0, stop = 0, harq = 0, rv = 0, tag = 0;
  unsigned k = 40, filler = 0, f1 = 3, f2 = 10, e = 120, ncb = 0, scale = 16;
  unsigned it_min = 0, it_max = 8;
  uint64_t in = 0, harq_in = 0, harq_out = 0, out = 0;
  Words rsvd{};

  Words pack() const {
    Words w = rsvd;
    w[0] |= (op & 0xF) | (algo & 1) << 4 | (crc & 3) << 5 | (stop & 3) << 7 | (harq & 3) << 9 |
            (rv & 3) << 11 | (tag & 0xFFFF) << 16;
    w[1] |= (k & 0x1FFF) | (filler & 0x1FFF) << 16;
    w[2] |= (f1 & 0x1FFF) | (f2 & 0x1FFF) << 16;
    w[3] |= e & 0xFFFFF;
    w[4] |= (ncb & 0x7FFF) | (scale & 0x1F) << 16 | (it_min & 0xF) << 24 | (it_max & 0xF) << 28;
    const uint64_t addresses[4] = {in, harq_in, harq_out, out};
    for (int i = 0; i < 4; i++) {
      w[6 + 2 * i] |= static_cast<uint32_t>(addresses[i]);
      w[7 + 2 * i] |= static_cast<uint32_t>(addresses[i] >> 32);
    }
    return w;
  }
};

inline unsigned rows_of(unsigned k) { return (k + 4 + 31) / 32; }
inline unsigned kw_of(unsigned k) { return 96 * rows_of(k); }

// Reserved bit masks per word (1 = reserved)
inline Words reserved_masks() {
  Words m{};
  m[0] = 0x0000E000;
  m[1] = 0xE000E000;
  m[2] = 0xE000E000;
  m[3] = 0xFFF00000;
  m[4] = 0x00E08000;
  m[5] = 0xFFFFFFFF;
  for (int i = 0; i < 4; i++) m[7 + 2 * i] = 0xFFFFFF00;
  m[14] = 0xFFFFFFFF;
  m[15] = 0xFFFFFFFF;
  return m;
}

// Fields as the block reads them, reserved bits kept aside
inline Descriptor unpack(const Words& w) {
  Descriptor d;
  d.op = w[0] & 0xF;
  d.algo = (w[0] >> 4) & 1;
  d.crc = (w[0] >> 5) & 3;
  d.stop = (w[0] >> 7) & 3;
  d.harq = (w[0] >> 9) & 3;
  d.rv = (w[0] >> 11) & 3;
  d.tag = w[0] >> 16;
  d.k = w[1] & 0x1FFF;
  d.filler = (w[1] >> 16) & 0x1FFF;
  d.f1 = w[2] & 0x1FFF;
  d.f2 = (w[2] >> 16) & 0x1FFF;
  d.e = w[3] & 0xFFFFF;
  d.ncb = w[4] & 0x7FFF;
  d.scale = (w[4] >> 16) & 0x1F;
  d.it_min = (w[4] >> 24) & 0xF;
  d.it_max = w[4] >> 28;
  uint64_t* addresses[4] = {&d.in, &d.harq_in, &d.harq_out, &d.out};
  for (int i = 0; i < 4; i++) {
    *addresses[i] = (static_cast<uint64_t>(w[7 + 2 * i] & 0xFF) << 32) | w[6 + 2 * i];
  }
  const Words masks = reserved_masks();
  for (int i = 0; i < 16; i++) d.rsvd[i] = w[i] & masks[i];
  return d;
}

inline bool qpp_is_permutation(unsigned k, unsigned f1, unsigned f2) {
  if (std::gcd(f1, k) != 1) return false;
  unsigned rest = k;
  for (unsigned prime = 2; prime * prime <= rest; prime++) {
    if (rest % prime) continue;
    if (f2 % prime) return false;
    while (rest % prime == 0) rest /= prime;
  }
  return rest == 1 || f2 % rest == 0;
}

inline unsigned validate(const Words& w) {
  const unsigned op = w[0] & 0xF, crc = (w[0] >> 5) & 3, harq = (w[0] >> 9) & 3;
  const unsigned k = w[1] & 0x1FFF, filler = (w[1] >> 16) & 0x1FFF;
  const unsigned f1 = w[2] & 0x1FFF, f2 = (w[2] >> 16) & 0x1FFF;
  const unsigned e = w[3] & 0xFFFFF, ncb = w[4] & 0x7FFF, scale = (w[4] >> 16) & 0x1F;
  const unsigned it_min = (w[4] >> 24) & 0xF, it_max = w[4] >> 28;
  const bool decode = op == 0;
  if (op > 1) return kOp;
  if (k % 8 || k < 40 || k > 6144) return kKRange;
  if (f1 % 2 == 0) return kF1Even;
  if (f2 % 2) return kF2Odd;
  if (f1 >= k || f2 >= k) return kFRange;
  if (!qpp_is_permutation(k, f1, f2)) return kQppNotPerm;
  if (e < k) return kEBelowK;
  const Words masks = reserved_masks();
  for (int i = 0; i < 16; i++) {
    if (w[i] & masks[i]) return kReserved;
  }
  if (crc == 3 || harq == 3) return kReserved;
  if (filler >= k) return kFiller;
  if (ncb != 0 && (ncb < k || ncb > kw_of(k))) return kNcb;
  if (decode && (it_max == 0 || it_max < it_min)) return kIter;
  if (decode && scale > 16) return kScale;
  auto low = [&](int word) { return w[word] & 0x3F; };
  bool aligned = low(6) == 0 && low(12) == 0;
  if (decode && harq == 2 && low(8)) aligned = false;
  if (decode && harq != 0 && low(10)) aligned = false;
  if (!aligned) return kAlign;
  return kNone;
}

// LTE lane count: the largest p up to the engine count with 2p | K and K/p >= 32
inline unsigned lte_lanes(unsigned siso, unsigned k) {
  for (unsigned p = siso; p > 1; p--) {
    if (k % (2 * p) == 0 && k / p >= 32) return p;
  }
  return 1;
}

// Store depths of a build, each the worst case over every legal K of a whole-array block
struct StoreWords {
  unsigned bank = 0, decisions = 0, boundary = 0, region_cap = 0;
};

inline StoreWords store_words(unsigned siso) {
  StoreWords words;
  for (unsigned k = 40; k <= 6144; k += 8) {
    const unsigned p = lte_lanes(siso, k), m = k / p;
    words.bank = std::max(words.bank, ((m / 2 - 1) / siso + 1) * p);
    words.decisions = std::max(words.decisions, (m + 31) / 32 * p);
    words.boundary = std::max(words.boundary, ((m / 32) * p + siso - 1) / siso);
  }
  const unsigned segments = siso >= 16 ? 4 : 2;
  words.region_cap = (2 * words.bank + words.bank / 8) / (segments + 2);
  return words;
}

// Group of a block: the smallest G from S/Q up with G >= P that, below S, keeps its code block
// region within the cap and its boundary and hard-decision words within their stores.
// Rows are step pairs (LTE) or couples (duo-binary), decisions are M or 2M.
struct Group {
  unsigned log = 0, size = 0, region_words = 0;
};

inline Group group_of(unsigned siso, unsigned p, unsigned rows, unsigned windows,
                      unsigned decisions) {
  static const StoreWords words = store_words(siso);
  const unsigned segments = siso >= 16 ? 4 : 2;
  Group group;
  for (group.size = siso / segments;; group.size *= 2, group.log++) {
    group.region_words = ((rows - 1) / group.size + 1) * p;
    if (group.size == siso) break;
    const unsigned chunk = 32 * group.size / siso;
    if (group.size >= p && group.region_words <= words.region_cap &&
        group.region_words <= words.bank &&
        (p * windows + group.size - 1) / group.size <= words.boundary &&
        (decisions + chunk - 1) / chunk * p <= words.decisions) {
      break;
    }
  }
  return group;
}

struct Derived {
  unsigned p = 0, m = 0, windows = 0, last_window_r4 = 0, group_log = 0;
  unsigned lane_q0[16] = {}, lane_c[16] = {};
  unsigned delta_q0 = 0, delta_r0 = 0, second_q = 0, second_r = 0;
  unsigned rows = 0, ncb = 0, k0 = 0, cb_words = 0;
};

inline Derived derive(unsigned siso, unsigned k, unsigned f1, unsigned f2, unsigned ncb,
                      unsigned rv) {
  Derived d;
  for (unsigned p = siso; p >= 1; p--) {
    if (k % (2 * p) == 0 && k / p >= 32) {
      d.p = p;
      break;
    }
  }
  d.m = k / d.p;
  d.windows = d.m / 32;
  d.last_window_r4 = (d.m - 32 * (d.windows - 1)) / 2;
  for (unsigned b = 0; b < siso; b++) {
    const uint64_t x = static_cast<uint64_t>(b) * d.m;
    const uint64_t pi = (f1 * x + static_cast<uint64_t>(f2) * x % k * x) % k;
    d.lane_q0[b] = b < d.p ? static_cast<unsigned>(pi / d.m) : 0;
    d.lane_c[b] = b < d.p ? (2 * f2 * b) % d.p : 0;
  }
  const unsigned delta = (f1 + f2) % k, second = (2 * f2) % k;
  d.delta_q0 = delta / d.m;
  d.delta_r0 = delta % d.m;
  d.second_q = second / d.m;
  d.second_r = second % d.m;
  d.rows = rows_of(k);
  d.ncb = ncb ? ncb : kw_of(k);
  const unsigned repeat = (d.ncb + 8 * d.rows - 1) / (8 * d.rows);
  d.k0 = (d.rows * (2 * repeat * rv + 2)) % d.ncb;
  const Group group = group_of(siso, d.p, d.m / 2, d.windows, d.m);
  d.group_log = group.log;
  d.cb_words = group.region_words;
  return d;
}

}  // namespace ctx_ref
