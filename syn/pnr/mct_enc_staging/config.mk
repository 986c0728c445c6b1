# Staging RAM of the encoder and its copy into the matrices, the same in both builds
export DESIGN_NAME = mct_enc_staging

include $(dir $(DESIGN_CONFIG))../block.mk
