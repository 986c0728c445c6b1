// Engine groups of decode blocks, as the benches that play the context unit and rate recovery see them
#ifndef DECODER_GROUPS_H
#define DECODER_GROUPS_H

#include <algorithm>

#include "mct_model.h"

namespace groups {

// Blocks that decode at once, and engines of a segment
inline unsigned segments(unsigned num_siso) { return num_siso >= 16 ? 4 : 2; }
inline unsigned segment_engines(unsigned num_siso) { return num_siso / segments(num_siso); }

// Store depths of a build, the worst case over every K from 40 to 6,144 in steps of 8
struct Depths {
  unsigned ext = 0;
  unsigned hd = 0;
  unsigned bnd = 0;
  unsigned pool = 0;
  unsigned cap = 0;
};

inline Depths depths(unsigned num_siso) {
  Depths d;
  for (unsigned k = 40; k <= 6144; k += 8) {
    const mct::LaneGeometry g = mct::lane_geometry(k, num_siso);
    d.ext = std::max(d.ext, ((g.m / 2 - 1) / num_siso + 1) * g.p);
    d.hd = std::max(d.hd, (g.m + 31) / 32 * g.p);
    d.bnd = std::max(d.bnd, (g.windows * g.p + num_siso - 1) / num_siso);
  }
  d.pool = 2 * d.ext + d.ext / 8;
  d.cap = d.pool / (segments(num_siso) + 2);
  return d;
}

struct Grouping {
  unsigned size = 0;
  unsigned log = 0;
  unsigned rows = 0;   // rows of a sub-block
  unsigned words = 0;  // code block region, words a bank
};

// The smallest group from S/Q up that holds the lanes and whose region, boundary words and
// decision chunks fit. The whole array always qualifies.
inline Grouping grouping(const mct::LaneGeometry& g, bool duobinary, unsigned num_siso) {
  const Depths d = depths(num_siso);
  const unsigned rows = duobinary ? g.m : g.m / 2;
  const unsigned decisions = duobinary ? 2 * g.m : g.m;
  Grouping out;
  out.rows = rows;
  for (unsigned size = segment_engines(num_siso), log = 0; size <= num_siso; size *= 2, ++log) {
    const unsigned words = ((rows - 1) / size + 1) * g.p;
    bool fits = size == num_siso;
    if (!fits && size >= g.p) {
      const unsigned boundary = (g.p * g.windows + size - 1) / size;
      const unsigned chunk = 32 * size / num_siso;
      const unsigned chunks = (decisions + chunk - 1) / chunk * g.p;
      fits = words <= d.cap && words <= d.ext && boundary <= d.bnd && chunks <= d.hd;
    }
    if (fits) {
      out.size = size;
      out.log = log;
      out.words = words;
      return out;
    }
  }
  return out;
}

// Row r of sub-block b sits in bank (r + b) mod G of its group, at word floor(r/G)·P + b
inline mct::BankLocation group_location(unsigned sub_block, unsigned row, unsigned size, unsigned p) {
  mct::BankLocation location;
  location.bank = (row + sub_block) % size;
  location.word = row / size * p + sub_block;
  return location;
}

}  // namespace groups

#endif
