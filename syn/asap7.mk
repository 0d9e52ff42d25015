# ASAP7 files shared by synthesis and layout

ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

ASAP7_WC_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Macro shapes that rtl/tdr_ram_sp.sv can tile
ASAP7_MACROS := \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_2048x39
ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_MACRO_LEFS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Logic models of the cells, for gate-level simulation (the library has no
# other corner of them)
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
