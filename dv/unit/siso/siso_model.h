// Window-level model of the decoder arithmetic, written from the architecture document
#pragma once

#include <array>
#include <cstdlib>
#include <vector>

namespace siso_model {

constexpr int kStates = 8;
constexpr int kMetricMod = 1024;

using Metrics = std::array<int, kStates>;

struct Step {
  int sys[2];
  int apr[2];
  int par[2];
};

struct WindowResult {
  std::vector<std::array<int, 2>> ext;
  std::vector<std::array<int, 2>> hd;
  Metrics alpha_end;
  Metrics beta_start;
};

inline int clamp(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

inline int wrap(int value) { return ((value % kMetricMod) + kMetricMod) % kMetricMod; }

inline int signed10(int value) {
  int wrapped = wrap(value);
  return wrapped >= kMetricMod / 2 ? wrapped - kMetricMod : wrapped;
}

inline int correction(int magnitude) {
  if (magnitude == 0) return 3;
  if (magnitude <= 3) return 2;
  if (magnitude <= 8) return 1;
  return 0;
}

// Modulo max* of two wrapped metrics
inline int max_star_mod(int first, int second, bool logmap) {
  int diff = signed10(first - second);
  int larger = diff >= 0 ? first : second;
  return wrap(larger + (logmap ? correction(std::abs(diff)) : 0));
}

// Integer max* of the LLR unit
inline int max_star(int first, int second, bool logmap) {
  int larger = first > second ? first : second;
  return larger + (logmap ? correction(std::abs(first - second)) : 0);
}

struct Branch {
  int next;
  int parity;
};

inline Branch trellis(int state, int u) {
  int s1 = (state >> 2) & 1;
  int s2 = (state >> 1) & 1;
  int s3 = state & 1;
  int feedback = u ^ s2 ^ s3;
  return {4 * feedback + 2 * s1 + s2, feedback ^ s1 ^ s3};
}

inline int gamma2(int apr_sum, int par, int u, int z) {
  return (u == 0 ? apr_sum : 0) + (z == 0 ? par : 0);
}

struct Path {
  int end;
  int gamma;
};

// Path of symbol (u0, u1) from a state over one radix-4 step
inline Path radix4_path(int state, int u0, int u1, const int apr_sum[2], const int par[2]) {
  Branch first = trellis(state, u0);
  Branch second = trellis(first.next, u1);
  return {second.next, gamma2(apr_sum[0], par[0], u0, first.parity) +
                           gamma2(apr_sum[1], par[1], u1, second.parity)};
}

inline int path_gamma(int from, int to, const int apr_sum[2], const int par[2]) {
  int found = 0;
  int gamma = 0;
  for (int symbol = 0; symbol < 4; symbol++) {
    Path path = radix4_path(from, symbol >> 1, symbol & 1, apr_sum, par);
    if (path.end == to) {
      found++;
      gamma = path.gamma;
    }
  }
  if (found != 1) std::abort();
  return gamma;
}

inline int tree4(const int candidate[4], bool logmap) {
  return max_star_mod(max_star_mod(candidate[0], candidate[1], logmap),
                      max_star_mod(candidate[2], candidate[3], logmap), logmap);
}

inline Metrics alpha_step(const Metrics& alpha, const int apr_sum[2], const int par[2],
                          bool logmap) {
  Metrics next{};
  for (int s = 0; s < kStates; s++) {
    int candidate[4];
    for (int i = 0; i < 4; i++) {
      int previous = 4 * (s % 2) + i;
      candidate[i] = wrap(alpha[previous] + path_gamma(previous, s, apr_sum, par));
    }
    next[s] = tree4(candidate, logmap);
  }
  return next;
}

inline Metrics beta_step(const Metrics& beta, const int apr_sum[2], const int par[2],
                         bool logmap) {
  Metrics next{};
  for (int s = 0; s < kStates; s++) {
    int candidate[4];
    for (int i = 0; i < 4; i++) {
      int following = 2 * i + s / 4;
      candidate[i] = wrap(beta[following] + path_gamma(s, following, apr_sum, par));
    }
    next[s] = tree4(candidate, logmap);
  }
  return next;
}

inline int floor_div16(int value) { return value >= 0 ? value / 16 : -((-value + 15) / 16); }

// One window: alpha from alpha_start, beta from beta_end, extrinsics by ascending step
inline WindowResult run_window(const std::vector<Step>& steps, const Metrics& alpha_start,
                               const Metrics& beta_end, bool logmap, int scale) {
  size_t count = steps.size();
  std::vector<std::array<int, 2>> apr_sum(count);
  for (size_t j = 0; j < count; j++) {
    for (int k = 0; k < 2; k++) apr_sum[j][k] = clamp(steps[j].sys[k] + steps[j].apr[k], -63, 63);
  }

  std::vector<Metrics> alpha(count + 1);
  alpha[0] = alpha_start;
  for (size_t j = 0; j < count; j++) {
    alpha[j + 1] = alpha_step(alpha[j], apr_sum[j].data(), steps[j].par, logmap);
  }

  std::vector<Metrics> beta(count + 1);
  beta[count] = beta_end;
  for (size_t j = count; j-- > 0;) {
    beta[j] = beta_step(beta[j + 1], apr_sum[j].data(), steps[j].par, logmap);
  }

  WindowResult result;
  result.alpha_end = alpha[count];
  result.beta_start = beta[0];
  result.ext.resize(count);
  result.hd.resize(count);

  for (size_t j = 0; j < count; j++) {
    int alpha_rel[kStates];
    int beta_rel[kStates];
    for (int s = 0; s < kStates; s++) {
      alpha_rel[s] = signed10(alpha[j][s] - alpha[j][0]);
      beta_rel[s] = signed10(beta[j + 1][s] - beta[j + 1][0]);
    }

    int symbol_metric[4];
    for (int symbol = 0; symbol < 4; symbol++) {
      int term[kStates];
      for (int s = 0; s < kStates; s++) {
        Path path = radix4_path(s, symbol >> 1, symbol & 1, apr_sum[j].data(), steps[j].par);
        term[s] = alpha_rel[s] + path.gamma + beta_rel[path.end];
      }
      int level1[4];
      for (int i = 0; i < 4; i++) level1[i] = max_star(term[2 * i], term[2 * i + 1], logmap);
      int level2[2];
      for (int i = 0; i < 2; i++) level2[i] = max_star(level1[2 * i], level1[2 * i + 1], logmap);
      symbol_metric[symbol] = max_star(level2[0], level2[1], logmap);
    }

    int llr[2];
    llr[0] = max_star(symbol_metric[0], symbol_metric[1], logmap) -
             max_star(symbol_metric[2], symbol_metric[3], logmap);
    llr[1] = max_star(symbol_metric[0], symbol_metric[2], logmap) -
             max_star(symbol_metric[1], symbol_metric[3], logmap);

    for (int k = 0; k < 2; k++) {
      int raw = llr[k] - apr_sum[j][k];
      result.ext[j][k] = clamp(floor_div16(raw * scale + 8), -127, 127);
      result.hd[j][k] = llr[k] < 0 ? 1 : 0;
    }
  }
  return result;
}

// Beta at step K from the three tail steps, index t holding step K + t
inline Metrics tail_beta(const int sys[3], const int par[3]) {
  Metrics beta{};
  for (int s = 0; s < kStates; s++) beta[s] = s == 0 ? 0 : kMetricMod - 64;
  for (int t = 2; t >= 0; t--) {
    int ls = clamp(sys[t], -15, 15);
    int lp = clamp(par[t], -15, 15);
    Metrics next{};
    for (int s = 0; s < kStates; s++) {
      int s1 = (s >> 2) & 1;
      int s2 = (s >> 1) & 1;
      int s3 = s & 1;
      int following = 2 * s1 + s2;
      next[s] = wrap(beta[following] + gamma2(ls, lp, s2 ^ s3, s1 ^ s3));
    }
    beta = next;
  }
  return beta;
}

}  // namespace siso_model
