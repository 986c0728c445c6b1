# Rate recovery buffer, three arrays of 32 byte-wide banks in macros
export DESIGN_NAME = mct_rr_buffer

include $(dir $(DESIGN_CONFIG))../block.mk
