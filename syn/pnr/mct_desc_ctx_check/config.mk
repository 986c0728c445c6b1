# Descriptor validation of the context unit
export DESIGN_NAME = mct_desc_ctx_check

include $(dir $(DESIGN_CONFIG))../block.mk
