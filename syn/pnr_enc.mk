# ============================================================================
# pnr_enc.mk : layout settings of the encoder
# ============================================================================
# Read as the design configuration of the bxb_enc run in place of config.mk,
# which it includes. The same setting on the make command line gives the
# run of make pnr. The encoder reference holds x at array reads past the
# last entry and at case arms that no value reaches, and its equivalence
# proof gives no answer unless these may take any value (EQUIV_X=any):
#   make pnr PNR_TOP=bxb_enc PNR_F=rtl/bxb_enc.f \
#     POST_MACRO_PLACE_TCL=$PWD/syn/pnr_macro_pins.tcl EQUIV_X=any

BXB_ENC_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

include $(BXB_ENC_DIR)config.mk

# Vias kept off the register file pins
export POST_MACRO_PLACE_TCL = $(abspath $(BXB_ENC_DIR)/pnr_macro_pins.tcl)
