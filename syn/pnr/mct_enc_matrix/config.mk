# Interleaver matrices of the encoder, the same in both builds
export DESIGN_NAME = mct_enc_matrix

include $(dir $(DESIGN_CONFIG))../block.mk

# The matrices are 3 x 193 rows of 32 flops behind a column read, a row read
# and sixteen low column ports of up to 63 rows, 83,018 cells in all, and
# only mct_pkg and mct_enc_pkg size them. We lay them out with 32 rows and the
# selection stage's half window (8 low ports of up to 31 rows), from copies of
# both packages and of the row table written for that window.
MCT_ENC_ROWS := 32
MCT_PKG := $(WORK_HOME)/mct_pkg_rows$(MCT_ENC_ROWS).sv
MCT_ENC_PKG := $(WORK_HOME)/mct_enc_pkg_w32.sv
MCT_ENC_TABLE := $(WORK_HOME)/mct_enc_low_pkg_w32.sv
$(shell mkdir -p $(WORK_HOME) && cp $(MCT_ROOT)/syn/pnr/mct_enc_select/mct_enc_low_pkg_w32.sv $(MCT_ENC_TABLE))
$(shell sed 's/^\(  localparam int unsigned RowsMax = \)193;$$/\1$(MCT_ENC_ROWS);/' \
  $(MCT_ROOT)/rtl/mct_pkg.sv > $(MCT_PKG))
$(shell sed -e 's/^\(  localparam int unsigned LowPorts = \)16;$$/\18;/' \
  -e 's/^\(  localparam int unsigned WindowRows = \)64;$$/\132;/' \
  $(MCT_ROOT)/rtl/mct_enc_pkg.sv > $(MCT_ENC_PKG))
ifneq ($(shell grep -c '^  localparam int unsigned RowsMax = $(MCT_ENC_ROWS);$$' $(MCT_PKG)),1)
  $(error no RowsMax of $(MCT_ENC_ROWS) in $(MCT_PKG))
endif
ifneq ($(shell grep -c -e '^  localparam int unsigned LowPorts = 8;$$' \
  -e '^  localparam int unsigned WindowRows = 32;$$' $(MCT_ENC_PKG)),2)
  $(error no half window in $(MCT_ENC_PKG))
endif
export VERILOG_FILES := $(MCT_PKG) $(MCT_ENC_TABLE) \
  $(MCT_ENC_PKG) $(filter-out %/rtl/mct_pkg.sv %/rtl/mct_enc_pkg.sv %/rtl/mct_enc_low_pkg.sv,$(VERILOG_FILES))
