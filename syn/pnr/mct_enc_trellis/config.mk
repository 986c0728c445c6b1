# Encoder trellis with its QPP address unit, the same in both builds
export DESIGN_NAME = mct_enc_trellis

include $(dir $(DESIGN_CONFIG))../block.mk
