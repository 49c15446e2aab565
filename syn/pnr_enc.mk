# ============================================================================
# pnr_enc.mk : layout settings of the encoder
# ============================================================================
# Read as the design configuration of the bxb_enc run in place of config.mk,
# which it includes. The same setting on the make command line gives the
# run of make pnr:
#   make pnr PNR_TOP=bxb_enc PNR_F=rtl/bxb_enc.f \
#     POST_MACRO_PLACE_TCL=$PWD/syn/pnr_macro_pins.tcl

BXB_ENC_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

include $(BXB_ENC_DIR)config.mk

# Vias kept off the register file pins
export POST_MACRO_PLACE_TCL = $(abspath $(BXB_ENC_DIR)/pnr_macro_pins.tcl)
