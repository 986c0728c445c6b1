// Cover points counted by the testbench
#include "tb_coverage.h"

#include <map>
#include <string>

#include "tb_duo_binary.h"

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {
namespace {

const char* const kStatusNames[] = {"cpl_ok",      "cpl_invalid",   "cpl_aborted",
                                    "cpl_flushed", "cpl_dma_error", "cpl_fetch_error"};

// Validation reasons 1 to 19
const char* const kInvalidNames[] = {"invalid_op",        "invalid_k_range",      "invalid_f1_even",
                                     "invalid_f2_odd",    "invalid_f_range",      "invalid_qpp_not_perm",
                                     "invalid_e_below_k", "invalid_reserved",     "invalid_filler",
                                     "invalid_ncb",       "invalid_iter",         "invalid_scale",
                                     "invalid_align",     "invalid_db_n",         "invalid_db_p_range",
                                     "invalid_arp_not_perm", "invalid_db_pattern", "invalid_db_e",
                                     "invalid_db_mode"};
constexpr unsigned kReasonCount = sizeof kInvalidNames / sizeof kInvalidNames[0];

// Duo-binary records by kind, rate, lanes and the code of the decode before
const char* const kDuoBinaryNames[] = {
    "db_decode_ok",       "db_decode_crc_fail",  "db_decode_early_stop", "db_decode_aborted",
    "db_decode_logmap",   "db_decode_maxlog",    "db_decode_one_lane",   "db_decode_all_lanes",
    "db_decode_after_lte", "lte_decode_after_db", "db_encode_ok",        "db_encode_invalid",
    "db_encode_aborted",  "db_flushed",          "db_dma_error"};
const char* const kRateNames[] = {"1_3", "2_5", "1_2", "2_3", "3_4", "4_5", "6_7"};
const char* const kRates[] = {"1/3", "2/5", "1/2", "2/3", "3/4", "4/5", "6/7"};

// DMA channels 1 to 6 of a DMA_ERROR reason
const char* const kChannelNames[] = {"llr", "harq_in", "harq_out", "output", "enc_in", "enc_out"};

constexpr unsigned kStatusInvalid = 1;
constexpr unsigned kStatusDmaError = 4;
constexpr unsigned kDecErrFlag = 128;
constexpr unsigned kCirculationRows = 6;

std::map<std::string, uint32_t> make_counters() {
  std::map<std::string, uint32_t> counters;
  for (const char* name : kStatusNames) counters[name] = 0;
  for (const char* name : kInvalidNames) counters[name] = 0;
  for (const char* channel : kChannelNames) {
    counters[std::string("dma_error_") + channel + "_slverr"] = 0;
    counters[std::string("dma_error_") + channel + "_decerr"] = 0;
  }
  for (const char* name : kDuoBinaryNames) counters[name] = 0;
  for (const char* rate : kRateNames) counters[std::string("db_decode_rate_") + rate] = 0;
  for (unsigned row = 1; row <= kCirculationRows; row++) counters["db_encode_n_mod7_" + std::to_string(row)] = 0;
  return counters;
}

std::map<std::string, uint32_t>& counters() {
  static std::map<std::string, uint32_t> table = make_counters();
  return table;
}

void hit(const std::string& name) {
  auto found = counters().find(name);
  if (found != counters().end()) found->second++;
}

}  // namespace

void cover_completion(const uint32_t record[4]) {
  unsigned status = record[0] & 0xFF;
  unsigned reason = (record[0] >> 8) & 0xFF;
  if (status < sizeof kStatusNames / sizeof kStatusNames[0]) hit(kStatusNames[status]);
  if (status == kStatusInvalid && reason >= 1 && reason <= kReasonCount) hit(kInvalidNames[reason - 1]);
  unsigned channel = reason & ~kDecErrFlag;
  if (status == kStatusDmaError && channel >= 1 && channel <= 6) {
    hit(std::string("dma_error_") + kChannelNames[channel - 1] +
        ((reason & kDecErrFlag) ? "_decerr" : "_slverr"));
  }
}

void cover_duo_binary(const mct::Job& job, const mct::DescriptorWords& words, const uint32_t record[4],
                      unsigned num_siso) {
  // The code of the last OK decode record of any queue, which is close to the order on the array
  static int last_decode_code = -1;

  unsigned status = record[0] & 0xFF;
  bool duo_binary = (words[0] >> 13) & 1;
  bool encode = (record[1] >> 24) & 1;
  bool crc_pass = (record[1] >> 20) & 1;
  bool crc_checked = (record[1] >> 21) & 1;
  bool early_stop = (record[1] >> 23) & 1;
  bool decode_ok = status == mct::kStatusOk && !encode;
  if (decode_ok) {
    int code = duo_binary ? 1 : 0;
    if (last_decode_code == 0 && code == 1) hit("db_decode_after_lte");
    if (last_decode_code == 1 && code == 0) hit("lte_decode_after_db");
    last_decode_code = code;
  }
  if (!duo_binary) return;

  if (status == mct::kStatusFlushed) hit("db_flushed");
  if (status == kStatusDmaError) hit("db_dma_error");
  if (encode) {
    if (status == mct::kStatusOk) {
      hit("db_encode_ok");
      if (job.k % 7) hit("db_encode_n_mod7_" + std::to_string(job.k % 7));
    }
    if (status == kStatusInvalid) hit("db_encode_invalid");
    if (status == mct::kStatusAborted) hit("db_encode_aborted");
    return;
  }
  if (status == mct::kStatusAborted) hit("db_decode_aborted");
  if (!decode_ok) return;

  hit("db_decode_ok");
  if (crc_checked && !crc_pass) hit("db_decode_crc_fail");
  if (early_stop) hit("db_decode_early_stop");
  hit(job.algo == mct::kAlgoMaxLog ? "db_decode_maxlog" : "db_decode_logmap");
  unsigned lanes = mct::db_lane_geometry(job.k, num_siso).p;
  if (lanes == 1) hit("db_decode_one_lane");
  if (lanes == num_siso) hit("db_decode_all_lanes");
  DuoBinaryFields fields = duo_binary_fields_of(job);
  for (unsigned index = 0; index < sizeof kRates / sizeof kRates[0]; index++) {
    DuoBinaryFields standard = fields;
    duo_binary_rate(kRates[index], standard);
    if (standard.y_pattern == fields.y_pattern && standard.y_period == fields.y_period &&
        standard.w_pattern == fields.w_pattern && standard.w_period == fields.w_period) {
      hit(std::string("db_decode_rate_") + kRateNames[index]);
    }
  }
}

void cover_register(VerilatedContext* context) {
#if VM_COVERAGE
  // The file name is given relative to the repository, like the RTL points
  for (auto& [name, count] : counters()) {
    VL_COVER_INSERT(context->coveragep(), "tb", &count, "filename", "dv/tb/tb_coverage.cpp",
                    "lineno", "1", "column", "0", "comment", name.c_str(), "page", "v_user/tb");
  }
#else
  (void)context;
#endif
}

}  // namespace tb
