# Bit selection and beat packing of the encoder
export DESIGN_NAME = mct_enc_select

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# At full size the stage has about 46,000 cells and its detailed route needs
# about 15 GB. We lay it out with half the selection window (8 low column
# ports and 32 rows) from copies of mct_enc_pkg and of the row table, written
# for that window, which roughly halves the cells. The encoder still encodes
# correctly with this window, but selects at about half the rate.
MCT_ENC_PKG := $(WORK_HOME)/mct_enc_pkg_w32.sv
MCT_ENC_TABLE := $(WORK_HOME)/mct_enc_low_pkg_w32.sv
$(shell mkdir -p $(WORK_HOME) && cp $(MCT_ROOT)/syn/pnr/mct_enc_select/mct_enc_low_pkg_w32.sv $(MCT_ENC_TABLE))
$(shell sed -e 's/^\(  localparam int unsigned LowPorts = \)16;$$/\18;/' \
  -e 's/^\(  localparam int unsigned WindowRows = \)64;$$/\132;/' \
  $(MCT_ROOT)/rtl/mct_enc_pkg.sv > $(MCT_ENC_PKG))
ifneq ($(shell grep -c -e '^  localparam int unsigned LowPorts = 8;$$' \
  -e '^  localparam int unsigned WindowRows = 32;$$' $(MCT_ENC_PKG)),2)
  $(error no half window in $(MCT_ENC_PKG))
endif
export VERILOG_FILES := $(MCT_ENC_TABLE) $(MCT_ENC_PKG) \
  $(filter-out %/rtl/mct_enc_pkg.sv %/rtl/mct_enc_low_pkg.sv,$(VERILOG_FILES))

# The low column ports and the matrix read bus give more pins than the
# edge of a die at the default utilization can place
export CORE_UTILIZATION = 38

# Cells spread below the default density, because the detailed route of a
# denser placement left thousands of M2 and M3 spacing violations with no
# global congestion
export PLACE_DENSITY = 0.45
