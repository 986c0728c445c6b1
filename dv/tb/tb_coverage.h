// Cover points counted by the testbench
#pragma once

#include <cstdint>

class VerilatedContext;

namespace tb {

// Status and reason code of a completion record found in memory
void cover_completion(const uint32_t record[4]);

// Adds the counters to the coverage data of the test, so they are written with the RTL points
void cover_register(VerilatedContext* context);

}  // namespace tb
