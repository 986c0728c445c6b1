// Engine groups of decode blocks, as the benches that play the context unit and rate recovery see them
#ifndef DECODER_GROUPS_H
#define DECODER_GROUPS_H

#include "mct_model.h"

namespace groups {

struct Grouping {
  unsigned size = 0;
  unsigned log = 0;
  unsigned p = 0;
  unsigned rows = 0;   // rows of a sub-block
  unsigned words = 0;  // code block region, words a bank
};

// The model's group rule, with the rows of a sub-block that the layout needs. A duo-binary
// couple fills a row, and an LTE row holds two steps.
inline Grouping grouping(const mct::LaneGeometry& geometry, bool duobinary, unsigned k_or_n, unsigned num_siso) {
  const mct::GroupChoice choice =
      mct::group_size(duobinary ? mct::kCodeDuoBinary : mct::kCodeLte, k_or_n, num_siso);
  Grouping out;
  out.size = choice.g;
  out.log = choice.group_log;
  out.p = choice.p;
  out.rows = duobinary ? geometry.m : geometry.m / 2;
  out.words = choice.region;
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
