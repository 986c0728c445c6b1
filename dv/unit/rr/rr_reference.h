// Rate recovery written straight from the specification formulas
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <vector>

namespace rr {

enum Harq { kHarqNone = 0, kHarqStore = 1, kHarqCombine = 2 };

struct Params {
  int k = 40;
  int filler = 0;
  int e = 132;
  int rv = 0;
  int ncb = 0;  // resolved, never 0
  int harq = kHarqNone;
  std::array<int, 32> colperm{};
};

struct Result {
  std::vector<int8_t> buffer;               // Kw soft values in circular-buffer order
  std::array<std::vector<int>, 3> stream;   // d0, d1, d2 after sat6 and filler, K+4 each
};

// Engine groups. A block of G engines is written row r of sub-block b in bank
// g·G + (r + b) mod G at word floor(r/G)·P + b, in every group g of the array.
inline int pack_segments(int siso) { return siso >= 16 ? 4 : 2; }

inline int lanes_for(int k, int siso) {
  for (int p = siso; p > 1; p--) {
    if (k % (2 * p) == 0 && k / p >= 32) return p;
  }
  return 1;
}

// Store depths of a build, the worst case over every legal K
struct Depths {
  int ext_bank = 0;
  int hd = 0;
  int bnd = 0;
  int region_cap = 0;
};

inline Depths depths_of(int siso) {
  Depths depths;
  for (int k = 40; k <= 6144; k += 8) {
    int p = lanes_for(k, siso);
    int m = k / p;
    depths.ext_bank = std::max(depths.ext_bank, ((m / 2 - 1) / siso + 1) * p);
    depths.hd = std::max(depths.hd, ((m + 31) / 32) * p);
    depths.bnd = std::max(depths.bnd, ((m / 32) * p + siso - 1) / siso);
  }
  int pool = 2 * depths.ext_bank + depths.ext_bank / 8;
  depths.region_cap = pool / (pack_segments(siso) + 2);
  return depths;
}

// Lane shape of a block: rows a sub-block, windows a lane and decisions a sub-block
struct Shape {
  int p = 1;
  int m = 0;
  int rows = 0;
  int windows = 0;
  int decisions = 0;
};

inline Shape lte_shape(int k, int siso) {
  Shape shape;
  shape.p = lanes_for(k, siso);
  shape.m = k / shape.p;
  shape.rows = shape.m / 2;
  shape.windows = shape.m / 32;
  shape.decisions = shape.m;
  return shape;
}

inline Shape db_shape(int p, int m) {
  Shape shape;
  shape.p = p;
  shape.m = m;
  shape.rows = m;
  shape.windows = m / 16;
  shape.decisions = 2 * m;
  return shape;
}

// Smallest group that holds P lanes and whose region and stores fit
inline int group_for(const Shape& shape, int siso) {
  const Depths depths = depths_of(siso);
  for (int g = siso / pack_segments(siso); g < siso; g *= 2) {
    if (g < shape.p) continue;
    int region = ((shape.rows - 1) / g + 1) * shape.p;
    int chunk = 32 * g / siso;
    if (region > depths.region_cap || region > depths.ext_bank) continue;
    if ((shape.p * shape.windows + g - 1) / g > depths.bnd) continue;
    if ((shape.decisions + chunk - 1) / chunk * shape.p > depths.hd) continue;
    return g;
  }
  return siso;
}

// group_log of rr_job_t: G = (S/Q) << group_log
inline int group_log_of(int group, int siso) {
  int log = 0;
  while ((siso / pack_segments(siso)) << log < group) log++;
  return log;
}

// Bank within group 0 and word of row r of sub-block b, before cb_base
struct Place {
  int bank = 0;
  int word = 0;
};

inline Place place_of(int row, int sub, int p, int group) {
  Place place;
  place.bank = (row + sub) % group;
  place.word = (row / group) * p + sub;
  return place;
}

inline int rows_of(int k) { return (k + 4 + 31) / 32; }
inline int kw_of(int k) { return 96 * rows_of(k); }

inline int start_position(int k, int ncb, int rv) {
  int rows = rows_of(k);
  int ratio = (ncb + 8 * rows - 1) / (8 * rows);
  return rows * (2 * ratio * rv + 2);
}

inline int sat(int value, int limit) {
  return value > limit ? limit : (value < -limit ? -limit : value);
}

// Stream and v index of circular-buffer position n
inline void position_source(int n, int kpi, int& stream, int& index) {
  if (n < kpi) {
    stream = 0;
    index = n;
  } else {
    stream = 1 + ((n - kpi) & 1);
    index = (n - kpi) >> 1;
  }
}

// Padded y index behind v index k of a stream
inline int y_index(const Params& p, int stream, int k) {
  int rows = rows_of(p.k);
  int kpi = 32 * rows;
  int col = k / rows;
  int row = k % rows;
  int y = p.colperm[col] + 32 * row;
  if (stream == 2) y = (y + 1) % kpi;
  return y;
}

inline bool is_null(const Params& p, int n) {
  int rows = rows_of(p.k);
  int kpi = 32 * rows;
  int nd = kpi - (p.k + 4);
  int stream, index;
  position_source(n, kpi, stream, index);
  int y = y_index(p, stream, index);
  if (y < nd) return true;
  return stream < 2 && (y - nd) < p.filler;
}

inline Result recover(const Params& p, const std::vector<int8_t>& llr,
                      const std::vector<int8_t>& harq_in) {
  int rows = rows_of(p.k);
  int kpi = 32 * rows;
  int kw = 3 * kpi;
  int nd = kpi - (p.k + 4);
  Result result;
  result.buffer.assign(kw, 0);

  // Initial soft buffer, a HARQ-in byte of -128 read as -127
  for (int n = 0; n < kw; n++) {
    if (p.harq == kHarqCombine && n < p.ncb && !is_null(p, n)) {
      result.buffer[n] = static_cast<int8_t>(sat(harq_in[n], 127));
    }
  }

  // Bit selection in reverse
  int k0 = start_position(p.k, p.ncb, p.rv);
  int used = 0;
  for (long j = 0; used < p.e; j++) {
    int n = static_cast<int>((k0 + j) % p.ncb);
    if (is_null(p, n)) continue;
    result.buffer[n] = static_cast<int8_t>(sat(result.buffer[n] + llr[used], 127));
    used++;
  }

  // Inverse column permutation
  std::array<int, 32> inverse{};
  for (int col = 0; col < 32; col++) inverse[p.colperm[col]] = col;

  // Decoder streams
  for (int stream = 0; stream < 3; stream++) {
    result.stream[stream].assign(p.k + 4, 0);
    for (int x = 0; x < p.k + 4; x++) {
      int y = x + nd;
      int z = (stream == 2) ? (y - 1 + kpi) % kpi : y;
      int k = inverse[z % 32] * rows + z / 32;
      int n = (stream == 0) ? k : kpi + 2 * k + (stream - 1);
      int value = sat(result.buffer[n], 31);
      if (stream < 2 && x < p.filler) value = 31;
      result.stream[stream][x] = value;
    }
  }
  return result;
}

}  // namespace rr
