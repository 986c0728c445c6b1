// Cover points counted by the testbench
#pragma once

#include <cstdint>

#include "mct_model.h"

class VerilatedContext;

namespace tb {

// Status and reason code of a completion record found in memory
void cover_completion(const uint32_t record[4]);

// Duo-binary points of a record and the descriptor it answers
void cover_duo_binary(const mct::Job& job, const mct::DescriptorWords& words, const uint32_t record[4],
                      unsigned num_siso);

// Adds the counters to the coverage data of the test, so they are written with the RTL points
void cover_register(VerilatedContext* context);

}  // namespace tb
