# OpenROAD flow configuration of asu_top on ASAP7

ASU_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export DESIGN_NAME     = asu_top
export DESIGN_NICKNAME = asu_top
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

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Object table macro and corners
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# An empty adder map skips the flow's full-adder extraction
export ADDER_MAP_FILE =

# The units keep their hierarchy, so the report gives cells and area per unit.
# The slang frontend names each module after its instance path.
ASU_UNITS := ingress tracker own alu resp csr sobj dma mon
export SYNTH_KEEP_MODULES = $(foreach unit,$(ASU_UNITS),asu_$(unit)$$asu_top.u_$(unit)) \
  asu_wait$$asu_top.u_sobj.u_wait
