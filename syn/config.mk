# OpenROAD flow configuration on ASAP7, for asu_top or one layout piece
#
# Without UNIT the flow takes the whole instance, which make synth uses. With
# UNIT it takes that unit alone at the shipped sizes, which make pnr uses,
# because the whole instance is far above the cell count that the flow lays
# out. asu_sobj carries the object table macro and the waiter pool.

ASU_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

ASU_PIECES := ingress tracker own alu resp csr sobj dma mon link

ifeq ($(UNIT),)
  ASU_DESIGN := asu_top
else ifneq ($(filter $(UNIT),$(ASU_PIECES)),)
  ASU_DESIGN := asu_$(UNIT)
else
  $(error UNIT=$(UNIT) is not one of the layout pieces: $(ASU_PIECES))
endif

export DESIGN_NAME     = $(ASU_DESIGN)
export DESIGN_NICKNAME = $(ASU_DESIGN)
export PLATFORM        = asap7

# Sources come from the shipped file list
ASU_SOURCES := $(shell sed -n 's|^\(rtl/[^ ]*\.sv\)$$|\1|p' $(ASU_ROOT)/rtl/asu_top.f)
ASU_UNKNOWN := $(shell grep -v -E '^(\+incdir\+rtl|rtl/[^ ]*\.sv|//.*|)$$' $(ASU_ROOT)/rtl/asu_top.f)

ifneq ($(ASU_UNKNOWN),)
  $(error rtl/asu_top.f has lines this config cannot read: $(ASU_UNKNOWN))
endif
ifeq ($(ASU_SOURCES),)
  $(error no sources found in rtl/asu_top.f)
endif

export VERILOG_FILES        = $(addprefix $(ASU_ROOT)/,$(ASU_SOURCES))
export VERILOG_INCLUDE_DIRS = $(ASU_ROOT)/rtl
export SDC_FILE             = $(ASU_ROOT)/syn/constraints.sdc

# Port budgets of the pieces, read by the SDC
export ASU_BUDGETS = $(ASU_ROOT)/syn/budgets.tcl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Object table macro, in asu_sobj
ifneq ($(filter $(ASU_DESIGN),asu_top asu_sobj),)
  export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
  export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
  export MACRO_PLACE_HALO = 2 2
  export GDS_ALLOW_EMPTY  = fake.*
endif

# An empty adder map skips the flow's full-adder extraction
export ADDER_MAP_FILE =

ifeq ($(ASU_DESIGN),asu_top)
  # The units keep their hierarchy, so the report gives cells and area per
  # unit. The slang frontend names each module after its instance path.
  ASU_UNITS := ingress tracker own alu resp csr sobj dma mon link
  export SYNTH_KEEP_MODULES = $(foreach unit,$(ASU_UNITS),asu_$(unit)$$asu_top.u_$(unit)) \
    asu_wait$$asu_top.u_sobj.u_wait
endif

# asu_top sets the register block's error sources to ingress, sobj, dma and the
# link's two logs
ifeq ($(ASU_DESIGN),asu_csr)
  export VERILOG_TOP_PARAMS = NumErrSources 5
endif

# Layout of a piece
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY    ?= 0.60

# The flow repairs hold and setup on its estimate of the wires after global
# routing. The extracted wires of the routed piece differ from that estimate
# by a few ps, which turned a repaired reset removal check of asu_csr into a
# hold miss of 7.7 ps. The repair therefore aims past zero slack by these
# margins, so that the routed piece still meets both checks.
# The flow repairs hold on its wire estimate after global routing. At the fast
# corner the extracted route took about 20 ps off the hold slack of the macro's
# write-data pins in asu_sobj, whose 50 ps hold time leaves little room, so that
# piece asks the repair for twice the margin.
# With ring objects the extracted route of asu_sobj also took about 17 ps off
# the setup slack of its compute stage, so that piece asks for 30 ps of setup
# margin as well.
ifeq ($(ASU_DESIGN),asu_sobj)
  export HOLD_SLACK_MARGIN ?= 40
  export SETUP_SLACK_MARGIN ?= 30
endif
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 15
