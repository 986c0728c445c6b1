// Group size of a block on a build that packs small blocks
#include <algorithm>

#include "mct_model.h"

namespace mct {

namespace {

unsigned ceil_div(unsigned a, unsigned b) { return (a + b - 1) / b; }

// Region of a block on G banks: rows of a sub-block spread over G banks, P words a row group
unsigned region_on(unsigned rows, unsigned p, unsigned g) { return ((rows - 1) / g + 1) * p; }

}  // namespace

unsigned pack_segments(unsigned num_siso) { return num_siso >= 16 ? 4 : 2; }

StoreWords store_words(unsigned num_siso) {
  StoreWords words;
  for (unsigned k = 40; k <= 6144; k += 8) {
    const LaneGeometry geometry = lane_geometry(k, num_siso);
    words.ext_bank = std::max(words.ext_bank, region_words(geometry, num_siso));
    words.hd = std::max(words.hd, ceil_div(geometry.m, 32) * geometry.p);
    words.boundary =
        std::max(words.boundary, ceil_div(geometry.windows * geometry.p, num_siso));
  }
  words.cb_pool = 2 * words.ext_bank + words.ext_bank / 8;
  words.region_cap = words.cb_pool / (pack_segments(num_siso) + 2);
  return words;
}

GroupChoice group_size(unsigned code, unsigned k_or_n, unsigned num_siso) {
  const bool duobinary = code == kCodeDuoBinary;
  const LaneGeometry geometry =
      duobinary ? db_lane_geometry(k_or_n, num_siso) : lane_geometry(k_or_n, num_siso);
  const unsigned p = geometry.p;
  const unsigned rows = duobinary ? geometry.m : geometry.m / 2;
  const unsigned decisions = duobinary ? 2 * geometry.m : geometry.m;
  const StoreWords words = store_words(num_siso);
  const unsigned engines_a_segment = num_siso / pack_segments(num_siso);

  GroupChoice choice;
  choice.p = p;
  for (unsigned group_log = 0;; ++group_log) {
    const unsigned g = engines_a_segment << group_log;
    const unsigned region = region_on(rows, p, g);
    bool fits = g >= p;
    if (fits && g < num_siso) {
      // Decisions of a chunk: 32 G/S, so S must divide 32 G
      const unsigned chunk = 32 * g / num_siso;
      fits = region <= words.region_cap && region <= words.ext_bank &&
             ceil_div(p * geometry.windows, g) <= words.boundary &&
             ceil_div(decisions, chunk) * p <= words.hd;
    }
    if (fits || g >= num_siso) {
      choice.group_log = group_log;
      choice.g = g;
      choice.region = region;
      return choice;
    }
  }
}

}  // namespace mct
