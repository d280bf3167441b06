# ASAP7 platform files for synthesis at the slow corner

FLOW_HOME ?= /opt/orfs/flow
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_PLATFORM)/lib/NLDM
ASAP7_LEF_DIR := $(ASAP7_PLATFORM)/lef

# Standard cells, RVT, slow corner (SS, 0.63 V, 100 C)
ASAP7_WC_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_LEFS := $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
  $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef

# Cells the platform keeps out of its own flow
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros that the wrappers tile. Their Liberty files come last, because the
# first library sets the time unit and the macros' files are in nanoseconds.
ASAP7_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeram7_256x32
ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_MACRO_LEFS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LEF_DIR)/$(macro).lef)

# Table sizes for the layout of the full design, which is far over 40,000 cells at
# full size. They are the smallest at which the top-level harness still configures
# its 64 slots and symbols 100 to 163, so the gate-level test runs on the same
# netlist. Tables over 4,096 bits keep their macros.
PNR_PARAMS := SLOT_DEPTH=64 SYMBOL_DEPTH=256 HANDLE_DEPTH=64
