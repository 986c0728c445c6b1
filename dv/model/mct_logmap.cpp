// Double-precision Log-MAP turbo decoder for the accuracy comparison
#include <cmath>
#include <algorithm>

#include "mct_model.h"

namespace mct {

namespace {

constexpr int kStates = 8;
constexpr double kMinusInfinity = -1e300;

struct Transition {
  int next;
  int parity;
};

Transition transition(int s, int u) {
  const int s1 = (s >> 2) & 1, s2 = (s >> 1) & 1, s3 = s & 1;
  const int a = u ^ s2 ^ s3;
  return {4 * a + 2 * s1 + s2, a ^ s1 ^ s3};
}

// Skip the correction once it is far below double resolution
double maxstar(double a, double b) {
  const double high = a > b ? a : b;
  const double difference = std::fabs(a - b);
  if (difference > 50.0) return high;
  return high + std::log1p(std::exp(-difference));
}

using Metrics = std::array<double, kStates>;

Metrics known() {
  Metrics metrics;
  metrics.fill(kMinusInfinity);
  metrics[0] = 0.0;
  return metrics;
}

// One constituent over the whole block, returns L - A for every step
void siso(const std::vector<double>& a, const std::vector<double>& lp, const double tail_sys[3],
          const double tail_par[3], std::vector<double>& extrinsic, std::vector<double>& llr) {
  const size_t k = a.size();
  std::vector<Metrics> alpha(k + 1);
  alpha[0] = known();
  for (size_t x = 0; x < k; ++x) {
    Metrics next;
    next.fill(kMinusInfinity);
    for (int s = 0; s < kStates; ++s) {
      for (int u = 0; u < 2; ++u) {
        const Transition t = transition(s, u);
        const double g = (u == 0 ? a[x] : 0.0) + (t.parity == 0 ? lp[x] : 0.0);
        next[t.next] = maxstar(next[t.next], alpha[x][s] + g);
      }
    }
    const double reference = next[0];
    for (int s = 0; s < kStates; ++s) next[s] -= reference;
    alpha[x + 1] = next;
  }

  // Tail steps drive the state to 0 with the input forced
  Metrics beta = known();
  for (int step = 2; step >= 0; --step) {
    Metrics previous;
    for (int s = 0; s < kStates; ++s) {
      const int s1 = (s >> 2) & 1, s2 = (s >> 1) & 1, s3 = s & 1;
      const int u = s2 ^ s3;
      const int z = s1 ^ s3;
      previous[s] = beta[2 * s1 + s2] + (u == 0 ? tail_sys[step] : 0.0) +
                    (z == 0 ? tail_par[step] : 0.0);
    }
    beta = previous;
  }

  extrinsic.assign(k, 0.0);
  llr.assign(k, 0.0);
  for (size_t x = k; x-- > 0;) {
    // Branch sums per input value, then an exact log-sum-exp over the eight states
    double term[2][kStates];
    double high[2] = {kMinusInfinity, kMinusInfinity};
    Metrics previous;
    for (int s = 0; s < kStates; ++s) {
      double branch[2];
      for (int u = 0; u < 2; ++u) {
        const Transition t = transition(s, u);
        const double g = (u == 0 ? a[x] : 0.0) + (t.parity == 0 ? lp[x] : 0.0);
        branch[u] = g + beta[t.next];
        term[u][s] = alpha[x][s] + branch[u];
        high[u] = std::max(high[u], term[u][s]);
      }
      previous[s] = maxstar(branch[0], branch[1]);
    }
    double sum[2] = {0.0, 0.0};
    for (int u = 0; u < 2; ++u) {
      for (int s = 0; s < kStates; ++s) sum[u] += std::exp(term[u][s] - high[u]);
    }
    llr[x] = (high[0] + std::log(sum[0])) - (high[1] + std::log(sum[1]));
    extrinsic[x] = llr[x] - a[x];

    // Keep beta near zero to avoid drift
    const double reference = previous[0];
    for (int s = 0; s < kStates; ++s) beta[s] = previous[s] - reference;
  }
}

}  // namespace

std::vector<uint8_t> decode_double(const DoubleInput& input, unsigned f1, unsigned f2,
                                   unsigned iterations) {
  const unsigned k = input.k;
  std::vector<unsigned> pi(k);
  for (unsigned x = 0; x < k; ++x) pi[x] = qpp(k, f1, f2, x);

  std::vector<double> le2(k, 0.0), le1(k), a(k), lp(k), extrinsic, llr;
  std::vector<uint8_t> hard(k, 0);
  for (unsigned iteration = 0; iteration < iterations; ++iteration) {
    for (unsigned x = 0; x < k; ++x) a[x] = input.sys[x] + le2[x];
    siso(a, input.par1, input.tail_sys1, input.tail_par1, extrinsic, llr);
    le1 = extrinsic;

    for (unsigned x = 0; x < k; ++x) a[x] = input.sys[pi[x]] + le1[pi[x]];
    siso(a, input.par2, input.tail_sys2, input.tail_par2, extrinsic, llr);
    for (unsigned x = 0; x < k; ++x) {
      le2[pi[x]] = extrinsic[x];
      hard[pi[x]] = llr[x] < 0.0 ? 1 : 0;
    }
  }
  return hard;
}

}  // namespace mct
