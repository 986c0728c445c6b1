// Transaction-level reference model of the turbo decoder subsystem
#ifndef MCT_MODEL_H
#define MCT_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace mct {

// Descriptor codes
enum Op { kOpDecode = 0, kOpEncode = 1 };
enum Algo { kAlgoMaxLog = 0, kAlgoLogMap = 1 };
enum CrcSel { kCrcNone = 0, kCrcPoly1 = 1, kCrcPoly2 = 2 };
enum Stop { kStopNone = 0, kStopCrc = 1, kStopStability = 2, kStopEither = 3 };
enum Harq { kHarqNone = 0, kHarqStore = 1, kHarqCombine = 2 };
enum Code { kCodeLte = 0, kCodeDuoBinary = 1 };

// Completion codes
enum Status {
  kStatusOk = 0,
  kStatusInvalid = 1,
  kStatusAborted = 2,
  kStatusFlushed = 3,
  kStatusDmaError = 4,
  kStatusFetchError = 5
};

enum Reason {
  kReasonNone = 0,
  kReasonOp = 1,
  kReasonKRange = 2,
  kReasonF1Even = 3,
  kReasonF2Odd = 4,
  kReasonFRange = 5,
  kReasonQppNotPerm = 6,
  kReasonEBelowK = 7,
  kReasonReserved = 8,
  kReasonFiller = 9,
  kReasonNcb = 10,
  kReasonIter = 11,
  kReasonScale = 12,
  kReasonAlign = 13,
  kReasonDbN = 14,
  kReasonDbPRange = 15,
  kReasonArpNotPerm = 16,
  kReasonDbPattern = 17,
  kReasonDbE = 18,
  kReasonDbMode = 19
};

constexpr uint32_t kCrcPoly24A = 0x864CFB;
constexpr uint32_t kCrcPoly24B = 0x800063;
constexpr int kColumns = 32;
constexpr int kTailSteps = 3;
constexpr int kChannelMax = 31;
constexpr int kSoftMax = 127;
constexpr int kNull = -1;

// Duo-binary limits, in couples
constexpr unsigned kDbMinCouples = 24;
constexpr unsigned kDbMaxCouples = 2400;
constexpr unsigned kDbWindow = 16;

extern const std::array<uint8_t, kColumns> kLteColumnPermutation;

// Live global tables that a job captures at acceptance
struct Tables {
  uint32_t crc_poly1 = kCrcPoly24A;
  uint32_t crc_poly2 = kCrcPoly24B;
  std::array<uint8_t, kColumns> colperm = kLteColumnPermutation;
};

// Every field of a 64-byte descriptor (reserved bits kept in raw words). A duo-binary
// job keeps N in k, P0 in f1 and P1 in f2.
struct Job {
  unsigned op = kOpDecode;
  unsigned code = kCodeLte;
  unsigned algo = kAlgoLogMap;
  unsigned crc = kCrcNone;
  unsigned stop = kStopNone;
  unsigned harq = kHarqNone;
  unsigned rv = 0;
  unsigned tag = 0;
  unsigned k = 0;
  unsigned filler = 0;
  unsigned f1 = 0;
  unsigned f2 = 0;
  unsigned e = 0;
  unsigned ncb = 0;
  unsigned scale = 16;
  unsigned it_min = 0;
  unsigned it_max = 8;
  unsigned p2 = 0;
  unsigned p3 = 0;
  unsigned y_pattern = 0;
  unsigned w_pattern = 0;
  unsigned y_period = 1;  // 1 to 16, the descriptor holds the period minus 1
  unsigned w_period = 1;
  uint64_t in_addr = 0;
  uint64_t harq_in_addr = 0;
  uint64_t harq_out_addr = 0;
  uint64_t out_addr = 0;
};

using DescriptorWords = std::array<uint32_t, 16>;

DescriptorWords pack_descriptor(const Job& job);
Job unpack_descriptor(const DescriptorWords& words);
// Reason code of the first failing validation rule, kReasonNone when valid. Without
// with_duobinary the code bit is reserved, as in release 1.0.
unsigned validate_descriptor(const DescriptorWords& words, bool with_duobinary = false);
bool qpp_is_permutation(unsigned k, unsigned f1, unsigned f2);
// A valid (f1, f2) pair for K: the LTE pair where known, otherwise drawn from seed
void pick_qpp(unsigned k, uint64_t seed, unsigned& f1, unsigned& f2);

// Deterministic generator (xoshiro256** seeded through splitmix64)
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next();
  unsigned below(unsigned bound);
  double uniform();
  double gaussian();

 private:
  uint64_t state_[4];
  bool have_spare_ = false;
  double spare_ = 0.0;
};

// CRC over bits in transmission order, register from 0, result 0 means pass
uint32_t crc24(const std::vector<uint8_t>& bits, uint32_t poly);
// Replace the last 24 bits with the parity so that crc24 of the result is 0
void crc24_attach(std::vector<uint8_t>& bits, uint32_t poly);

inline unsigned qpp(unsigned k, unsigned f1, unsigned f2, unsigned x) {
  const uint64_t xx = x;
  return static_cast<unsigned>((f1 * xx + (f2 * ((xx * xx) % k)) % k) % k);
}

// Encoder streams: d[0..2] of D = K + 4 values, each 0, 1 or kNull
struct Streams {
  unsigned k = 0;
  std::vector<int> d[3];
};
Streams turbo_encode(const std::vector<uint8_t>& info, unsigned filler, unsigned f1,
                     unsigned f2);

// Sub-block interleaver and circular buffer geometry
struct CircularBuffer {
  unsigned k = 0;
  unsigned d = 0;
  unsigned rows = 0;
  unsigned kpi = 0;
  unsigned nd = 0;
  unsigned kw = 0;
  // For every position n below Kw: stream * D + index into d, or kNull
  std::vector<int> source;
  // For every stream and index: circular buffer position
  std::vector<unsigned> position[3];
};
CircularBuffer circular_buffer(unsigned k, unsigned filler,
                               const std::array<uint8_t, kColumns>& colperm);
unsigned effective_ncb(unsigned ncb, unsigned kw);
unsigned start_position(unsigned rows, unsigned ncb, unsigned rv);
// Circular buffer position of every rate-matched value e(0..E-1)
std::vector<unsigned> bit_selection(const CircularBuffer& cb, unsigned ncb, unsigned rv,
                                    unsigned e);
std::vector<uint8_t> rate_match(const Streams& streams, const CircularBuffer& cb, unsigned ncb,
                                unsigned rv, unsigned e);

// Channel: BPSK with bit 0 sent as +1 over real AWGN.
// sigma^2 = 1 / (2 * (1/3) * 10^(EbN0/10)), one noise sample per transmitted value.
double noise_variance(double ebn0_db);
// Received samples y = (1 - 2b) + sigma * n
std::vector<double> awgn_samples(const std::vector<uint8_t>& bits, double ebn0_db, Rng& rng);
// LLR = 2y / sigma^2 and byte = clamp(round(4 LLR), -127, 127), ties away from zero
int8_t quantize_llr(double llr);
std::vector<int8_t> channel_llrs(const std::vector<uint8_t>& bits, double ebn0_db, Rng& rng);

inline int sat(int value, int limit) {
  return value > limit ? limit : (value < -limit ? -limit : value);
}

// Decoder input after rate recovery: K values per stream and the twelve tails
struct TailLlrs {
  int sys1[kTailSteps];
  int par1[kTailSteps];
  int sys2[kTailSteps];
  int par2[kTailSteps];
};
struct DecoderInput {
  unsigned k = 0;
  std::vector<int> sys;
  std::vector<int> par1;
  std::vector<int> par2;
  TailLlrs tail{};
};

struct RateRecoveryResult {
  std::vector<int8_t> soft;      // Kw values of the soft buffer
  std::vector<int8_t> harq_out;  // image written for harq=store or combine
  DecoderInput input;
};
RateRecoveryResult rate_recover(const Job& job, const std::vector<int8_t>& llrs,
                                const std::vector<int8_t>& harq_in, const Tables& tables);
// Decoder input straight from encoder streams (noiseless, +-31, filler +31)
DecoderInput noiseless_input(const Streams& streams, unsigned filler);

// Lane geometry of a block on a build with num_siso engines
struct LaneGeometry {
  unsigned p = 0;
  unsigned m = 0;
  unsigned windows = 0;
  unsigned last_window_steps = 0;
};
LaneGeometry lane_geometry(unsigned k, unsigned num_siso);

// Banked layout of every lane-parallel store
struct BankLocation {
  unsigned half = 0;
  unsigned bank = 0;
  unsigned word = 0;
};
BankLocation bank_location(unsigned x, const LaneGeometry& geometry, unsigned num_siso);
// Inverse of bank_location, -1 when (half, bank, word) holds no step of the block
int bank_position(unsigned half, unsigned bank, unsigned word, unsigned k,
                  const LaneGeometry& geometry, unsigned num_siso);
// Words of a code block region (largest word index plus one)
unsigned region_words(const LaneGeometry& geometry, unsigned num_siso);

// QPP seeds of dec_cfg_t, entries at and above P are 0
struct QppSeed {
  unsigned lane_q0[16] = {};
  unsigned lane_c[16] = {};
  unsigned delta_q0 = 0;
  unsigned delta_r0 = 0;
  unsigned second_q = 0;
  unsigned second_r = 0;
};
QppSeed qpp_seed(unsigned k, unsigned f1, unsigned f2, const LaneGeometry& geometry);

// Fixed-point decoder
struct DecoderConfig {
  unsigned k = 0;
  unsigned f1 = 0;
  unsigned f2 = 0;
  unsigned num_siso = 16;
  unsigned algo = kAlgoLogMap;
  unsigned scale = 16;
  unsigned it_min = 0;
  unsigned it_max = 8;
  unsigned stop = kStopNone;
  unsigned crc = kCrcNone;
  uint32_t crc_poly = 0;
  bool keep_extrinsics = false;
};

struct DecoderResult {
  unsigned iterations = 0;
  bool crc_checked = false;
  bool crc_pass = false;
  std::vector<uint8_t> bits;   // K hard decisions of the last iteration
  std::vector<uint8_t> bytes;  // K / 8 output bytes
  // Per half-iteration (0 = constituent 1 of iteration 1) the stored extrinsic
  // of every natural bit position, filled when keep_extrinsics is set
  std::vector<std::vector<int8_t>> extrinsics;
};
DecoderResult decode_fixed(const DecoderConfig& config, const DecoderInput& input);

// Double-precision Log-MAP decoder: whole block, exact max*, no windows, no saturation
struct DoubleInput {
  unsigned k = 0;
  std::vector<double> sys;
  std::vector<double> par1;
  std::vector<double> par2;
  double tail_sys1[kTailSteps];
  double tail_par1[kTailSteps];
  double tail_sys2[kTailSteps];
  double tail_par2[kTailSteps];
};
std::vector<uint8_t> decode_double(const DoubleInput& input, unsigned f1, unsigned f2,
                                   unsigned iterations);
// Split per-stream values d[0..2] (D each) into decoder inputs with the tail placement
DoubleInput double_input(const std::vector<double> d[3], unsigned k);

// Duo-binary tail-biting code

// ARP interleaver: interleaved couple j carries natural couple arp(j), with A and B
// exchanged when that natural index is odd
struct ArpParams {
  unsigned n = 0;
  unsigned p0 = 0;
  unsigned p1 = 0;
  unsigned p2 = 0;
  unsigned p3 = 0;
};
ArpParams arp_params(const Job& job);
unsigned arp(const ArpParams& params, unsigned j);
inline bool arp_swapped(unsigned natural) { return (natural & 1u) != 0; }
// The validation rule: gcd(P0, N/4) = 1 and the four class images distinct
bool arp_is_permutation(const ArpParams& params);

// Y and W puncturing, bit i of a pattern keeps couples j with j mod period = i
struct Puncturing {
  unsigned y_pattern = 1;
  unsigned y_period = 1;
  unsigned w_pattern = 1;
  unsigned w_period = 1;
  bool keeps_y(unsigned j) const { return (y_pattern >> (j % y_period)) & 1u; }
  bool keeps_w(unsigned j) const { return (w_pattern >> (j % w_period)) & 1u; }
};
Puncturing puncturing(const Job& job);
// E of a block: 2N plus two values for every kept Y and every kept W
unsigned db_coded_length(unsigned n, const Puncturing& punct);

// One constituent step for input symbol (a, b), state 4 s1 + 2 s2 + s3
struct DbTransition {
  unsigned next;
  unsigned y;
  unsigned w;
};
DbTransition db_transition(unsigned state, unsigned a, unsigned b);
// Circulation state from N mod 7 (1 to 6) and the final state of the pass from state 0
unsigned db_circulation_state(unsigned n, unsigned final_state);

// Encoder output per couple, constituent 2 in interleaved order (a2 and b2 its input)
struct DbStreams {
  unsigned n = 0;
  std::vector<uint8_t> a;
  std::vector<uint8_t> b;
  std::vector<uint8_t> a2;
  std::vector<uint8_t> b2;
  std::vector<uint8_t> y1;
  std::vector<uint8_t> w1;
  std::vector<uint8_t> y2;
  std::vector<uint8_t> w2;
  unsigned circulation[2] = {0, 0};
  unsigned end_state[2] = {0, 0};
};
// info holds 2N bits, A_j at 2j and B_j at 2j + 1
DbStreams db_encode(const std::vector<uint8_t>& info, const ArpParams& params);
// E coded bits: A0 B0 .. A(N-1) B(N-1), then Y1_j Y2_j of every kept j, then W1_j W2_j
std::vector<uint8_t> db_puncture(const DbStreams& streams, const Puncturing& punct);

// Decoder input per couple, 6-bit values with 0 at punctured positions
struct DbDecoderInput {
  unsigned n = 0;
  std::vector<int> a;
  std::vector<int> b;
  std::vector<int> y1;
  std::vector<int> w1;
  std::vector<int> y2;
  std::vector<int> w2;
};
DbDecoderInput db_rate_recover(unsigned n, const Puncturing& punct,
                               const std::vector<int8_t>& llrs);
// Noiseless input (+-31 where sent, 0 where punctured)
DbDecoderInput db_noiseless_input(const DbStreams& streams, const Puncturing& punct);

// Lanes of a duo-binary block: M = N/P couples, windows of 16 with the last taking the rest
LaneGeometry db_lane_geometry(unsigned n, unsigned num_siso);
// A couple fills one row (A in the even half, B in the odd half), so half is left at 0
BankLocation db_bank_location(unsigned couple, const LaneGeometry& geometry, unsigned num_siso);
unsigned db_region_words(const LaneGeometry& geometry, unsigned num_siso);
unsigned db_boundary_words(const LaneGeometry& geometry, unsigned num_siso);

// Fixed-point duo-binary decoder. A step holds one couple as constituent 1 would see it.
// With swap set the step exchanges A and B on the way in and out, as constituent 2 does
// for odd natural couples. Index z - 1 of apriori and extrinsic holds symbol z (01, 10, 11).
struct DbStep {
  int a = 0;
  int b = 0;
  int y = 0;
  int w = 0;
  int apriori[3] = {0, 0, 0};
  bool swap = false;
};
using DbMetrics = std::array<int, 8>;
// The 16 gammas of a step after the spread clip, index 4 z + 2 y + w
std::array<int, 16> db_step_gammas(const DbStep& step);

struct DbWindowResult {
  std::vector<std::array<int, 3>> extrinsic;
  std::vector<std::array<uint8_t, 2>> hard;  // A, B
  DbMetrics alpha_end{};
  DbMetrics beta_start{};
};
DbWindowResult db_run_window(const std::vector<DbStep>& steps, const DbMetrics& alpha_start,
                             const DbMetrics& beta_end, bool logmap, unsigned scale);

struct DbDecoderConfig {
  ArpParams arp;
  unsigned num_siso = 16;
  unsigned algo = kAlgoLogMap;
  unsigned scale = 16;
  unsigned it_min = 0;
  unsigned it_max = 8;
  unsigned stop = kStopNone;
  unsigned crc = kCrcNone;
  uint32_t crc_poly = 0;
  bool keep_extrinsics = false;
};
// bits holds the 2N decisions, A_j at 2j. Kept extrinsics are 3N values a half-iteration,
// natural couple j at 3j to 3j + 2 for symbols 01, 10 and 11.
DecoderResult db_decode_fixed(const DbDecoderConfig& config, const DbDecoderInput& input);

// Double-precision Log-MAP decoder of the tail-biting code, 2N decisions
struct DbDoubleInput {
  unsigned n = 0;
  std::vector<double> a;
  std::vector<double> b;
  std::vector<double> y1;
  std::vector<double> w1;
  std::vector<double> y2;
  std::vector<double> w2;
};
std::vector<uint8_t> db_decode_double(const DbDoubleInput& input, const ArpParams& params,
                                      unsigned iterations);

// Packing of small blocks onto engine groups

// Words a bank of the layout-indexed stores of a build, each the worst case over every
// legal LTE K, and the code block pool with the largest region a packed block may take
struct StoreWords {
  unsigned ext_bank = 0;
  unsigned hd = 0;
  unsigned boundary = 0;
  unsigned cb_pool = 0;
  unsigned region_cap = 0;
};
StoreWords store_words(unsigned num_siso);
// Blocks that can decode at once (Q); segment j is engines jE to jE + E - 1, E = S/Q
unsigned pack_segments(unsigned num_siso);

// Group of a block: G = (S/Q) << group_log engines, and the code block region in words
// a bank. k_or_n is K for the LTE code and N for the duo-binary code.
struct GroupChoice {
  unsigned group_log = 0;
  unsigned g = 0;
  unsigned p = 0;
  unsigned region = 0;
};
GroupChoice group_size(unsigned code, unsigned k_or_n, unsigned num_siso);

std::vector<uint8_t> pack_bits(const std::vector<uint8_t>& bits);
std::vector<uint8_t> unpack_bits(const std::vector<uint8_t>& bytes, unsigned count);

// Job level: images in memory and every expected output
struct JobImages {
  std::vector<uint8_t> info;     // K information bits (filler bits 0), 2N for code 1
  std::vector<uint8_t> in;       // LLR bytes (decode) or packed info bits (encode)
  std::vector<uint8_t> harq_in;  // Kw bytes, used for harq=combine
};

struct ImageOptions {
  uint64_t seed = 1;
  unsigned crc_attach = kCrcNone;  // polynomial selector to attach a CRC with
  bool noiseless = false;
  double ebn0_db = 1.0;
  bool random_harq_in = true;  // random bytes, otherwise a noisy earlier transmission
};
JobImages make_job_images(const Job& job, const Tables& tables, const ImageOptions& options);

struct Expected {
  unsigned status = kStatusOk;
  unsigned reason = kReasonNone;
  unsigned tag = 0;
  unsigned iterations = 0;
  bool crc_pass = false;
  bool crc_checked = false;
  bool harq_partial = false;
  bool early_stop = false;  // decode job stopped before it_max
  bool encode = false;      // op field is encode, also for INVALID records
  unsigned k = 0;
  std::vector<uint8_t> out;       // decoded bytes, or packed rate-matched bits
  bool writes_harq_out = false;
  std::vector<uint8_t> harq_out;  // Kw bytes
  DecoderResult decoder;          // full decoder result for decode jobs
};
// Expected outputs of an accepted descriptor that completes normally. with_duobinary
// validates and runs code 1 jobs as the mode does.
Expected expect_job(const DescriptorWords& words, const std::vector<uint8_t>& in,
                    const std::vector<uint8_t>& harq_in, const Tables& tables,
                    unsigned num_siso, bool with_duobinary = false);

// Completion record words as written to the completion ring
std::array<uint32_t, 4> pack_completion(const Expected& expected, unsigned sq_index);

// Fixed-point primitives shared by the LTE and duo-binary decoders
namespace fixed {

constexpr int kMetricMask = 1023;

inline int correction(int difference) {
  if (difference == 0) return 3;
  if (difference <= 3) return 2;
  if (difference <= 8) return 1;
  return 0;
}

inline int signed10(int value) {
  value &= kMetricMask;
  return value >= 512 ? value - 1024 : value;
}

inline int maxstar_modulo(int a, int b, bool logmap) {
  const int d = signed10(a - b);
  const int winner = d >= 0 ? a : b;
  if (!logmap) return winner;
  return (winner + correction(d < 0 ? -d : d)) & kMetricMask;
}

inline int maxstar_linear(int a, int b, bool logmap) {
  const int winner = a >= b ? a : b;
  if (!logmap) return winner;
  return winner + correction(a >= b ? a - b : b - a);
}

inline int floor_div16(int value) { return value >= 0 ? value / 16 : -((15 - value) / 16); }

}  // namespace fixed

}  // namespace mct

#endif
