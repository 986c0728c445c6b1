# Input reads and bit stores of the encoder
export DESIGN_NAME = mct_enc_input

include $(dir $(DESIGN_CONFIG))../block.mk

export VERILOG_TOP_PARAMS = AxiDataW $(MCT_AXI_DATA_W)

# The two bit stores are KMax flops each, sized by mct_pkg rather than by a
# module parameter, and the whole stage came to 90,447 cells. We lay it out
# with a quarter of the store by reading a copy of mct_pkg with a smaller
# KMax, written into the run's own folder, so the detailed route stays near
# 8 GB.
MCT_ENC_KMAX ?= 1536
MCT_ENC_PKG := $(WORK_HOME)/mct_pkg_kmax$(MCT_ENC_KMAX).sv
$(shell mkdir -p $(WORK_HOME) && sed 's/^\(  localparam int unsigned KMax = \)6144;$$/\1$(MCT_ENC_KMAX);/' \
  $(MCT_ROOT)/rtl/mct_pkg.sv > $(MCT_ENC_PKG))
ifneq ($(shell grep -c '^  localparam int unsigned KMax = $(MCT_ENC_KMAX);$$' $(MCT_ENC_PKG)),1)
  $(error no KMax of $(MCT_ENC_KMAX) in $(MCT_ENC_PKG))
endif
export VERILOG_FILES := $(MCT_ENC_PKG) $(filter-out %/rtl/mct_pkg.sv,$(VERILOG_FILES))
