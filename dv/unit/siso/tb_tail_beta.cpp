// Verilator testbench of mct_tail_beta against siso_model.h
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "Vmct_tail_beta.h"
#include "siso_model.h"
#include "verilated.h"

namespace {

constexpr int kChW = 6;
constexpr int kMetricW = 10;
constexpr int kLatency = 2;

uint32_t pack3(const int value[3]) {
  uint32_t mask = (1u << kChW) - 1;
  uint32_t packed = 0;
  for (int t = 0; t < 3; t++) packed |= (uint32_t(value[t]) & mask) << (t * kChW);
  return packed;
}

template <typename Wide>
siso_model::Metrics unpack_metrics(const Wide& wide) {
  siso_model::Metrics metrics{};
  for (int s = 0; s < siso_model::kStates; s++) {
    int value = 0;
    for (int bit = 0; bit < kMetricW; bit++) {
      int position = s * kMetricW + bit;
      value |= int((wide[position / 32] >> (position % 32)) & 1) << bit;
    }
    metrics[s] = value;
  }
  return metrics;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vmct_tail_beta>(context.get());
  std::mt19937 rng(7);
  long passed = 0;
  long failed = 0;

  auto tick = [&]() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  };

  dut->clk = 0;
  dut->rst_n = 0;
  dut->in_valid = 0;
  dut->eval();
  tick();
  dut->rst_n = 1;
  dut->eval();

  // Every combination of the extreme and middle values, then random ones
  const int corner[] = {-31, -16, -15, -1, 0, 1, 15, 16, 31};
  const int corner_trials = 9 * 9 * 9 * 9;
  const int trials = corner_trials + 20000;
  long corner_failed = 0;
  for (int trial = 0; trial < trials; trial++) {
    if (trial == corner_trials) corner_failed = failed;
    int sys[3];
    int par[3];
    if (trial < 9 * 9 * 9 * 9) {
      int index = trial;
      sys[0] = corner[index % 9];
      index /= 9;
      par[0] = corner[index % 9];
      index /= 9;
      sys[1] = corner[index % 9];
      index /= 9;
      par[1] = corner[index % 9];
      sys[2] = corner[trial % 5];
      par[2] = corner[8 - trial % 7];
    } else {
      for (int t = 0; t < 3; t++) {
        sys[t] = int(rng() % 63) - 31;
        par[t] = int(rng() % 63) - 31;
      }
    }

    dut->in_valid = 1;
    dut->in_sys = pack3(sys);
    dut->in_par = pack3(par);
    tick();
    dut->in_valid = 0;
    dut->in_sys = rng() & 0x3ffff;
    dut->in_par = rng() & 0x3ffff;
    for (int wait = 1; wait < kLatency; wait++) {
      dut->eval();
      if (dut->out_valid) failed++;
      tick();
    }
    dut->eval();

    siso_model::Metrics expected = siso_model::tail_beta(sys, par);
    siso_model::Metrics seen = unpack_metrics(dut->out_beta);
    if (dut->out_valid && seen == expected) {
      passed++;
    } else {
      failed++;
      if (failed <= 10) {
        std::printf("trial %d: valid %d state 0 %d expected %d\n", trial, int(dut->out_valid),
                    seen[0], expected[0]);
      }
    }
    tick();
  }

  dut->final();
  long random_failed = failed - corner_failed;
  std::printf("%s tail_beta.corners\n", corner_failed == 0 ? "PASS" : "FAIL");
  std::printf("%s tail_beta.random\n", random_failed == 0 ? "PASS" : "FAIL");
  std::printf("%ld checks passed, %ld checks failed\n", passed, failed);
  int tests_failed = (corner_failed != 0) + (random_failed != 0);
  std::printf("%d passed, %d failed\n", 2 - tests_failed, tests_failed);
  return tests_failed == 0 ? 0 : 1;
}
