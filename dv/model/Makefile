# Reference model library, self-checks and the accuracy run
BUILD_DIR ?= ../../build/model
CXX ?= g++
CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra -pthread

LIB_SOURCES := mct_codec.cpp mct_decoder_model.cpp mct_logmap.cpp mct_job.cpp mct_duobinary.cpp mct_db_logmap.cpp mct_db_decoder.cpp mct_packing.cpp
LIB_OBJECTS := $(LIB_SOURCES:%.cpp=$(BUILD_DIR)/%.o)
LIB := $(BUILD_DIR)/libmct_model.a

.PHONY: all lib test accuracy low-rows clean

all: $(BUILD_DIR)/selftest $(BUILD_DIR)/accuracy

lib: $(LIB)

$(BUILD_DIR)/%.o: %.cpp mct_model.h
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(LIB): $(LIB_OBJECTS)
	ar rcs $@ $^

$(BUILD_DIR)/selftest: selftest.cpp $(LIB)
	$(CXX) $(CXXFLAGS) $< $(LIB) -o $@

$(BUILD_DIR)/accuracy: accuracy.cpp $(LIB)
	$(CXX) $(CXXFLAGS) $< $(LIB) -o $@

$(BUILD_DIR)/low_reach: low_reach.cpp $(LIB)
	$(CXX) $(CXXFLAGS) $< $(LIB) -o $@

# The committed row table of the low column ports must match its generator
test: $(BUILD_DIR)/selftest $(BUILD_DIR)/low_reach
	@if $(BUILD_DIR)/low_reach --package | cmp -s - ../../rtl/mct_enc_low_pkg.sv; then \
	  echo "PASS low_rows_table"; \
	else \
	  echo "FAIL low_rows_table: rtl/mct_enc_low_pkg.sv differs from low_reach --package"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi
	$(BUILD_DIR)/selftest

low-rows: $(BUILD_DIR)/low_reach
	$(BUILD_DIR)/low_reach
	$(BUILD_DIR)/low_reach --package > ../../rtl/mct_enc_low_pkg.sv

accuracy: $(BUILD_DIR)/accuracy
	$(BUILD_DIR)/accuracy $(ACCURACY_ARGS)

clean:
	rm -rf $(BUILD_DIR)
