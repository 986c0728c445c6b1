// Cover points counted by the testbench
#include "tb_coverage.h"

#include <map>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {
namespace {

const char* const kStatusNames[] = {"cpl_ok",      "cpl_invalid",   "cpl_aborted",
                                    "cpl_flushed", "cpl_dma_error", "cpl_fetch_error"};

// Validation reasons 1 to 13
const char* const kInvalidNames[] = {"invalid_op",        "invalid_k_range",      "invalid_f1_even",
                                     "invalid_f2_odd",    "invalid_f_range",      "invalid_qpp_not_perm",
                                     "invalid_e_below_k", "invalid_reserved",     "invalid_filler",
                                     "invalid_ncb",       "invalid_iter",         "invalid_scale",
                                     "invalid_align"};

// DMA channels 1 to 6 of a DMA_ERROR reason
const char* const kChannelNames[] = {"llr", "harq_in", "harq_out", "output", "enc_in", "enc_out"};

constexpr unsigned kStatusInvalid = 1;
constexpr unsigned kStatusDmaError = 4;
constexpr unsigned kDecErrFlag = 128;

std::map<std::string, uint32_t> make_counters() {
  std::map<std::string, uint32_t> counters;
  for (const char* name : kStatusNames) counters[name] = 0;
  for (const char* name : kInvalidNames) counters[name] = 0;
  for (const char* channel : kChannelNames) {
    counters[std::string("dma_error_") + channel + "_slverr"] = 0;
    counters[std::string("dma_error_") + channel + "_decerr"] = 0;
  }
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
  if (status == kStatusInvalid && reason >= 1 && reason <= 13) hit(kInvalidNames[reason - 1]);
  unsigned channel = reason & ~kDecErrFlag;
  if (status == kStatusDmaError && channel >= 1 && channel <= 6) {
    hit(std::string("dma_error_") + kChannelNames[channel - 1] +
        ((reason & kDecErrFlag) ? "_decerr" : "_slverr"));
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
