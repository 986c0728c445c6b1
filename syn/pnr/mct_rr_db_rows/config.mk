# Duo-binary rows of the rate recovery deinterleave, the same in both builds
export DESIGN_NAME = mct_rr_db_rows

include $(dir $(DESIGN_CONFIG))../block.mk
