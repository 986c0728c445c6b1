// Rows of each low column port that a bit selection window can reach
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <vector>

#include "mct_model.h"

namespace {

constexpr unsigned kPorts = 16;
constexpr unsigned kColumns = 32;
constexpr unsigned kWindowPositions = 64;
constexpr unsigned kStreams = 3;
constexpr unsigned kKMin = 40;
constexpr unsigned kKMax = 6144;

// Largest row + 1 per port and stream, with the job that first reached it
struct Reach {
  unsigned rows[kPorts + 1][kStreams] = {};
  unsigned k[kPorts + 1][kStreams] = {};
  unsigned ncb[kPorts + 1][kStreams] = {};
  unsigned rv[kPorts + 1][kStreams] = {};
};

// Block sizes of the LTE turbo code
bool is_lte_size(unsigned k) {
  if (k <= 512) return k % 8 == 0;
  if (k <= 1024) return k % 16 == 0;
  if (k <= 2048) return k % 32 == 0;
  return k % 64 == 0;
}

unsigned rows_of(unsigned k) { return (k + 4 + kColumns - 1) / kColumns; }

struct Job {
  unsigned k;
  unsigned rows;
  unsigned ncb;
  unsigned rv;
};

void record(Reach& reach, const Job& job, unsigned port, unsigned stream, unsigned row) {
  if (row + 1 > reach.rows[port][stream]) {
    reach.rows[port][stream] = row + 1;
    reach.k[port][stream] = job.k;
    reach.ncb[port][stream] = job.ncb;
    reach.rv[port][stream] = job.rv;
  }
}

// One window from circular buffer position n, as the architecture gives it:
// 64 positions of v0 or 32 rows of v1 and v2, never into the column after
// port 16, past the end of v0 or past Ncb. Returns the next window's start.
unsigned window(Reach& reach, const Job& job, unsigned n) {
  const unsigned rows = job.rows;
  const unsigned kpi = kColumns * rows;
  const bool parity = n >= kpi;
  const unsigned first = parity ? (n - kpi) / 2 : n;
  const unsigned slot = first / rows;
  const unsigned length = parity ? kWindowPositions / 2 : kWindowPositions;
  const unsigned end = std::min({first + length, (slot + kPorts + 1) * rows, kpi});

  const unsigned base = parity ? kpi : 0;
  const unsigned scale = parity ? 2 : 1;
  const unsigned stop = std::min(base + scale * end, job.ncb);
  for (unsigned position = n; position < stop; ++position) {
    const unsigned index = (position - base) / scale;
    const unsigned port = index / rows - slot;
    if (port == 0) continue;
    const unsigned stream = parity ? 1 + (position - base) % 2 : 0;
    record(reach, job, port, stream, index % rows);
  }

  if (base + scale * end >= job.ncb) return 0;
  if (end == kpi) return kpi;
  return base + scale * end;
}

// Walks of one R. A walk is fixed by where its windows start, so we take Ncb
// from the largest down and stop a walk at the first window start that an
// earlier walk passed, whose Ncb was as large or larger.
void walk_rows(Reach& reach, unsigned rows, unsigned k_min) {
  const unsigned kpi = kColumns * rows;
  const unsigned kw = 3 * kpi;
  std::vector<bool> seen(kw, false);
  for (unsigned ncb = kw; ncb >= k_min; --ncb) {
    for (unsigned rv = 0; rv < 4; ++rv) {
      const Job job{k_min, rows, ncb, rv};
      unsigned n = mct::start_position(rows, ncb, rv) % ncb;
      for (int pass = 0; pass < 2; ++pass) {
        while (true) {
          const unsigned key = n >= kpi ? n - (n - kpi) % 2 : n;
          if (seen[key]) break;
          seen[key] = true;
          n = window(reach, job, n);
          if (n == 0) break;
        }
        n = 0;
      }
    }
  }
}

// Rows of port p if a window could start at any row of its column. The
// port's column starts at least (p - 1)·R + 1 rows into a window of W rows,
// so the port keeps at most min(R, W - 1 - (p - 1)·R) of them.
unsigned closed_form(unsigned port, unsigned length) {
  unsigned most = 0;
  for (unsigned rows = rows_of(kKMin); rows <= rows_of(kKMax); ++rows) {
    if ((port - 1) * rows + 1 >= length) continue;
    most = std::max(most, std::min(rows, length - 1 - (port - 1) * rows));
  }
  return most;
}

}  // namespace

int main(int argc, char** argv) {
  bool lte_only = false;
  bool table = false;
  bool package = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--lte")) {
      lte_only = true;
    } else if (!std::strcmp(argv[i], "--table")) {
      table = true;
    } else if (!std::strcmp(argv[i], "--package")) {
      package = true;
    } else {
      std::fprintf(stderr, "usage: low_reach [--lte] [--table | --package]\n");
      return 2;
    }
  }

  // Every K that validation admits, or only the LTE sizes. Jobs of one R
  // differ only in the smallest Ncb they allow.
  Reach reach;
  unsigned sizes = 0;
  for (unsigned rows = rows_of(kKMin); rows <= rows_of(kKMax); ++rows) {
    unsigned k_min = 0;
    for (unsigned k = kKMin; k <= kKMax && !k_min; k += 8) {
      if (rows_of(k) == rows && (!lte_only || is_lte_size(k))) k_min = k;
    }
    if (!k_min) continue;
    walk_rows(reach, rows, k_min);
    ++sizes;
  }

  // Streams 1 and 2 share a bound, so a difference between them is an error
  for (unsigned port = 1; port <= kPorts; ++port) {
    if (reach.rows[port][1] != reach.rows[port][2]) {
      std::fprintf(stderr, "port %u: v1 and v2 reach different rows\n", port);
      return 1;
    }
  }

  if (package) {
    std::printf("// Generated by dv/model/low_reach.cpp (make -C dv/model low-rows), do not edit\n");
    std::printf("package mct_enc_low_pkg;\n\n");
    std::printf("  // Rows of low column port p that a window can reach, region 0 for v0 and\n");
    std::printf("  // region 1 for v1 and v2, over every job that validation admits\n");
    std::printf("  localparam int unsigned ReachPorts = %u;\n", kPorts);
    std::printf("  localparam int unsigned ReachWindowRows = %u;\n", kWindowPositions);
    std::printf("  localparam int unsigned ReachRows[2][%u] = '{\n", kPorts + 1);
    for (unsigned region = 0; region < 2; ++region) {
      std::printf("      '{0");
      for (unsigned port = 1; port <= kPorts; ++port) std::printf(", %u", reach.rows[port][region]);
      std::printf("}%s\n", region == 0 ? "," : "");
    }
    std::printf("  };\n\nendpackage\n");
    return 0;
  }

  if (table) {
    for (unsigned port = 1; port <= kPorts; ++port) {
      std::printf("%u %u %u %u\n", port, reach.rows[port][0], reach.rows[port][1],
                  reach.rows[port][2]);
    }
    return 0;
  }

  std::printf("%u values of R walked, every Ncb and rv of each\n", sizes);
  std::printf("port  v0 rows  v1 rows  v2 rows  any start v0  any start v1, v2  job that reaches it (K, Ncb, rv)\n");
  unsigned mismatches = 0;
  for (unsigned port = 1; port <= kPorts; ++port) {
    const unsigned form0 = closed_form(port, kWindowPositions);
    const unsigned form12 = closed_form(port, kWindowPositions / 2);
    std::printf("%4u  %7u  %7u  %7u  %12u  %16u", port, reach.rows[port][0], reach.rows[port][1],
                reach.rows[port][2], form0, form12);
    for (unsigned stream = 0; stream < kStreams; ++stream) {
      std::printf("  (%u, %u, %u)", reach.k[port][stream], reach.ncb[port][stream],
                  reach.rv[port][stream]);
    }
    std::printf("\n");
    if (reach.rows[port][0] > form0 || reach.rows[port][1] > form12) {
      std::fprintf(stderr, "port %u reaches more rows than any start row allows\n", port);
      return 1;
    }
    if (reach.rows[port][0] != form0 || reach.rows[port][1] != form12) ++mismatches;
  }
  std::printf("%u ports reach fewer rows than a free start row would allow\n", mismatches);
  return 0;
}
