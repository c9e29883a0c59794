# stock OpenROAD flow on ASAP7, with SYN_TOP and SYN_FILES set by the project Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)

export VERILOG_FILES = $(shell cat $(SYN_FILES))
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl/include
export VERILOG_DEFINES = -D NRC_ASAP7_MACROS
export SDC_FILE = $(SYN_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# output buffer memory
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The acs and the register bank carry more than a thousand ports each, and the output buffer
# memory stands 88 um tall with its halo, so these dies are sized for pins or the macro rather
# than for cell area.
ifneq ($(filter nrc_viterbi_acs nrc_regbank nrc_outbuf,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION = 40
endif

export PLACE_DENSITY = 0.55
