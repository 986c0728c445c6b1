// Self-checks of the reference model
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <set>
#include <string>

#include "mct_model.h"

using namespace mct;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// Polynomial long division over GF(2), kept apart from crc24
uint32_t long_division_remainder(const std::vector<uint8_t>& bits, uint32_t poly) {
  std::vector<uint8_t> work(bits);
  work.resize(bits.size() + 24, 0);
  for (size_t i = 0; i < bits.size(); ++i) {
    if (!work[i]) continue;
    for (unsigned j = 1; j <= 24; ++j) work[i + j] ^= (poly >> (24 - j)) & 1u;
  }
  uint32_t remainder = 0;
  for (unsigned j = 0; j < 24; ++j) remainder = remainder << 1 | work[bits.size() + j];
  return remainder;
}

std::vector<uint8_t> random_bits(unsigned count, Rng& rng) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = rng.next() >> 63;
  return bits;
}

void test_crc() {
  Rng rng(11);
  for (uint32_t poly : {kCrcPoly24A, kCrcPoly24B}) {
    for (unsigned length : {40u, 64u, 1000u, 6144u}) {
      std::vector<uint8_t> bits = random_bits(length, rng);
      const std::vector<uint8_t> head(bits.begin(), bits.end() - 24);
      check(crc24(head, poly) == long_division_remainder(head, poly),
            "crc register equals long division, length " + std::to_string(length));
      crc24_attach(bits, poly);
      check(crc24(bits, poly) == 0, "crc attach then check, length " + std::to_string(length));
      bits[rng.below(length)] ^= 1;
      check(crc24(bits, poly) != 0, "crc detects one flipped bit");
    }
  }
  std::vector<uint8_t> bits = random_bits(200, rng);
  crc24_attach(bits, kCrcPoly24B);
  check(crc24(bits, kCrcPoly24A) != 0, "crc24b block fails the crc24a check");
}

void test_qpp() {
  // Rule 6 against a brute-force permutation check
  Rng rng(12);
  int agree = 0, cases = 0;
  for (unsigned trial = 0; trial < 400; ++trial) {
    const unsigned k = 40 + 8 * rng.below(60);
    const unsigned f1 = 1 + 2 * rng.below(k / 2);
    const unsigned f2 = 2 * rng.below(k / 2);
    std::vector<uint8_t> seen(k, 0);
    bool permutation = true;
    for (unsigned x = 0; x < k; ++x) {
      const unsigned y = qpp(k, f1, f2, x);
      if (seen[y]) permutation = false;
      seen[y] = 1;
    }
    ++cases;
    if (permutation == qpp_is_permutation(k, f1, f2)) ++agree;
  }
  check(agree == cases, "qpp rule 6 matches a brute-force permutation check");
  check(!qpp_is_permutation(6136, 1, 2), "K=6136 f1=1 f2=2 is not a permutation");
  check(qpp_is_permutation(6144, 263, 480), "LTE pair of K=6144 is a permutation");
  check(qpp_is_permutation(40, 3, 10), "LTE pair of K=40 is a permutation");

  // Every picked pair passes validation
  bool all_valid = true;
  for (unsigned k = 40; k <= 6144; k += 8) {
    unsigned f1, f2;
    pick_qpp(k, k, f1, f2);
    if (!qpp_is_permutation(k, f1, f2) || f1 >= k || f2 >= k || f2 % 2 || f1 % 2 == 0) {
      all_valid = false;
    }
  }
  check(all_valid, "pick_qpp gives a valid pair for every K");

  // Quotient and remainder recurrence of the address unit
  for (unsigned k : {40u, 1024u, 6104u, 6120u, 6136u, 6144u}) {
    for (unsigned siso : {16u, 4u}) {
      unsigned f1, f2;
      pick_qpp(k, 7, f1, f2);
      const LaneGeometry g = lane_geometry(k, siso);
      const QppSeed seed = qpp_seed(k, f1, f2, g);
      bool ok = true;
      unsigned rem = 0;
      unsigned delta_q = seed.delta_q0, delta_r = seed.delta_r0;
      std::vector<unsigned> lane_q(seed.lane_q0, seed.lane_q0 + g.p);
      for (unsigned t = 0; t < g.m; ++t) {
        for (unsigned b = 0; b < g.p; ++b) {
          if (lane_q[b] * g.m + rem != qpp(k, f1, f2, b * g.m + t)) ok = false;
        }
        // Lane b moves by delta(t) + M c(b)
        unsigned sum = rem + delta_r;
        const unsigned carry = sum >= g.m ? 1 : 0;
        rem = sum - carry * g.m;
        for (unsigned b = 0; b < g.p; ++b) {
          lane_q[b] = (lane_q[b] + delta_q + seed.lane_c[b] + carry) % g.p;
        }
        sum = delta_r + seed.second_r;
        const unsigned carry2 = sum >= g.m ? 1 : 0;
        delta_r = sum - carry2 * g.m;
        delta_q = (delta_q + seed.second_q + carry2) % g.p;
      }
      check(ok, "qpp seed recurrence, K=" + std::to_string(k) + " S=" + std::to_string(siso));
    }
  }
}

// Shift-register form of the constituent: a(k) = u + a(k-2) + a(k-3), z = a + a(k-1) + a(k-3)
void reference_constituent(const std::vector<uint8_t>& u, std::vector<int>& z, int tail_x[3],
                           int tail_z[3]) {
  int history[4] = {0, 0, 0, 0};  // a(k), a(k-1), a(k-2), a(k-3)
  z.resize(u.size());
  for (size_t i = 0; i < u.size(); ++i) {
    const int a = u[i] ^ history[1] ^ history[2];
    z[i] = a ^ history[0] ^ history[2];
    history[2] = history[1];
    history[1] = history[0];
    history[0] = a;
  }
  for (int t = 0; t < 3; ++t) {
    tail_x[t] = history[1] ^ history[2];
    tail_z[t] = history[0] ^ history[2];
    history[2] = history[1];
    history[1] = history[0];
    history[0] = 0;
  }
}

void test_encoder() {
  Rng rng(13);
  for (unsigned k : {40u, 512u, 6144u}) {
    unsigned f1, f2;
    pick_qpp(k, 3, f1, f2);
    const unsigned filler = k == 512 ? 16 : 0;
    std::vector<uint8_t> info = random_bits(k, rng);
    for (unsigned i = 0; i < filler; ++i) info[i] = 0;
    const Streams s = turbo_encode(info, filler, f1, f2);

    std::vector<uint8_t> interleaved(k);
    for (unsigned i = 0; i < k; ++i) interleaved[i] = info[qpp(k, f1, f2, i)];
    std::vector<int> z1, z2;
    int x1[3], t1[3], x2[3], t2[3];
    reference_constituent(info, z1, x1, t1);
    reference_constituent(interleaved, z2, x2, t2);

    bool ok = true;
    for (unsigned i = 0; i < k; ++i) {
      const bool null = i < filler;
      if (s.d[0][i] != (null ? kNull : info[i])) ok = false;
      if (s.d[1][i] != (null ? kNull : z1[i])) ok = false;
      if (s.d[2][i] != z2[i]) ok = false;
    }
    const int expected_tail[3][4] = {{x1[0], t1[1], x2[0], t2[1]},
                                     {t1[0], x1[2], t2[0], x2[2]},
                                     {x1[1], t1[2], x2[1], t2[2]}};
    for (int stream = 0; stream < 3; ++stream) {
      for (int t = 0; t < 4; ++t) {
        if (s.d[stream][k + t] != expected_tail[stream][t]) ok = false;
      }
    }
    check(ok, "encoder against shift-register form, K=" + std::to_string(k));
  }
}

void test_subblock() {
  // K=6144: R=193, ND=28, v2 position 193 is column 1 row 0 and carries y2(17)
  const CircularBuffer cb = circular_buffer(6144, 0, kLteColumnPermutation);
  check(cb.rows == 193 && cb.kpi == 6176 && cb.nd == 28 && cb.kw == 18528,
        "K=6144 geometry R=193 Kpi=6176 ND=28 Kw=18528");
  check(cb.source[cb.kpi + 2 * 193 + 1] == kNull, "K=6144 v2(193) carries y2(17), a null");
  check(cb.source[cb.kpi + 2 * 194 + 1] == static_cast<int>(2 * cb.d + 21),
        "K=6144 v2(194) carries y2(49) = d2(21)");
  check(cb.source[193] == kNull, "K=6144 v0(193) carries y0(16), a null");
  check(cb.source[193 + 30] == 948,
        "K=6144 v0(223) is column 1 row 30, y0(976) = d0(948)");
  check(cb.source[cb.kpi + 1] == kNull, "K=6144 v2(0) carries y2(1), a null");
  check(cb.source[cb.kw - 1] == kNull, "K=6144 last v2 wraps to y2(0), a null");
  check(cb.source[cb.kpi + 2 * (cb.kpi - 2) + 1] == static_cast<int>(2 * cb.d + 6116),
        "K=6144 v2 column 31 row 191 carries y2(6144) = d2(6116)");
  check(start_position(193, 18528, 2) == 9650, "K=6144 rv=2 k0 = 9650");
  check(start_position(193, 18528, 0) == 386, "K=6144 rv=0 k0 = 386");

  // K=40: R=2, ND=20; v2(1) is column 0 row 1 and carries y2(33) = d2(13)
  const CircularBuffer small = circular_buffer(40, 0, kLteColumnPermutation);
  check(small.rows == 2 && small.nd == 20 && small.kw == 192, "K=40 geometry");
  check(small.source[64 + 2 * 1 + 1] == static_cast<int>(2 * 44 + 13),
        "K=40 v2(1) carries y2(33) = d2(13)");
  check(small.source[64 + 2 * 2 + 1] == kNull, "K=40 v2(2) carries y2(17), a null");
  check(small.source[64 + 2 * 3 + 1] == static_cast<int>(2 * 44 + 29),
        "K=40 v2(3) carries y2(49) = d2(29)");
  check(small.source[64 + 2 * 3] == static_cast<int>(44 + 28), "K=40 v1(3) carries y1(48) = d1(28)");
  check(start_position(2, 40, 3) == 40, "K=40 Ncb=40 rv=3 k0 = 40");

  // Nulls: 3 ND plus two filler bits per filler position
  for (unsigned filler : {0u, 8u, 40u}) {
    const CircularBuffer f = circular_buffer(1024, filler, kLteColumnPermutation);
    unsigned nulls = 0;
    for (int source : f.source) nulls += source == kNull;
    check(nulls == 3 * f.nd + 2 * filler, "null count with F=" + std::to_string(filler));
  }

  // Every stream position lands where the source table says
  const CircularBuffer c = circular_buffer(528, 0, kLteColumnPermutation);
  bool ok = true;
  for (unsigned s = 0; s < 3; ++s) {
    for (unsigned i = 0; i < c.d; ++i) {
      if (c.source[c.position[s][i]] != static_cast<int>(s * c.d + i)) ok = false;
    }
  }
  check(ok, "position and source tables are inverse");
}

// Hand-worked LTE examples, each value stepped out from the definitions in
// TS 36.212 sections 5.1.3.2 and 5.1.4.1 and not from the model code. Only the
// LTE column pattern is shared with the model.
void test_hand_lte() {
  // Geometry, D = K + 4, R = ceil(D/32), ND = 32R - D
  struct Geometry {
    unsigned k, rows, nd;
  };
  const Geometry geometries[] = {{40, 2, 20},    {48, 2, 12},     {56, 2, 4},     {1024, 33, 28},
                                 {6120, 192, 20}, {6136, 192, 4}, {6144, 193, 28}};
  for (const Geometry& g : geometries) {
    const CircularBuffer cb = circular_buffer(g.k, 0, kLteColumnPermutation);
    check(cb.rows == g.rows && cb.nd == g.nd && cb.kw == 96 * g.rows,
          "hand geometry K=" + std::to_string(g.k) + " R=" + std::to_string(g.rows) +
              " ND=" + std::to_string(g.nd));
  }

  // K=6144, R=193, ND=28. Index k of v sits in column floor(k/193) and row
  // k mod 193, so v0(k) reads y0(C(col) + 32 row) and v2(k) the next y2 index.
  const CircularBuffer big = circular_buffer(6144, 0, kLteColumnPermutation);
  const int d = 6148;
  auto v0 = [&](unsigned index) { return big.source[index]; };
  auto v1 = [&](unsigned index) { return big.source[6176 + 2 * index]; };
  auto v2 = [&](unsigned index) { return big.source[6176 + 2 * index + 1]; };
  // v2(1): column 0, row 1, y2(0 + 32 + 1) = y2(33) = d2(5)
  check(v2(1) == 2 * d + 5, "hand K=6144 v2(1) at w(6179) carries y2(33) = d2(5)");
  // v2(193): column 1 (C=16), row 0, y2(17), below ND so null
  check(v2(193) == kNull, "hand K=6144 v2(193) carries y2(17), a null");
  // v2(386): column 2 (C=8), row 0, y2(9), null
  check(v2(386) == kNull, "hand K=6144 v2(386) carries y2(9), a null");
  // v2(2895): column 15 (C=30), row 0, y2(31) = d2(3), while v0(2895) is y0(30) = d0(2)
  check(v2(2895) == 2 * d + 3 && v0(2895) == 2, "hand K=6144 column 15 row 0: v0 d0(2), v2 d2(3)");
  // v2(3093): column 16 (C=1), row 5, y2(1 + 160 + 1) = d2(134), v0 gives y0(161) = d0(133)
  check(v2(3093) == 2 * d + 134 && v0(3093) == 133,
        "hand K=6144 column 16 row 5: v0 d0(133), v2 d2(134)");
  // d2(0) is y2(28), so C(col) + 32 row = 27: column 27, row 0, v2(5211) at w(16599)
  check(big.position[2][0] == 16599, "hand K=6144 d2(0) at w(16599)");
  // d0(0) and d1(0) are y(28), C(col) = 28: column 7, row 0, v(1351)
  check(big.position[0][0] == 1351 && big.position[1][0] == 6176 + 2 * 1351,
        "hand K=6144 d0(0) at w(1351), d1(0) at w(8878)");
  // d0(6144) = x(K) is y0(6172) = 28 + 32 * 192: column 7, row 192, w(1543)
  check(v0(1543) == 6144, "hand K=6144 v0(1543) carries d0(6144), the tail x(K)");
  // d2(6147) is y2(6175), so C(col) + 32 row = 6174 = 30 + 32 * 192: column 15, row 192
  check(v2(15 * 193 + 192) == 2 * d + 6147, "hand K=6144 v2(3087) carries d2(6147), the tail z'(K+2)");
  // Column 31 (C=31), row 192 wraps to y2(6176 mod 6176) = y2(0), null
  check(v2(6175) == kNull, "hand K=6144 last v2 wraps to y2(0), a null");
  check(v1(1351) == d + 0, "hand K=6144 v1(1351) carries d1(0)");

  // k0 = R (2 ceil(Ncb / 8R) rv + 2)
  // K=6144, Ncb=18528: 8R = 1544 goes into Ncb exactly 12 times, k0 = 193 (24 rv + 2)
  // K=1024, Ncb=2000: R=33, 8R = 264, ceil(2000/264) = 8, k0 = 33 (16 rv + 2)
  // K=40, Ncb=40: R=2, ceil(40/16) = 3, k0 = 2 (6 rv + 2), so rv 3 starts at Ncb itself
  const unsigned k0_big[4] = {386, 5018, 9650, 14282};
  const unsigned k0_mid[4] = {66, 594, 1122, 1650};
  const unsigned k0_small[4] = {4, 16, 28, 40};
  for (unsigned rv = 0; rv < 4; ++rv) {
    check(start_position(193, 18528, rv) == k0_big[rv], "hand k0 K=6144 Ncb=18528 rv=" + std::to_string(rv));
    check(start_position(33, 2000, rv) == k0_mid[rv], "hand k0 K=1024 Ncb=2000 rv=" + std::to_string(rv));
    check(start_position(2, 40, rv) == k0_small[rv], "hand k0 K=40 Ncb=40 rv=" + std::to_string(rv));
  }
  const CircularBuffer mid = circular_buffer(1024, 0, kLteColumnPermutation);
  // w(1650) is v1(297), column 9 (C=18) row 0, y1(18), null; w(1651) is v2(297), y2(19),
  // null; w(1652) is v1(298), row 1, y1(50) = d1(22), the first value sent
  const std::vector<unsigned> late = bit_selection(mid, 2000, 3, 1100);
  check(late[0] == 1652 && mid.source[1652] == 1028 + 22, "hand K=1024 Ncb=2000 rv=3 sends w(1652) first");

  // Nulls: ND in each of the three streams plus F in d0 and in d1.
  // K=1024, F=24: 3 * 28 + 2 * 24 = 132 nulls, 3 * 1028 - 48 = 3036 values.
  // K=40, F=8: 3 * 20 + 16 = 76 nulls, 116 values.
  struct NullCase {
    unsigned k, filler, nulls;
  };
  for (const NullCase& c : {NullCase{1024, 24, 132}, NullCase{40, 8, 76}, NullCase{6144, 0, 84}}) {
    const CircularBuffer cb = circular_buffer(c.k, c.filler, kLteColumnPermutation);
    unsigned nulls = 0;
    for (int source : cb.source) nulls += source == kNull;
    check(nulls == c.nulls && cb.kw - nulls == 3 * (c.k + 4) - 2 * c.filler,
          "hand null count K=" + std::to_string(c.k) + " F=" + std::to_string(c.filler));
  }
  // K=40, F=8: d0(0) is y0(20), column 5 (C=20), row 0, w(10), null; d1(0) at w(84), null.
  // d2(0) is y2(20), C(col) = 19: column 25, v2(50) at w(165), not null.
  const CircularBuffer filled = circular_buffer(40, 8, kLteColumnPermutation);
  check(filled.source[10] == kNull && filled.source[84] == kNull && filled.source[165] == 2 * 44,
        "hand K=40 F=8 filler nulls in d0 and d1 only");
  // K=40, Ncb=40 covers v0(0..39), columns 0 to 19. Row 0 is null where C(col) < 20,
  // which is 13 of those columns, so 27 values lie below Ncb.
  const CircularBuffer small = circular_buffer(40, 0, kLteColumnPermutation);
  for (unsigned e : {27u, 54u}) {
    std::vector<unsigned> hits(40, 0);
    bool inside = true;
    for (unsigned n : bit_selection(small, 40, 1, e)) {
      if (n >= 40) inside = false;
      else ++hits[n];
    }
    unsigned visited = 0;
    bool even = true;
    for (unsigned n = 0; n < 40; ++n) {
      if (hits[n]) ++visited;
      if (hits[n] && hits[n] != e / 27) even = false;
    }
    check(inside && visited == 27 && even,
          "hand K=40 Ncb=40 holds 27 values, E=" + std::to_string(e) + " visits each E/27 times");
  }

  // RSC by hand from state 0 with c = 1 1 0 1 0 0 1 0:
  // (s1 s2 s3) 000 -> 100 -> 110 -> 111 -> 111 -> 011 -> 001 -> 000 -> 000, z = 1 0 0 1 0 1 1 0
  {
    std::vector<uint8_t> info(40, 0);
    const uint8_t head[8] = {1, 1, 0, 1, 0, 0, 1, 0};
    for (unsigned i = 0; i < 8; ++i) info[i] = head[i];
    const Streams s = turbo_encode(info, 0, 3, 10);
    const int z[8] = {1, 0, 0, 1, 0, 1, 1, 0};
    bool ok = true;
    for (unsigned i = 0; i < 8; ++i) ok = ok && s.d[1][i] == z[i] && s.d[0][i] == head[i];
    check(ok, "hand K=40 first eight parity-1 bits");
  }

  // K=40 (f1=3, f2=10) with one 1 at c(39). Encoder 1 sees it in its last step
  // and ends in state 100, so its tail is x = 0 1 1, z = 1 0 1. pi(23) = 39, so
  // encoder 2 sees it at step 23 and then runs on zeros, where a(k) = a(k-2) + a(k-3)
  // repeats 1 0 1 1 1 0 0 from k = 23. That gives parity-2 ones at 23, 24, 25, 26,
  // 29, 31, 32, 33, 36, 38 and 39, state 101 after step 39 and a tail of x' = 1 1 1,
  // z' = 0 0 1.
  {
    std::vector<uint8_t> info(40, 0);
    info[39] = 1;
    const Streams s = turbo_encode(info, 0, 3, 10);
    std::vector<int> parity2(44, 0);
    for (unsigned i : {23u, 24u, 25u, 26u, 29u, 31u, 32u, 33u, 36u, 38u, 39u}) parity2[i] = 1;
    bool body = true;
    for (unsigned i = 0; i < 40; ++i) {
      body = body && s.d[0][i] == (i == 39) && s.d[1][i] == (i == 39) && s.d[2][i] == parity2[i];
    }
    check(body, "hand K=40 impulse at c(39): systematic and parity streams");
    // Placement: d0 = x(K) z(K+1) x'(K) z'(K+1), d1 = z(K) x(K+2) z'(K) x'(K+2),
    // d2 = x(K+1) z(K+2) x'(K+1) z'(K+2)
    const int tail[3][4] = {{0, 0, 1, 0}, {1, 1, 0, 1}, {1, 1, 1, 1}};
    bool tails = true;
    for (unsigned stream = 0; stream < 3; ++stream) {
      for (unsigned t = 0; t < 4; ++t) tails = tails && s.d[stream][40 + t] == tail[stream][t];
    }
    check(tails, "hand K=40 impulse at c(39): twelve tail bits in their places");

    // 21 ones over the 132 values, so every rv of one full pass (E=132) carries 21 ones
    // and two passes 42. With rv=0 we start at k0=4. d0(39) is y0(59), column 27 row 1,
    // w(55), and positions 4 to 54 hold 16 nulls, so it is e(35). d2(23) is y2(43),
    // column 10 row 1, v2(21) at w(107).
    for (unsigned rv = 0; rv < 4; ++rv) {
      for (unsigned e : {132u, 264u}) {
        const std::vector<uint8_t> bits = rate_match(s, small, 0, rv, e);
        unsigned ones = 0;
        for (uint8_t bit : bits) ones += bit;
        check(ones == 21 * e / 132, "hand K=40 impulse rv=" + std::to_string(rv) + " E=" +
                                        std::to_string(e) + " carries " + std::to_string(21 * e / 132) + " ones");
      }
    }
    const std::vector<uint8_t> bits = rate_match(s, small, 0, 0, 132);
    const std::vector<unsigned> positions = bit_selection(small, 0, 0, 132);
    check(positions[0] == 5 && positions[35] == 55 && bits[35] == 1 && bits[0] == 0,
          "hand K=40 rv=0: e(0) from w(5), e(35) from w(55) = d0(39)");
    check(small.source[107] == 2 * 44 + 23, "hand K=40 v2(21) at w(107) carries d2(23)");
  }

  // Output packing, bit 8j + t in bit t of byte j and zero padding: E=11 with e(0), e(9) and e(10) set
  std::vector<uint8_t> bits(11, 0);
  bits[0] = bits[9] = bits[10] = 1;
  check(pack_bits(bits) == std::vector<uint8_t>({0x01, 0x06}), "hand packing of 11 bits into 2 bytes");
}

void test_rate_matching() {
  Rng rng(14);
  struct Case {
    unsigned k, filler, e, rv, ncb;
  };
  const Case cases[] = {{6144, 0, 3 * 6148, 0, 0},  {40, 0, 132, 0, 0},  {40, 0, 400, 3, 40},
                        {1024, 24, 5000, 2, 2000}, {1024, 0, 1100, 3, 0}, {512, 8, 3000, 1, 1600}};
  for (const Case& c : cases) {
    unsigned f1, f2;
    pick_qpp(c.k, 5, f1, f2);
    std::vector<uint8_t> info = random_bits(c.k, rng);
    const Streams s = turbo_encode(info, c.filler, f1, f2);
    const CircularBuffer cb = circular_buffer(c.k, c.filler, kLteColumnPermutation);
    const std::vector<uint8_t> bits = rate_match(s, cb, c.ncb, c.rv, c.e);
    const std::vector<unsigned> positions = bit_selection(cb, c.ncb, c.rv, c.e);

    std::vector<int8_t> llrs(bits.size());
    for (size_t i = 0; i < bits.size(); ++i) llrs[i] = bits[i] ? -5 : 5;
    Job job;
    job.k = c.k;
    job.filler = c.filler;
    job.e = c.e;
    job.rv = c.rv;
    job.ncb = c.ncb;
    job.harq = kHarqStore;
    const RateRecoveryResult r = rate_recover(job, llrs, {}, Tables());

    std::vector<int> count(cb.kw, 0);
    for (unsigned n : positions) ++count[n];
    bool ok = true;
    const std::vector<int>* recovered[3] = {&r.input.sys, &r.input.par1, &r.input.par2};
    for (unsigned stream = 0; stream < 3; ++stream) {
      for (unsigned i = 0; i < c.k; ++i) {
        const int bit = s.d[stream][i];
        int expected;
        if (stream < 2 && i < c.filler) {
          expected = kChannelMax;
        } else {
          const int magnitude = std::min(kChannelMax, 5 * count[cb.position[stream][i]]);
          expected = bit ? -magnitude : magnitude;
        }
        if ((*recovered[stream])[i] != expected) ok = false;
      }
    }
    const unsigned ncb = effective_ncb(c.ncb, cb.kw);
    for (unsigned n = ncb; n < cb.kw; ++n) {
      if (r.harq_out[n] != 0) ok = false;
    }
    for (unsigned n = 0; n < cb.kw; ++n) {
      if (cb.source[n] == kNull && r.harq_out[n] != 0) ok = false;
    }
    check(ok, "rate matching then recovery restores streams, K=" + std::to_string(c.k) +
                  " E=" + std::to_string(c.e) + " rv=" + std::to_string(c.rv));

    // Tails follow the placement table
    const TailLlrs& t = r.input.tail;
    auto sign = [&](int stream, unsigned index) {
      const int magnitude = std::min(kChannelMax, 5 * count[cb.position[stream][index]]);
      return s.d[stream][index] ? -magnitude : magnitude;
    };
    const unsigned k = c.k;
    const bool tails = t.sys1[0] == sign(0, k) && t.par1[0] == sign(1, k) &&
                       t.sys1[1] == sign(2, k) && t.par1[1] == sign(0, k + 1) &&
                       t.sys1[2] == sign(1, k + 1) && t.par1[2] == sign(2, k + 1) &&
                       t.sys2[0] == sign(0, k + 2) && t.par2[0] == sign(1, k + 2) &&
                       t.sys2[1] == sign(2, k + 2) && t.par2[1] == sign(0, k + 3) &&
                       t.sys2[2] == sign(1, k + 3) && t.par2[2] == sign(2, k + 3);
    check(tails, "tail values after recovery, K=" + std::to_string(c.k));
  }

  // Combining saturates at 127 and starts from harq_in only below Ncb
  Job job;
  job.k = 40;
  job.e = 132;
  job.ncb = 100;
  job.harq = kHarqCombine;
  const CircularBuffer cb = circular_buffer(40, 0, kLteColumnPermutation);
  std::vector<int8_t> harq_in(cb.kw, 120);
  std::vector<int8_t> llrs(job.e, 100);
  const RateRecoveryResult r = rate_recover(job, llrs, harq_in, Tables());
  bool ok = true;
  for (unsigned n = 0; n < cb.kw; ++n) {
    int expected = 0;
    if (n < 100 && cb.source[n] != kNull) expected = 127;
    if (r.harq_out[n] != expected) ok = false;
  }
  check(ok, "combining saturates and ignores harq_in at and beyond Ncb");
}

void test_layout() {
  for (unsigned siso : {16u, 4u, 1u, 7u}) {
    bool inverse = true, lanes_distinct = true, rows_distinct = true;
    unsigned largest_word = 0;
    for (unsigned k = 40; k <= 6144; k += 8) {
      const LaneGeometry g = lane_geometry(k, siso);
      for (unsigned x = 0; x < k; ++x) {
        const BankLocation l = bank_location(x, g, siso);
        largest_word = std::max(largest_word, l.word);
        if (bank_position(l.half, l.bank, l.word, k, g, siso) != static_cast<int>(x)) {
          inverse = false;
        }
      }
      for (unsigned row = 0; row < g.m / 2; ++row) {
        std::set<unsigned> banks;
        for (unsigned b = 0; b < g.p; ++b) banks.insert(bank_location(b * g.m + 2 * row, g, siso).bank);
        if (banks.size() != g.p) lanes_distinct = false;
      }
      for (unsigned b = 0; b < g.p; ++b) {
        for (unsigned row = 0; row + siso <= g.m / 2; row += 3) {
          std::set<unsigned> banks;
          for (unsigned i = 0; i < siso; ++i) {
            banks.insert(bank_location(b * g.m + 2 * (row + i), g, siso).bank);
          }
          if (banks.size() != siso) rows_distinct = false;
        }
      }
    }
    const std::string tag = " S=" + std::to_string(siso);
    check(inverse, "bank_position inverts bank_location" + tag);
    check(lanes_distinct, "all lanes of one row hit distinct banks" + tag);
    check(rows_distinct, "S consecutive rows of a sub-block hit distinct banks" + tag);
    if (siso == 16) check(largest_word == 195, "largest word index is 195 for S=16");
    if (siso == 16) {
      const LaneGeometry g = lane_geometry(6104, 16);
      check(region_words(g, 16) == 196, "K=6104 region has 196 words");
    }
  }

  // Geometry examples of the architecture
  const LaneGeometry a = lane_geometry(6144, 16);
  check(a.p == 16 && a.m == 384 && a.windows == 12 && a.last_window_steps == 32, "K=6144 S=16");
  const LaneGeometry b = lane_geometry(6144, 4);
  check(b.p == 4 && b.m == 1536 && b.windows == 48, "K=6144 S=4");
  const LaneGeometry c = lane_geometry(40, 16);
  check(c.p == 1 && c.windows == 1 && c.last_window_steps == 40, "K=40");
  const LaneGeometry d = lane_geometry(6104, 16);
  check(d.p == 14 && d.m == 436 && d.windows == 13 && d.last_window_steps == 52, "K=6104");
  check(lane_geometry(6136, 16).p == 13 && lane_geometry(6120, 16).p == 15 &&
            lane_geometry(6040, 16).p == 10,
        "K=6136, 6120, 6040 give P=13, 15, 10");
}

unsigned k_for_lanes(unsigned p, unsigned siso) {
  for (unsigned k = 40; k <= 6144; k += 8) {
    if (lane_geometry(k, siso).p == p && k / p >= 64) return k;
  }
  for (unsigned k = 40; k <= 6144; k += 8) {
    if (lane_geometry(k, siso).p == p) return k;
  }
  return 0;
}

void test_noiseless_decode() {
  Rng rng(15);
  for (unsigned siso : {16u, 4u}) {
    for (unsigned p = 1; p <= siso; ++p) {
      const unsigned k = k_for_lanes(p, siso);
      if (k == 0) continue;
      unsigned f1, f2;
      pick_qpp(k, p, f1, f2);
      const std::vector<uint8_t> info = random_bits(k, rng);
      const DecoderInput input = noiseless_input(turbo_encode(info, 0, f1, f2), 0);
      bool ok = true;
      for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
        for (unsigned scale : {16u, 12u, 0u}) {
          DecoderConfig config;
          config.k = k;
          config.f1 = f1;
          config.f2 = f2;
          config.num_siso = siso;
          config.algo = algo;
          config.scale = scale;
          config.it_max = 2;
          const DecoderResult r = decode_fixed(config, input);
          if (r.bits != info || r.iterations != 2) ok = false;
        }
      }
      check(ok, "noiseless decode, P=" + std::to_string(p) + " K=" + std::to_string(k) +
                    " S=" + std::to_string(siso));
    }
  }
  for (unsigned k : {6144u, 6136u, 6120u, 6104u, 6040u, 40u}) {
    unsigned f1, f2;
    pick_qpp(k, 1, f1, f2);
    std::vector<uint8_t> info = random_bits(k, rng);
    const DecoderInput input = noiseless_input(turbo_encode(info, 0, f1, f2), 0);
    DecoderConfig config;
    config.k = k;
    config.f1 = f1;
    config.f2 = f2;
    config.it_max = 1;
    check(decode_fixed(config, input).bits == info, "noiseless decode K=" + std::to_string(k));
  }
}

void test_stop_rules() {
  const unsigned k = 1024;
  unsigned f1, f2;
  pick_qpp(k, 2, f1, f2);
  Job job;
  job.k = k;
  job.f1 = f1;
  job.f2 = f2;
  job.e = 3 * (k + 4);
  ImageOptions options;
  options.seed = 99;
  options.crc_attach = kCrcPoly2;
  options.ebn0_db = 1.5;
  const JobImages images = make_job_images(job, Tables(), options);
  std::vector<int8_t> llrs(images.in.begin(), images.in.end());
  const DecoderInput input = rate_recover(job, llrs, {}, Tables()).input;

  DecoderConfig config;
  config.k = k;
  config.f1 = f1;
  config.f2 = f2;
  config.it_max = 8;
  config.crc = kCrcPoly2;
  config.crc_poly = kCrcPoly24B;
  config.keep_extrinsics = true;

  config.stop = kStopNone;
  const DecoderResult full = decode_fixed(config, input);
  check(full.iterations == 8 && full.extrinsics.size() == 16, "stop=none runs it_max");
  check(full.bits == images.info && full.crc_pass, "1.5 dB block decodes with a passing CRC");

  config.stop = kStopCrc;
  const DecoderResult crc = decode_fixed(config, input);
  check(crc.iterations < 8 && crc.crc_pass, "stop=crc stops early");
  config.it_min = 6;
  check(decode_fixed(config, input).iterations == std::max(6u, crc.iterations),
        "it_min holds the stop back");
  config.it_min = 0;

  config.stop = kStopStability;
  const DecoderResult stable = decode_fixed(config, input);
  check(stable.iterations >= 2 && stable.iterations < 8, "stop=stability stops early");
  check(stable.iterations >= crc.iterations, "stability needs one iteration more than CRC");

  config.crc = kCrcPoly1;
  config.crc_poly = kCrcPoly24A;
  config.stop = kStopCrc;
  const DecoderResult wrong = decode_fixed(config, input);
  check(wrong.iterations == 8 && !wrong.crc_pass && wrong.crc_checked,
        "wrong polynomial never passes and runs to it_max");

  config.stop = kStopEither;
  check(decode_fixed(config, input).iterations == stable.iterations,
        "stop=either with a failing CRC stops on stability");

  config.crc = kCrcNone;
  config.stop = kStopCrc;
  const DecoderResult none = decode_fixed(config, input);
  check(none.iterations == 8 && !none.crc_checked && !none.crc_pass,
        "stop=crc without a polynomial never stops early");

  // Half-iteration extrinsics of a shorter run are a prefix of the longer one
  config.stop = kStopNone;
  config.it_max = 3;
  const DecoderResult shorter = decode_fixed(config, input);
  bool prefix = shorter.extrinsics.size() == 6;
  for (size_t h = 0; prefix && h < 6; ++h) prefix = shorter.extrinsics[h] == full.extrinsics[h];
  check(prefix, "extrinsics do not depend on it_max");
}

void test_double_decoder() {
  Rng rng(16);
  const unsigned k = 1024;
  unsigned f1, f2;
  pick_qpp(k, 9, f1, f2);
  const std::vector<uint8_t> info = random_bits(k, rng);
  const Streams s = turbo_encode(info, 0, f1, f2);
  std::vector<double> d[3];
  for (int stream = 0; stream < 3; ++stream) {
    for (int bit : s.d[stream]) d[stream].push_back(bit ? -4.0 : 4.0);
  }
  check(decode_double(double_input(d, k), f1, f2, 1) == info, "double decoder, noiseless");

  // At 1.2 dB both decoders recover the block
  const double gain = 2.0 / noise_variance(1.2);
  for (int stream = 0; stream < 3; ++stream) {
    std::vector<uint8_t> bits(s.d[stream].begin(), s.d[stream].end());
    const std::vector<double> y = awgn_samples(bits, 1.2, rng);
    for (size_t i = 0; i < y.size(); ++i) d[stream][i] = gain * y[i];
  }
  check(decode_double(double_input(d, k), f1, f2, 8) == info, "double decoder at 1.2 dB");
}

void test_descriptor() {
  Job job;
  job.op = kOpDecode;
  job.algo = kAlgoLogMap;
  job.crc = kCrcPoly2;
  job.stop = kStopEither;
  job.harq = kHarqCombine;
  job.rv = 2;
  job.tag = 0xBEEF;
  job.k = 6144;
  job.f1 = 263;
  job.f2 = 480;
  job.e = 18444;
  job.scale = 12;
  job.it_min = 1;
  job.it_max = 8;
  job.in_addr = 0x100000;
  job.harq_in_addr = 0x200000;
  job.harq_out_addr = 0x200000;
  job.out_addr = 0xFF00000040ull;
  const DescriptorWords words = pack_descriptor(job);
  const Job back = unpack_descriptor(words);
  check(pack_descriptor(back) == words && back.out_addr == 0xFF00000040ull,
        "descriptor pack and unpack round trip");
  check(words[0] == (0u | 1u << 4 | 2u << 5 | 3u << 7 | 2u << 9 | 2u << 11 | 0xBEEFu << 16),
        "descriptor word 0 layout");
  check(validate_descriptor(words) == kReasonNone, "valid descriptor passes");

  auto reason = [&](std::function<void(Job&)> change) {
    Job j = job;
    change(j);
    return validate_descriptor(pack_descriptor(j));
  };
  check(reason([](Job& j) { j.op = 2; }) == kReasonOp, "op 2 is OP");
  check(reason([](Job& j) { j.k = 6148; }) == kReasonKRange, "K=6148 is K_RANGE");
  check(reason([](Job& j) { j.k = 36; }) == kReasonKRange, "K=36 is K_RANGE");
  check(reason([](Job& j) { j.f1 = 262; }) == kReasonF1Even, "even f1");
  check(reason([](Job& j) { j.f2 = 481; }) == kReasonF2Odd, "odd f2");
  check(reason([](Job& j) { j.f1 = 6145; }) == kReasonFRange, "f1 above K");
  check(reason([](Job& j) { j.k = 6136; j.f1 = 1; j.f2 = 2; }) == kReasonQppNotPerm,
        "K=6136 f1=1 f2=2 is QPP_NOT_PERM");
  check(reason([](Job& j) { j.e = 6143; }) == kReasonEBelowK, "E below K");
  check(reason([](Job& j) { j.crc = 3; }) == kReasonReserved, "crc 3 is RESERVED");
  check(reason([](Job& j) { j.filler = 6144; }) == kReasonFiller, "F = K is FILLER");
  check(reason([](Job& j) { j.ncb = 6000; }) == kReasonNcb, "Ncb below K");
  check(reason([](Job& j) { j.ncb = 18529; }) == kReasonNcb, "Ncb above Kw");
  check(reason([](Job& j) { j.ncb = 18528; }) == kReasonNone, "Ncb = Kw is valid");
  check(reason([](Job& j) { j.it_max = 0; j.it_min = 0; }) == kReasonIter, "it_max 0");
  check(reason([](Job& j) { j.it_max = 2; j.it_min = 3; }) == kReasonIter, "it_min above it_max");
  check(reason([](Job& j) { j.scale = 17; }) == kReasonScale, "scale 17");
  check(reason([](Job& j) { j.harq_in_addr = 0x200020; }) == kReasonAlign, "harq_in misaligned");
  check(reason([](Job& j) { j.harq = kHarqNone; j.harq_in_addr = 0x20; j.harq_out_addr = 0x20; }) ==
            kReasonNone,
        "unused addresses need no alignment");
  check(reason([](Job& j) { j.op = kOpEncode; j.scale = 17; j.it_max = 0; }) == kReasonNone,
        "encode ignores scale and iterations");
  check(reason([](Job& j) { j.f1 = 262; j.e = 10; }) == kReasonF1Even, "first failing rule wins");
  DescriptorWords reserved = words;
  reserved[5] = 1;
  check(validate_descriptor(reserved) == kReasonReserved, "word 5 is reserved");
  reserved = words;
  reserved[13] |= 0x100;
  check(validate_descriptor(reserved) == kReasonReserved, "address bit 40 is reserved");

  Expected expected;
  expected.status = kStatusOk;
  expected.tag = 0xBEEF;
  expected.iterations = 5;
  expected.crc_pass = true;
  expected.crc_checked = true;
  expected.k = 6144;
  const std::array<uint32_t, 4> cpl = pack_completion(expected, 0x1003);
  check(cpl[0] == 0xBEEF0000u && cpl[1] == (0x1003u | 5u << 16 | 3u << 20) && cpl[2] == 6144,
        "completion record layout");
  expected.early_stop = true;
  expected.encode = true;
  check(pack_completion(expected, 0)[1] == (5u << 16 | 3u << 20 | 3u << 23),
        "early_stop and encode bits");
}

void test_job_level() {
  // An encode job and a decode job of the same block agree
  Job job;
  job.k = 2048;
  pick_qpp(job.k, 4, job.f1, job.f2);
  job.e = 6300;
  job.rv = 1;
  job.crc = kCrcPoly1;
  job.stop = kStopCrc;
  job.harq = kHarqCombine;
  Tables tables;
  ImageOptions options;
  options.seed = 5;
  options.crc_attach = kCrcPoly1;
  options.ebn0_db = 0.8;
  options.random_harq_in = false;
  const JobImages images = make_job_images(job, tables, options);
  const Expected expected =
      expect_job(pack_descriptor(job), images.in, images.harq_in, tables, 16);
  check(expected.out == pack_bits(images.info) && expected.crc_pass,
        "decode job with HARQ from an earlier transmission recovers the block");
  check(expected.writes_harq_out && expected.harq_out.size() == 6240,
        "HARQ-out image holds Kw bytes");

  Job encode = job;
  encode.op = kOpEncode;
  const JobImages enc = make_job_images(encode, tables, options);
  const Expected encoded = expect_job(pack_descriptor(encode), enc.in, {}, tables, 16);
  const CircularBuffer cb = circular_buffer(job.k, 0, tables.colperm);
  const std::vector<uint8_t> bits =
      rate_match(turbo_encode(enc.info, 0, job.f1, job.f2), cb, 0, job.rv, job.e);
  check(encoded.out == pack_bits(bits) && encoded.out.size() == (job.e + 7) / 8,
        "encode job output is the packed rate-matched bits");

  Job bad = job;
  bad.f1 = 2;
  const Expected invalid = expect_job(pack_descriptor(bad), images.in, images.harq_in, tables, 16);
  check(invalid.status == kStatusInvalid && invalid.reason == kReasonF1Even, "invalid job");
  check(expected.early_stop == (expected.iterations < job.it_max) && !expected.encode,
        "early_stop follows the iteration count of a decode job");
  Job bad_encode = encode;
  bad_encode.k = 44;
  const Expected refused = expect_job(pack_descriptor(bad_encode), enc.in, {}, tables, 16);
  check(refused.status == kStatusInvalid && refused.encode && !refused.early_stop,
        "an INVALID encode descriptor keeps the encode bit");
}


// Duo-binary code

// Valid ARP parameters for N drawn from the generator
ArpParams random_arp(unsigned n, Rng& rng) {
  ArpParams params;
  params.n = n;
  do {
    params.p0 = rng.below(n);
    params.p1 = rng.below(n);
    params.p2 = rng.below(n);
    params.p3 = rng.below(n);
  } while (!arp_is_permutation(params));
  return params;
}

Job db_job(const ArpParams& params, const Puncturing& punct) {
  Job job;
  job.code = kCodeDuoBinary;
  job.k = params.n;
  job.f1 = params.p0;
  job.f2 = params.p1;
  job.p2 = params.p2;
  job.p3 = params.p3;
  job.y_pattern = punct.y_pattern;
  job.y_period = punct.y_period;
  job.w_pattern = punct.w_pattern;
  job.w_period = punct.w_period;
  job.e = db_coded_length(params.n, punct);
  return job;
}

unsigned db_reason(const Job& job) { return validate_descriptor(pack_descriptor(job), true); }

void test_db_circulation() {
  // Sc solves Sc = G^r(Sc) xor S_N for the zero-input map G, found here by trying every state
  bool table_ok = true;
  for (unsigned r = 1; r <= 6; ++r) {
    for (unsigned final_state = 0; final_state < 8; ++final_state) {
      unsigned solutions = 0, solution = 0;
      for (unsigned sc = 0; sc < 8; ++sc) {
        unsigned state = sc;
        for (unsigned k = 0; k < r; ++k) state = db_transition(state, 0, 0).next;
        if ((state ^ final_state) == sc) {
          ++solutions;
          solution = sc;
        }
      }
      if (solutions != 1 || db_circulation_state(r, final_state) != solution) table_ok = false;
    }
  }
  check(table_ok, "circulation table solves (I + G^N) Sc = S_N for every row and column");

  // The zero-input map has order 7
  unsigned state = 1, order = 0;
  do {
    state = db_transition(state, 0, 0).next;
    ++order;
  } while (state != 1);
  check(order == 7, "zero-input state map has order 7");

  // Every accepted N ends both constituents in their start state
  Rng rng(21);
  bool ends_ok = true, accepted_ok = true;
  unsigned sizes = 0;
  for (unsigned n = kDbMinCouples; n <= kDbMaxCouples; n += 4) {
    if (n % 7 == 0) continue;
    const ArpParams params = random_arp(n, rng);
    const DbStreams s = db_encode(random_bits(2 * n, rng), params);
    if (s.end_state[0] != s.circulation[0] || s.end_state[1] != s.circulation[1]) {
      ends_ok = false;
      std::printf("N=%u ends in %u and %u from %u and %u\n", n, s.end_state[0], s.end_state[1],
                  s.circulation[0], s.circulation[1]);
    }
    if (db_reason(db_job(params, Puncturing())) != kReasonNone) accepted_ok = false;
    ++sizes;
  }
  check(sizes == 510, "510 accepted N from 24 to 2,400");
  check(ends_ok, "encoder ends every constituent in its circulation state, every accepted N");
  check(accepted_ok, "random parameters of every accepted N pass validation");
}

void test_db_arp() {
  // The validation rule against a brute-force permutation check
  Rng rng(22);
  unsigned disagree = 0, permutations = 0;
  for (unsigned trial = 0; trial < 4000; ++trial) {
    ArpParams params;
    params.n = 4 * (6 + rng.below(kDbMaxCouples / 4 - 5));
    if (trial < 1000) params.n = 4 * (6 + rng.below(20));
    params.p0 = rng.below(params.n);
    params.p1 = rng.below(params.n);
    params.p2 = rng.below(params.n);
    params.p3 = rng.below(params.n);
    std::vector<uint8_t> seen(params.n, 0);
    bool permutation = true;
    for (unsigned j = 0; j < params.n; ++j) {
      const unsigned i = arp(params, j);
      if (i >= params.n || seen[i]) permutation = false;
      if (i < params.n) seen[i] = 1;
    }
    permutations += permutation;
    if (permutation != arp_is_permutation(params)) ++disagree;
  }
  check(disagree == 0 && permutations > 100 && permutations < 3900,
        "ARP rule matches a brute-force permutation check (" + std::to_string(permutations) +
            " of 4000 are permutations)");

  // N = 36, P0 = 2 is a permutation although gcd(P0, N) = 2
  const ArpParams d5{36, 2, 1, 2, 3};
  std::set<unsigned> images;
  for (unsigned j = 0; j < 36; ++j) images.insert(arp(d5, j));
  check(images.size() == 36 && arp_is_permutation(d5), "N=36 P0=2 (1, 2, 3) is a permutation");
  check(db_reason(db_job(d5, Puncturing())) == kReasonNone, "N=36 P0=2 (1, 2, 3) is accepted");

  // N = 48, P0 = 13, P1 = 24, P2 = 0, P3 = 24: the swap follows the natural index
  const ArpParams d3{48, 13, 24, 0, 24};
  check(arp(d3, 0) == 1 && arp(d3, 1) == 14 && arp(d3, 2) == 27 && arp(d3, 3) == 40,
        "N=48 P0=13: pi(0..3) = 1, 14, 27, 40");
  bool swap_ok = true;
  for (unsigned natural : {1u, 14u, 27u, 40u}) {
    std::vector<uint8_t> info(96, 0);
    info[2 * natural] = 1;
    const DbStreams s = db_encode(info, d3);
    const unsigned j = natural == 1 ? 0 : (natural == 14 ? 1 : (natural == 27 ? 2 : 3));
    const bool swapped = natural == 1 || natural == 27;
    for (unsigned x = 0; x < 48; ++x) {
      const uint8_t a = x == j && !swapped, b = x == j && swapped;
      if (s.a2[x] != a || s.b2[x] != b) swap_ok = false;
    }
  }
  check(swap_ok, "N=48: A of natural couples 1 and 27 reaches constituent 2 as B, of 14 and 40 as A");
}

void test_db_hand_encoder() {
  // N = 24, P0 = 5, P1 = P2 = P3 = 0, rate 1/3, only A1 = 1. Derived on paper:
  // constituent 1 ends the pass from 0 in G^22(4) = 6, so Sc = row 3 column 6 = 1. From 1,
  // couple 0 goes to 4, couple 1 to 2 with Y = W = 0, and the zero-input cycle
  // 2 1 4 6 7 3 5 gives (Y, W) = 10 00 11 01 01 10 11 from couple 2 on.
  // pi(0) = 1 is odd, so constituent 2 sees B = 1 at couple 0 only: the pass from 0 reaches
  // 7 and then G^23(7) = 5, so Sc = row 3 column 5 = 7. Couple 0 gives Y = 1, W = 0 and
  // state 4, and the cycle 4 6 7 3 5 2 1 gives 11 01 01 10 11 10 00 from couple 1 on.
  const char* const y1 = "001010011101001110100111";
  const char* const w1 = "000011101001110100111010";
  const char* const y2 = "110011101001110100111010";
  const char* const w2 = "011101001110100111010011";
  const ArpParams params{24, 5, 0, 0, 0};
  std::vector<uint8_t> info(48, 0);
  info[2] = 1;
  const DbStreams s = db_encode(info, params);
  check(s.circulation[0] == 1 && s.circulation[1] == 7, "hand N=24 circulation states 1 and 7");

  // Stream order A B of every couple, then Y1 Y2, then W1 W2
  std::vector<uint8_t> expected(144, 0);
  expected[2] = 1;
  for (unsigned j = 0; j < 24; ++j) {
    expected[48 + 2 * j] = y1[j] - '0';
    expected[49 + 2 * j] = y2[j] - '0';
    expected[96 + 2 * j] = w1[j] - '0';
    expected[97 + 2 * j] = w2[j] - '0';
  }
  check(db_puncture(s, Puncturing()) == expected, "hand N=24 encoder output at rate 1/3");

  // Rate 2/3 keeps Y of even couples only
  Puncturing two_thirds;
  two_thirds.y_period = 2;
  two_thirds.w_pattern = 0;
  std::vector<uint8_t> short_expected(expected.begin(), expected.begin() + 48);
  for (unsigned j = 0; j < 24; j += 2) {
    short_expected.push_back(y1[j] - '0');
    short_expected.push_back(y2[j] - '0');
  }
  check(db_puncture(s, two_thirds) == short_expected, "hand N=24 encoder output at rate 2/3");
}

void test_db_rates() {
  // Standard rates at N = 48 and N = 752
  struct Rate {
    const char* name;
    unsigned y_pattern, y_period, w_pattern, w_period;
    unsigned e48, e752;
  };
  const Rate rates[] = {{"1/3", 1, 1, 1, 1, 288, 4512},   {"2/5", 1, 1, 1, 2, 240, 3760},
                        {"1/2", 1, 1, 0, 1, 192, 3008},   {"2/3", 1, 2, 0, 1, 144, 2256},
                        {"3/4", 1, 3, 0, 1, 128, 2006},   {"4/5", 1, 4, 0, 1, 120, 1880},
                        {"6/7", 1, 6, 0, 1, 112, 1756}};
  for (const Rate& r : rates) {
    Puncturing punct;
    punct.y_pattern = r.y_pattern;
    punct.y_period = r.y_period;
    punct.w_pattern = r.w_pattern;
    punct.w_period = r.w_period;
    check(db_coded_length(48, punct) == r.e48 && db_coded_length(752, punct) == r.e752,
          std::string("E of rate ") + r.name);
    Rng rng(23);
    const ArpParams params = random_arp(752, rng);
    Job job = db_job(params, punct);
    job.e = r.e752;
    const bool exact = db_reason(job) == kReasonNone;
    job.e = r.e752 + 1;
    const bool above = db_reason(job) == kReasonDbE;
    job.e = r.e752 - 2;
    check(exact && above && db_reason(job) == kReasonDbE,
          std::string("validation wants E exactly, rate ") + r.name);
    check(db_puncture(db_encode(random_bits(1504, rng), params), punct).size() == r.e752,
          std::string("encoder gives E bits, rate ") + r.name);
  }
}

void test_db_validation() {
  Rng rng(24);
  const ArpParams params = random_arp(752, rng);
  Job job = db_job(params, Puncturing());
  job.crc = kCrcPoly1;
  job.stop = kStopEither;
  job.scale = 12;
  job.in_addr = 0x1000;
  job.out_addr = 0x2000;
  check(db_reason(job) == kReasonNone, "duo-binary descriptor passes");
  const DescriptorWords words = pack_descriptor(job);
  check(words[0] >> 13 & 1 && words[5] == (params.p2 | params.p3 << 16) && words[14] == 0x10001 &&
            words[15] == 0,
        "duo-binary descriptor words 0, 5, 14 and 15");
  const Job back = unpack_descriptor(words);
  check(pack_descriptor(back) == words && back.code == kCodeDuoBinary && back.y_period == 1,
        "duo-binary descriptor round trip");
  check(validate_descriptor(words) != kReasonNone, "the code bit is reserved without the mode");

  auto reason = [&](std::function<void(Job&)> change) {
    Job j = job;
    change(j);
    return db_reason(j);
  };
  auto sized = [&](unsigned n) {
    return [n](Job& j) {
      j.k = n;
      j.f1 = 1;
      j.f2 = j.p2 = j.p3 = 0;
      j.e = 6 * n;
    };
  };
  check(reason([](Job& j) { j.op = 3; }) == kReasonOp, "op 3 is OP");
  check(reason(sized(28)) == kReasonDbN, "N=28 is DB_N");
  check(reason(sized(2380)) == kReasonDbN, "N=2380 is DB_N");
  check(reason(sized(2404)) == kReasonDbN, "N=2404 is DB_N");
  check(reason(sized(20)) == kReasonDbN && reason(sized(750)) == kReasonDbN, "N=20 and 750 are DB_N");
  check(reason(sized(24)) == kReasonNone && reason(sized(2396)) == kReasonNone,
        "N=24 and 2396 pass");
  check(reason([](Job& j) { j.f1 = 752; }) == kReasonDbPRange, "P0 = N is DB_P_RANGE");
  check(reason([](Job& j) { j.p3 = 800; }) == kReasonDbPRange, "P3 above N is DB_P_RANGE");
  check(reason([](Job& j) { j.f1 = 2; }) == kReasonArpNotPerm, "gcd(P0, N/4) = 2 is ARP_NOT_PERM");
  check(reason([](Job& j) { j.f1 = 1; j.f2 = 1; j.p2 = 0; j.p3 = 0; }) == kReasonArpNotPerm,
        "classes 1 and 3 meet, ARP_NOT_PERM");
  check(reason([](Job& j) { j.y_pattern = 0x3; }) == kReasonDbPattern, "Y bit 1 of period 1");
  check(reason([](Job& j) { j.w_period = 16; j.w_pattern = 0x8001; j.e = 4 * 752 + 4 * 47; }) ==
            kReasonNone,
        "W period 16 may use bit 15");
  check(reason([](Job& j) { j.e = 4511; }) == kReasonDbE, "E one short is DB_E");
  check(reason([](Job& j) { j.crc = 3; }) == kReasonReserved, "crc 3 is RESERVED");
  check(reason([](Job& j) { j.harq = 3; }) == kReasonReserved, "harq 3 is RESERVED");
  check(reason([](Job& j) { j.harq = kHarqStore; }) == kReasonDbMode, "harq store is DB_MODE");
  check(reason([](Job& j) { j.rv = 1; }) == kReasonDbMode, "rv 1 is DB_MODE");
  check(reason([](Job& j) { j.filler = 8; }) == kReasonDbMode, "filler 8 is DB_MODE");
  check(reason([](Job& j) { j.ncb = 100; }) == kReasonDbMode, "ncb 100 is DB_MODE");
  check(reason([](Job& j) { j.it_max = 0; }) == kReasonIter, "it_max 0 is ITER");
  check(reason([](Job& j) { j.scale = 17; }) == kReasonScale, "scale 17 is SCALE");
  check(reason([](Job& j) { j.out_addr = 0x2020; }) == kReasonAlign, "out misaligned is ALIGN");
  check(reason([](Job& j) { j.harq_in_addr = 0x2020; j.harq_out_addr = 8; }) == kReasonNone,
        "HARQ addresses are not used");
  check(reason([](Job& j) { j.op = kOpEncode; j.harq = kHarqCombine; j.it_max = 0; j.scale = 31; }) ==
            kReasonNone,
        "encode ignores harq, iterations and scale");
  check(reason([](Job& j) { j.op = kOpEncode; j.rv = 2; }) == kReasonDbMode, "encode with rv 2");

  // Reserved bits of the mode
  const std::pair<unsigned, unsigned> reserved_bits[] = {
      {0, 14}, {0, 15}, {1, 13}, {1, 29}, {2, 13}, {3, 20}, {4, 15}, {4, 21}, {5, 13},
      {5, 29}, {7, 8},  {13, 31}, {15, 8}, {15, 31}};
  bool reserved_ok = true;
  for (const auto& [word, bit] : reserved_bits) {
    DescriptorWords w = words;
    w[word] |= 1u << bit;
    if (validate_descriptor(w, true) != kReasonReserved) {
      reserved_ok = false;
      std::printf("word %u bit %u gives %u\n", word, bit, validate_descriptor(w, true));
    }
  }
  check(reserved_ok, "duo-binary reserved bits are RESERVED");

  // First failing rule wins
  check(reason([](Job& j) { j.k = 28; j.f1 = 900; j.e = 5; }) == kReasonDbN, "DB_N before P range");
  check(reason([](Job& j) { j.f1 = 2; j.y_pattern = 3; j.e = 5; }) == kReasonArpNotPerm,
        "ARP before the pattern");
  check(reason([](Job& j) { j.y_pattern = 3; j.e = 5; j.crc = 3; }) == kReasonDbPattern,
        "pattern before E and RESERVED");
  check(reason([](Job& j) { j.e = 5; j.crc = 3; j.rv = 1; }) == kReasonDbE, "E before RESERVED");
  check(reason([](Job& j) { j.crc = 3; j.rv = 1; }) == kReasonReserved, "RESERVED before DB_MODE");
  check(reason([](Job& j) { j.rv = 1; j.it_max = 0; }) == kReasonDbMode, "DB_MODE before ITER");
  check(reason([](Job& j) { j.scale = 20; j.in_addr = 4; }) == kReasonScale, "SCALE before ALIGN");

  // LTE validation is unchanged with the mode on
  Job lte;
  lte.k = 6144;
  lte.f1 = 263;
  lte.f2 = 480;
  lte.e = 18444;
  check(validate_descriptor(pack_descriptor(lte), true) == kReasonNone, "LTE job with the mode on");
  DescriptorWords w = pack_descriptor(lte);
  w[5] = 1;
  check(validate_descriptor(w, true) == kReasonReserved, "word 5 stays reserved for LTE");
  w = pack_descriptor(lte);
  w[15] = 1;
  check(validate_descriptor(w, true) == kReasonReserved, "word 15 stays reserved for LTE");
}

void test_db_rate_recovery() {
  Rng rng(25);
  const ArpParams params = random_arp(96, rng);
  const DbStreams s = db_encode(random_bits(192, rng), params);
  Puncturing punct;
  punct.y_period = 3;
  punct.y_pattern = 0b101;
  punct.w_period = 4;
  punct.w_pattern = 0b0010;
  const std::vector<uint8_t> bits = db_puncture(s, punct);
  check(bits.size() == 2 * 96 + 2 * 64 + 2 * 24, "E with Y 101 and W 0010");

  // Distinct LLR magnitudes show where each value lands
  std::vector<int8_t> llrs(bits.size());
  for (size_t i = 0; i < bits.size(); ++i) {
    const int magnitude = 1 + static_cast<int>(i % 40);
    llrs[i] = static_cast<int8_t>(bits[i] ? -magnitude : magnitude);
  }
  const DbDecoderInput in = db_rate_recover(96, punct, llrs);
  size_t next = 0;
  auto expect = [&](int value) {
    const int magnitude = 1 + static_cast<int>(next % 40);
    const int wanted = sat(bits[next] ? -magnitude : magnitude, kChannelMax);
    ++next;
    return value == wanted;
  };
  bool ok = true;
  for (unsigned j = 0; j < 96; ++j) ok &= expect(in.a[j]) && expect(in.b[j]);
  for (unsigned j = 0; j < 96; ++j) {
    if (j % 3 == 1) ok &= in.y1[j] == 0 && in.y2[j] == 0;
    else ok &= expect(in.y1[j]) && expect(in.y2[j]);
  }
  for (unsigned j = 0; j < 96; ++j) {
    if (j % 4 != 1) ok &= in.w1[j] == 0 && in.w2[j] == 0;
    else ok &= expect(in.w1[j]) && expect(in.w2[j]);
  }
  check(ok && next == bits.size(), "rate recovery places every value and zeros the punctured ones");

  std::vector<int8_t> strong(bits.size(), -128);
  strong[1] = 127;
  const DbDecoderInput clipped = db_rate_recover(96, punct, strong);
  check(clipped.a[0] == -31 && clipped.b[0] == 31 && clipped.w2[1] == -31,
        "rate recovery saturates to 6 bits");
}

void test_db_geometry() {
  struct Example {
    unsigned n, siso, p, m, windows, last;
  };
  const Example examples[] = {{752, 16, 4, 188, 11, 28},  {752, 4, 4, 188, 11, 28},
                              {864, 16, 12, 72, 4, 24},   {2400, 16, 15, 160, 10, 16},
                              {212, 16, 1, 212, 13, 20},  {2368, 16, 16, 148, 9, 20},
                              {2384, 4, 4, 596, 37, 20},  {24, 16, 1, 24, 1, 24}};
  for (const Example& e : examples) {
    const LaneGeometry g = db_lane_geometry(e.n, e.siso);
    check(g.p == e.p && g.m == e.m && g.windows == e.windows && g.last_window_steps == e.last,
          "duo-binary lanes N=" + std::to_string(e.n) + " S=" + std::to_string(e.siso));
  }
  bool ok = true;
  for (unsigned siso : {16u, 8u, 4u}) {
    for (unsigned n = kDbMinCouples; n <= kDbMaxCouples; n += 4) {
      if (n % 7 == 0) continue;
      const LaneGeometry g = db_lane_geometry(n, siso);
      if (n % (4 * g.p) != 0 || g.m < kDbWindow || g.last_window_steps < 16 ||
          g.last_window_steps > 31 || g.m != 16 * (g.windows - 1) + g.last_window_steps) {
        ok = false;
      }
    }
  }
  check(ok, "every accepted N has lanes of whole classes and windows of 16 to 31 couples");

  // Store depths up to N = 2,400, and the depth N = 3,036 would need
  for (unsigned siso : {16u, 4u}) {
    unsigned words = 0, boundary = 0;
    bool rows_ok = true, banks_ok = true;
    Rng rng(30);
    for (unsigned n = kDbMinCouples; n <= kDbMaxCouples; n += 4) {
      if (n % 7 == 0) continue;
      const LaneGeometry g = db_lane_geometry(n, siso);
      words = std::max(words, db_region_words(g, siso));
      boundary = std::max(boundary, db_boundary_words(g, siso));
      if (n % 12 != 0 && n != 2368 && n != 2384) continue;

      // Interleaved order keeps every lane on one row, lane t at sub-block (q0 + t P0) mod P
      const ArpParams params = random_arp(n, rng);
      for (unsigned j = 0; j < g.m; ++j) {
        const unsigned q0 = arp(params, j) / g.m;
        std::set<unsigned> banks;
        for (unsigned t = 0; t < g.p; ++t) {
          const unsigned image = arp(params, j + t * g.m);
          if (image % g.m != arp(params, j) % g.m || image / g.m != (q0 + t * params.p0) % g.p) {
            rows_ok = false;
          }
          const BankLocation location = db_bank_location(image, g, siso);
          banks.insert(location.bank);
          if (location.word >= db_region_words(g, siso)) banks_ok = false;
        }
        if (banks.size() != g.p) banks_ok = false;
      }
    }
    const bool large = siso == 16;
    check(words == (large ? 160u : 600u) && boundary == (large ? 16u : 40u),
          "duo-binary extrinsic and boundary words a bank for S=" + std::to_string(siso));
    check(rows_ok, "interleaved lanes share a row, S=" + std::to_string(siso));
    check(banks_ok, "interleaved lanes hit distinct banks, S=" + std::to_string(siso));
  }
  check(db_region_words(db_lane_geometry(3036, 16), 16) == 198, "N=3036 would need 198 words");
}

void test_group_size() {
  const StoreWords large = store_words(16);
  const StoreWords small = store_words(4);
  check(large.ext_bank == 196 && large.hd == 196 && large.boundary == 12 &&
            large.cb_pool == 416 && large.region_cap == 69,
        "store words a bank, S=16");
  check(small.ext_bank == 768 && small.hd == 192 && small.boundary == 48 &&
            small.cb_pool == 1632 && small.region_cap == 408,
        "store words a bank, S=4");

  struct Example {
    unsigned code, k_or_n, siso, p, group_log, g, region;
  };
  const Example examples[] = {{kCodeLte, 128, 16, 4, 0, 4, 16},
                              {kCodeLte, 64, 4, 2, 0, 2, 16},
                              {kCodeLte, 6088, 16, 4, 2, 16, 192},
                              {kCodeDuoBinary, 752, 16, 4, 2, 16, 48},
                              {kCodeLte, 1544, 16, 4, 2, 16, 52},
                              {kCodeLte, 6144, 16, 16, 2, 16, 192},
                              {kCodeLte, 6144, 4, 4, 1, 4, 768},
                              {kCodeLte, 40, 16, 1, 0, 4, 5}};
  for (const Example& e : examples) {
    const GroupChoice choice = group_size(e.code, e.k_or_n, e.siso);
    check(choice.p == e.p && choice.group_log == e.group_log && choice.g == e.g &&
              choice.region == e.region,
          std::string(e.code ? "N=" : "K=") + std::to_string(e.k_or_n) +
              " S=" + std::to_string(e.siso) + " takes G=" + std::to_string(e.g));
  }

  // Every legal size: G a power of two from S/Q, at least P, region within its limits
  bool legal = true;
  for (unsigned siso : {16u, 4u}) {
    const StoreWords words = store_words(siso);
    const unsigned smallest = siso / pack_segments(siso);
    auto inspect = [&](unsigned code, unsigned size) {
      const GroupChoice c = group_size(code, size, siso);
      if (c.g != smallest << c.group_log || c.g < c.p || c.g > siso) legal = false;
      if (c.g < siso && c.region > words.region_cap) legal = false;
      if (c.region > words.ext_bank) legal = false;
    };
    for (unsigned k = 40; k <= 6144; k += 8) inspect(kCodeLte, k);
    for (unsigned n = kDbMinCouples; n <= kDbMaxCouples; n += 4) {
      if (n % 7 != 0) inspect(kCodeDuoBinary, n);
    }
  }
  check(legal, "every legal K and N gets a group of at least P within the region limits");
}

DbDoubleInput db_double_input(const DbStreams& s, double amplitude, double ebn0_db, Rng* rng) {
  DbDoubleInput in;
  in.n = s.n;
  const double gain = rng ? 2.0 / noise_variance(ebn0_db) : 1.0;
  auto convert = [&](const std::vector<uint8_t>& bits, std::vector<double>& out) {
    if (!rng) {
      for (uint8_t bit : bits) out.push_back(bit ? -amplitude : amplitude);
      return;
    }
    for (double y : awgn_samples(bits, ebn0_db, *rng)) out.push_back(gain * y);
  };
  convert(s.a, in.a);
  convert(s.b, in.b);
  convert(s.y1, in.y1);
  convert(s.w1, in.w1);
  convert(s.y2, in.y2);
  convert(s.w2, in.w2);
  return in;
}

void test_db_double_decoder() {
  Rng rng(26);
  for (unsigned n : {24u, 48u, 212u, 752u}) {
    const ArpParams params = random_arp(n, rng);
    const std::vector<uint8_t> info = random_bits(2 * n, rng);
    const DbStreams s = db_encode(info, params);
    check(db_decode_double(db_double_input(s, 2.0, 0.0, nullptr), params, 1) == info,
          "double duo-binary decoder, noiseless, N=" + std::to_string(n));
  }
  const ArpParams params = random_arp(752, rng);
  const std::vector<uint8_t> info = random_bits(1504, rng);
  const DbStreams s = db_encode(info, params);
  check(db_decode_double(db_double_input(s, 0.0, 2.5, &rng), params, 8) == info,
        "double duo-binary decoder at 2.5 dB");
}

void test_db_arithmetic() {
  // Alpha predecessors as (predecessor, yw) for z = 00, 01, 10, 11, as the specification lists them
  const int table[8][4][2] = {{{0, 0}, {6, 2}, {1, 3}, {7, 1}}, {{2, 2}, {4, 0}, {3, 1}, {5, 3}},
                              {{5, 3}, {3, 1}, {4, 0}, {2, 2}}, {{7, 1}, {1, 3}, {6, 2}, {0, 0}},
                              {{1, 0}, {7, 2}, {0, 3}, {6, 1}}, {{3, 2}, {5, 0}, {2, 1}, {4, 3}},
                              {{4, 3}, {2, 1}, {5, 0}, {3, 2}}, {{6, 1}, {0, 3}, {7, 2}, {1, 0}}};
  bool ok = true;
  for (unsigned s = 0; s < 8; ++s) {
    for (unsigned z = 0; z < 4; ++z) {
      const DbTransition t = db_transition(table[s][z][0], z >> 1, z & 1);
      if (t.next != s || 2 * t.y + t.w != static_cast<unsigned>(table[s][z][1])) ok = false;
    }
  }
  check(ok, "encoder trellis matches the predecessor table of the specification");

  // Next state and YW for AB = 00, 01, 10, 11, as the code's trellis table lists them
  const int forward[8][4][2] = {{{0, 0}, {7, 3}, {4, 3}, {3, 0}}, {{4, 0}, {3, 3}, {0, 3}, {7, 0}},
                                {{1, 2}, {6, 1}, {5, 1}, {2, 2}}, {{5, 2}, {2, 1}, {1, 1}, {6, 2}},
                                {{6, 3}, {1, 0}, {2, 0}, {5, 3}}, {{2, 3}, {5, 0}, {6, 0}, {1, 3}},
                                {{7, 1}, {0, 2}, {3, 2}, {4, 1}}, {{3, 1}, {4, 2}, {7, 2}, {0, 1}}};
  ok = true;
  for (unsigned s = 0; s < 8; ++s) {
    for (unsigned z = 0; z < 4; ++z) {
      const DbTransition t = db_transition(s, z >> 1, z & 1);
      if (t.next != static_cast<unsigned>(forward[s][z][0]) ||
          2 * t.y + t.w != static_cast<unsigned>(forward[s][z][1])) {
        ok = false;
      }
    }
  }
  check(ok, "encoder trellis matches the next-state table of the specification");

  // Spread clip examples: channel values alone are left as they are
  DbStep step;
  step.a = step.b = step.y = step.w = 31;
  std::array<int, 16> g = db_step_gammas(step);
  const int sums[4] = {0, -31, -31, -62};
  const int parities[4] = {62, 31, 31, 0};
  ok = true;
  for (int index = 0; index < 16; ++index) ok &= g[index] == sums[index / 4] + parities[index % 4];
  check(ok && g[0] == 62 && g[15] == -62, "saturated channel values give gammas -62 to 62 unclipped");
  step.apriori[0] = 127;
  g = db_step_gammas(step);
  ok = g[4] == 158;
  for (int index = 0; index < 16; ++index) {
    const int sum = index / 4 == 1 ? 96 : sums[index / 4];
    ok &= g[index] == std::max(sum + parities[index % 4], -2);
  }
  check(ok, "La(01) = 127 raises every gamma below -2 to -2");

  // A swapped step reads A, B and the a-priori values of 01 and 10 exchanged
  DbStep plain;
  plain.a = 20;
  plain.b = -7;
  plain.y = 5;
  plain.w = -3;
  plain.apriori[0] = 40;
  plain.apriori[1] = -90;
  plain.apriori[2] = 11;
  DbStep swapped = plain;
  std::swap(swapped.a, swapped.b);
  std::swap(swapped.apriori[0], swapped.apriori[1]);
  swapped.swap = true;
  check(db_step_gammas(plain) == db_step_gammas(swapped), "swap exchanges A, B and La(01), La(10)");
  const DbMetrics zero{};
  const DbWindowResult a = db_run_window({plain}, zero, zero, true, 16);
  const DbWindowResult b = db_run_window({swapped}, zero, zero, true, 16);
  check(a.extrinsic[0][0] == b.extrinsic[0][1] && a.extrinsic[0][1] == b.extrinsic[0][0] &&
            a.extrinsic[0][2] == b.extrinsic[0][2] && a.hard[0][0] == b.hard[0][1] &&
            a.hard[0][1] == b.hard[0][0],
        "swap exchanges Le(01), Le(10) and the decisions on the way out");

  // Equal symbol metrics decide 00
  const DbWindowResult tie = db_run_window({DbStep()}, zero, zero, false, 16);
  check(tie.hard[0][0] == 0 && tie.hard[0][1] == 0 && tie.extrinsic[0] == std::array<int, 3>{0, 0, 0},
        "a step without information decides 00");
}

DbDecoderConfig db_config(const ArpParams& params, unsigned siso, unsigned algo, unsigned scale,
                          unsigned iterations) {
  DbDecoderConfig config;
  config.arp = params;
  config.num_siso = siso;
  config.algo = algo;
  config.scale = scale;
  config.it_max = iterations;
  return config;
}

void test_db_noiseless_decode() {
  Rng rng(27);
  struct Case {
    unsigned n, siso;
  };
  const Case cases[] = {{24, 16}, {48, 16}, {212, 16}, {752, 16}, {752, 4},
                        {864, 16}, {2368, 16}, {2384, 4}, {2400, 16}};
  for (const Case& c : cases) {
    const ArpParams params = c.n == 48 ? ArpParams{48, 13, 24, 0, 24} : random_arp(c.n, rng);
    const std::vector<uint8_t> info = random_bits(2 * c.n, rng);
    const DbDecoderInput input = db_noiseless_input(db_encode(info, params), Puncturing());
    bool ok = true;
    for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
      for (unsigned scale : {16u, 12u}) {
        const DecoderResult r = db_decode_fixed(db_config(params, c.siso, algo, scale, 2), input);
        if (r.bits != info || r.iterations != 2 || r.bytes != pack_bits(info)) ok = false;
      }
    }
    check(ok, "duo-binary noiseless decode N=" + std::to_string(c.n) + " S=" + std::to_string(c.siso));
  }

  // Every last-window length, one iteration
  Puncturing half;
  half.w_pattern = 0;
  std::set<unsigned> lengths;
  bool ok = true;
  for (unsigned n = 24; n <= 700; n += 4) {
    if (n % 7 == 0) continue;
    const ArpParams params = random_arp(n, rng);
    const std::vector<uint8_t> info = random_bits(2 * n, rng);
    const DbDecoderInput input = db_noiseless_input(db_encode(info, params), half);
    const unsigned algo = n % 8 ? kAlgoLogMap : kAlgoMaxLog;
    if (db_decode_fixed(db_config(params, 16, algo, 16, 1), input).bits != info) ok = false;
    lengths.insert(db_lane_geometry(n, 16).last_window_steps);
  }
  // M is a multiple of 4, so the last window has 16, 20, 24 or 28 couples
  check(ok && lengths == std::set<unsigned>{16, 20, 24, 28},
        "duo-binary noiseless decode at rate 1/2 of N = 24 to 700");

  // Systematic values of 1 leave the decision to the parity of both constituents, so a swap
  // on the wrong couples fails here (it did for every N from 24 to 800 when tried)
  for (const ArpParams& params :
       {ArpParams{48, 13, 24, 0, 24}, random_arp(212, rng), random_arp(752, rng)}) {
    const std::vector<uint8_t> info = random_bits(2 * params.n, rng);
    DbDecoderInput input = db_noiseless_input(db_encode(info, params), Puncturing());
    for (unsigned j = 0; j < params.n; ++j) {
      input.a[j] = input.a[j] > 0 ? 1 : -1;
      input.b[j] = input.b[j] > 0 ? 1 : -1;
    }
    for (unsigned algo : {kAlgoMaxLog, kAlgoLogMap}) {
      check(db_decode_fixed(db_config(params, 16, algo, 16, 8), input).bits == info,
            "duo-binary decode with systematic values of 1, N=" + std::to_string(params.n) +
                (algo == kAlgoLogMap ? " Log-MAP" : " Max-Log-MAP"));
    }
  }
}

void test_db_stop_rules() {
  Rng rng(28);
  const ArpParams params = random_arp(752, rng);
  std::vector<uint8_t> info = random_bits(1504, rng);
  crc24_attach(info, kCrcPoly24B);
  const DbStreams streams = db_encode(info, params);
  const std::vector<uint8_t> bits = db_puncture(streams, Puncturing());
  const std::vector<int8_t> llrs = channel_llrs(bits, 1.5, rng);
  const DbDecoderInput input = db_rate_recover(752, Puncturing(), llrs);

  DbDecoderConfig config = db_config(params, 16, kAlgoLogMap, 16, 8);
  config.crc = kCrcPoly2;
  config.crc_poly = kCrcPoly24B;
  config.keep_extrinsics = true;
  const DecoderResult full = db_decode_fixed(config, input);
  check(full.iterations == 8 && full.extrinsics.size() == 16 && full.extrinsics[0].size() == 2256,
        "duo-binary stop=none runs it_max and keeps 3N extrinsics a half-iteration");
  check(full.bits == info && full.crc_pass, "duo-binary 1.5 dB block decodes with a passing CRC");
  config.stop = kStopCrc;
  const DecoderResult crc = db_decode_fixed(config, input);
  check(crc.iterations < 8 && crc.crc_pass && crc.bits == info, "duo-binary stop=crc stops early");
  config.stop = kStopStability;
  const DecoderResult stable = db_decode_fixed(config, input);
  check(stable.iterations >= 2 && stable.iterations < 8 && stable.iterations >= crc.iterations,
        "duo-binary stop=stability stops early");
  config.stop = kStopNone;
  config.it_max = 3;
  const DecoderResult shorter = db_decode_fixed(config, input);
  bool prefix = shorter.extrinsics.size() == 6;
  for (size_t h = 0; prefix && h < 6; ++h) prefix = shorter.extrinsics[h] == full.extrinsics[h];
  check(prefix, "duo-binary extrinsics do not depend on it_max");

  // Lanes change the schedule and so the extrinsics, but a good block still decodes
  config.it_max = 8;
  config.num_siso = 4;
  check(db_decode_fixed(config, input).bits == info, "duo-binary 1.5 dB block with S=4");
}

void test_db_job_level() {
  Rng rng(29);
  const ArpParams params = random_arp(752, rng);
  Puncturing two_fifths;
  two_fifths.w_period = 2;
  Job job = db_job(params, two_fifths);
  job.crc = kCrcPoly2;
  job.stop = kStopCrc;
  job.it_max = 8;
  job.tag = 0x1234;
  Tables tables;
  ImageOptions options;
  options.seed = 31;
  options.crc_attach = kCrcPoly2;
  options.ebn0_db = 2.0;
  const JobImages images = make_job_images(job, tables, options);
  check(images.info.size() == 1504 && images.in.size() == 3760 && crc24(images.info, kCrcPoly24B) == 0,
        "duo-binary decode images hold E LLR bytes of a block with its CRC");
  const Expected expected = expect_job(pack_descriptor(job), images.in, {}, tables, 16, true);
  check(expected.status == kStatusOk && expected.out == pack_bits(images.info) && expected.crc_pass &&
            expected.early_stop && expected.k == 752 && expected.out.size() == 188,
        "duo-binary decode job at 2 dB, rate 2/5, recovers its 188 bytes and stops on the CRC");
  const Expected refused = expect_job(pack_descriptor(job), images.in, {}, tables, 16);
  check(refused.status == kStatusInvalid, "without the mode a duo-binary job completes INVALID");

  Job encode = job;
  encode.op = kOpEncode;
  const JobImages enc = make_job_images(encode, tables, options);
  const Expected encoded = expect_job(pack_descriptor(encode), enc.in, {}, tables, 16, true);
  const std::vector<uint8_t> bits = db_puncture(db_encode(enc.info, params), two_fifths);
  check(encoded.status == kStatusOk && encoded.encode && encoded.out == pack_bits(bits) &&
            encoded.out.size() == 470,
        "duo-binary encode job output is the packed punctured stream");

  Job bad = job;
  bad.k = 2380;
  const Expected invalid = expect_job(pack_descriptor(bad), images.in, {}, tables, 16, true);
  check(invalid.status == kStatusInvalid && invalid.reason == kReasonDbN, "N=2380 completes DB_N");
}

}  // namespace

int main() {
  test_crc();
  test_qpp();
  test_encoder();
  test_subblock();
  test_hand_lte();
  test_rate_matching();
  test_layout();
  test_noiseless_decode();
  test_stop_rules();
  test_double_decoder();
  test_descriptor();
  test_job_level();
  test_db_circulation();
  test_db_arp();
  test_db_hand_encoder();
  test_db_rates();
  test_db_validation();
  test_db_rate_recovery();
  test_db_geometry();
  test_db_double_decoder();
  test_db_arithmetic();
  test_db_noiseless_decode();
  test_db_stop_rules();
  test_db_job_level();
  test_group_size();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
