// Frame error rate of the fixed-point decoder against double-precision Log-MAP
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <thread>
#include <vector>

#include "mct_model.h"

using namespace mct;

namespace {

constexpr unsigned kBlock = 6144;
constexpr unsigned kF1 = 263;
constexpr unsigned kF2 = 480;
constexpr unsigned kIterations = 8;
constexpr double kTargetFer = 1e-2;
constexpr int kCurves = 3;
const char* const kCurveNames[kCurves] = {"double Log-MAP", "fixed Log-MAP", "fixed Max-Log 12/16"};
const double kGapLimit[kCurves] = {0.0, 0.25, 0.40};

struct Settings {
  double start_db = 0.20;
  double stop_db = 1.00;
  double step_db = 0.05;
  unsigned max_frames = 600;
  unsigned min_errors = 50;
  unsigned batch = 20;
  unsigned threads = 2;
  unsigned num_siso = 16;
  uint64_t seed = 20240601;
};

struct Point {
  double ebn0_db = 0.0;
  unsigned frames = 0;
  unsigned errors[kCurves] = {};
};

uint64_t frame_seed(uint64_t base, unsigned point, unsigned frame) {
  return base ^ (uint64_t{point} << 40) ^ (uint64_t{frame} * 0x9E3779B97F4A7C15ull);
}

// One frame through the channel and all three decoders, bit 0 set for a frame error
unsigned run_frame(double ebn0_db, uint64_t seed, unsigned num_siso, const CircularBuffer& cb) {
  Rng rng(seed);
  std::vector<uint8_t> info(kBlock);
  for (auto& bit : info) bit = rng.next() >> 63;

  Job job;
  job.k = kBlock;
  job.f1 = kF1;
  job.f2 = kF2;
  job.e = 3 * (kBlock + 4);
  const Streams streams = turbo_encode(info, 0, kF1, kF2);
  const std::vector<uint8_t> bits = rate_match(streams, cb, 0, 0, job.e);
  const std::vector<unsigned> positions = bit_selection(cb, 0, 0, job.e);
  const std::vector<double> y = awgn_samples(bits, ebn0_db, rng);
  const double gain = 2.0 / noise_variance(ebn0_db);

  // Unquantized LLRs per stream for the double decoder, bytes for the fixed-point path
  std::vector<double> d[3];
  for (auto& stream : d) stream.assign(cb.d, 0.0);
  std::vector<int8_t> bytes(job.e);
  for (unsigned i = 0; i < job.e; ++i) {
    const double llr = gain * y[i];
    const int source = cb.source[positions[i]];
    d[source / cb.d][source % cb.d] = llr;
    bytes[i] = quantize_llr(llr);
  }

  unsigned mask = 0;
  if (decode_double(double_input(d, kBlock), kF1, kF2, kIterations) != info) mask |= 1;

  const DecoderInput input = rate_recover(job, bytes, {}, Tables()).input;
  DecoderConfig config;
  config.k = kBlock;
  config.f1 = kF1;
  config.f2 = kF2;
  config.num_siso = num_siso;
  config.it_max = kIterations;
  config.stop = kStopNone;
  config.algo = kAlgoLogMap;
  config.scale = 16;
  if (decode_fixed(config, input).bits != info) mask |= 2;
  config.algo = kAlgoMaxLog;
  config.scale = 12;
  if (decode_fixed(config, input).bits != info) mask |= 4;
  return mask;
}

// Wilson score interval at 95 %
void wilson(unsigned errors, unsigned frames, double& low, double& high) {
  const double z = 1.96;
  const double n = frames;
  const double p = errors / n;
  const double centre = (p + z * z / (2 * n)) / (1 + z * z / n);
  const double half = z * std::sqrt(p * (1 - p) / n + z * z / (4 * n * n)) / (1 + z * z / n);
  low = std::max(centre - half, 1e-9);
  high = std::min(centre + half, 1.0);
}

// Eb/N0 where log10(FER) crosses the target between two points
double interpolate(double x0, double fer0, double x1, double fer1) {
  const double l0 = std::log10(fer0);
  const double l1 = std::log10(fer1);
  const double target = std::log10(kTargetFer);
  if (l0 == l1) return x0;
  const double t = (l0 - target) / (l0 - l1);
  return x0 + std::min(std::max(t, 0.0), 1.0) * (x1 - x0);
}

struct Crossing {
  bool found = false;
  double estimate = 0.0;
  double low = 0.0;
  double high = 0.0;
};

// Crossing after the last point at or above the target, with a 95 % band from the
// Wilson bounds of the two bracketing points
Crossing find_crossing(const std::vector<Point>& points, int curve) {
  Crossing crossing;
  int last_above = -1;
  for (size_t i = 0; i < points.size(); ++i) {
    if (static_cast<double>(points[i].errors[curve]) / points[i].frames >= kTargetFer) {
      last_above = static_cast<int>(i);
    }
  }
  if (last_above < 0 || last_above + 1 >= static_cast<int>(points.size())) return crossing;
  const Point& a = points[last_above];
  const Point& b = points[last_above + 1];
  const double fer_a = static_cast<double>(a.errors[curve]) / a.frames;
  const double fer_b = std::max(static_cast<double>(b.errors[curve]), 0.5) / b.frames;
  double a_low, a_high, b_low, b_high;
  wilson(a.errors[curve], a.frames, a_low, a_high);
  wilson(b.errors[curve], b.frames, b_low, b_high);
  crossing.found = true;
  crossing.estimate = interpolate(a.ebn0_db, fer_a, b.ebn0_db, fer_b);
  crossing.low = interpolate(a.ebn0_db, std::max(a_low, kTargetFer), b.ebn0_db,
                             std::min(b_low, kTargetFer * 0.999));
  crossing.high = interpolate(a.ebn0_db, std::max(a_high, kTargetFer), b.ebn0_db,
                              std::min(b_high, kTargetFer * 0.999));
  return crossing;
}

void usage() {
  std::printf(
      "accuracy [--start dB] [--stop dB] [--step dB] [--frames N] [--errors N]\n"
      "         [--threads N] [--siso S] [--seed N]\n");
}

}  // namespace

int main(int argc, char** argv) {
  Settings settings;
  for (int i = 1; i < argc; ++i) {
    const std::string option = argv[i];
    if (i + 1 >= argc) {
      usage();
      return 2;
    }
    const char* value = argv[++i];
    if (option == "--start") settings.start_db = std::atof(value);
    else if (option == "--stop") settings.stop_db = std::atof(value);
    else if (option == "--step") settings.step_db = std::atof(value);
    else if (option == "--frames") settings.max_frames = std::atoi(value);
    else if (option == "--errors") settings.min_errors = std::atoi(value);
    else if (option == "--threads") settings.threads = std::max(1, std::atoi(value));
    else if (option == "--siso") settings.num_siso = std::atoi(value);
    else if (option == "--seed") settings.seed = std::strtoull(value, nullptr, 0);
    else {
      usage();
      return 2;
    }
  }

  const auto began = std::chrono::steady_clock::now();
  const CircularBuffer cb = circular_buffer(kBlock, 0, kLteColumnPermutation);
  std::printf("K=%u f1=%u f2=%u, rate 1/3 (E=%u), %u iterations, S=%u, seed %llu\n", kBlock, kF1,
              kF2, 3 * (kBlock + 4), kIterations, settings.num_siso,
              static_cast<unsigned long long>(settings.seed));
  std::printf("%8s %7s %12s %12s %12s\n", "Eb/N0", "frames", "double", "fixed LM", "fixed MLM");

  std::vector<Point> points;
  const int steps = static_cast<int>(std::lround((settings.stop_db - settings.start_db) / settings.step_db));
  for (int index = 0; index <= steps; ++index) {
    Point point;
    point.ebn0_db = settings.start_db + index * settings.step_db;

    // Batches of a fixed size, so the result never depends on the thread count
    while (point.frames < settings.max_frames) {
      const unsigned count = std::min(settings.batch, settings.max_frames - point.frames);
      std::vector<unsigned> masks(count, 0);
      std::vector<std::thread> workers;
      for (unsigned t = 0; t < settings.threads; ++t) {
        workers.emplace_back([&, t]() {
          for (unsigned f = t; f < count; f += settings.threads) {
            masks[f] = run_frame(point.ebn0_db,
                                 frame_seed(settings.seed, index, point.frames + f),
                                 settings.num_siso, cb);
          }
        });
      }
      for (auto& worker : workers) worker.join();
      for (unsigned mask : masks) {
        for (int c = 0; c < kCurves; ++c) point.errors[c] += (mask >> c) & 1;
      }
      point.frames += count;
      bool enough = true;
      for (int c = 0; c < kCurves; ++c) enough &= point.errors[c] >= settings.min_errors;
      if (enough) break;
    }

    std::printf("%8.2f %7u", point.ebn0_db, point.frames);
    for (int c = 0; c < kCurves; ++c) {
      std::printf(" %12.4g", static_cast<double>(point.errors[c]) / point.frames);
    }
    std::printf("\n");
    std::fflush(stdout);
    points.push_back(point);

    bool all_below = true;
    for (int c = 0; c < kCurves; ++c) {
      all_below &= static_cast<double>(point.errors[c]) / point.frames < kTargetFer;
    }
    if (all_below) break;
  }

  // Crossings and gaps
  Crossing crossing[kCurves];
  bool ok = true;
  for (int c = 0; c < kCurves; ++c) {
    crossing[c] = find_crossing(points, c);
    if (!crossing[c].found) {
      std::printf("FAIL %s: no crossing of FER %.0e in the sweep\n", kCurveNames[c], kTargetFer);
      ok = false;
      continue;
    }
    std::printf("%-20s FER 1e-2 at %.3f dB (95%% band %.3f to %.3f dB)\n", kCurveNames[c],
                crossing[c].estimate, crossing[c].low, crossing[c].high);
  }

  int passed = 0, failed = 0;
  for (int c = 1; c < kCurves && crossing[0].found; ++c) {
    if (!crossing[c].found) {
      ++failed;
      continue;
    }
    const double gap = crossing[c].estimate - crossing[0].estimate;
    const double worst = crossing[c].high - crossing[0].low;
    const bool pass = gap <= kGapLimit[c];
    std::printf("%s %-20s gap %.3f dB (limit %.2f dB, 95%% worst case %.3f dB)\n",
                pass ? "PASS" : "FAIL", kCurveNames[c], gap, kGapLimit[c], worst);
    (pass ? passed : failed) += 1;
  }
  if (!crossing[0].found) failed += 2;
  if (!ok && failed == 0) failed = 1;

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - began).count();
  std::printf("run time %.0f s with %u threads\n", seconds, settings.threads);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
