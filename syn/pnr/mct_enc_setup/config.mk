# Job setup of the encoder, the same in both builds
export DESIGN_NAME = mct_enc_setup

include $(dir $(DESIGN_CONFIG))../block.mk
