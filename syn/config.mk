# OpenROAD flow configuration for ASAP7. DESIGN_NAME picks the block (the
# top of either build or a single unit), SYN_FILES the sources.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM = asap7
export DESIGN_NAME ?= azd_d2d_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export WORK_HOME ?= $(REPO_DIR)/build/syn
export TMPDIR = /tmp

# sources
SYN_FILELIST ?= $(if $(filter azd_d2d_top,$(DESIGN_NAME)),$(REPO_DIR)/rtl/d2d.f,$(if $(filter azd_c2c_top,$(DESIGN_NAME)),$(REPO_DIR)/rtl/c2c.f))
SYN_FILES ?= $(if $(SYN_FILELIST),$(addprefix $(REPO_DIR)/,$(shell cat $(SYN_FILELIST))),$(filter-out $(REPO_DIR)/rtl/top/%,$(wildcard $(REPO_DIR)/rtl/*/*.v)))
export VERILOG_FILES = $(SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export VERILOG_DEFINES = -D AZD_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?=

# reduced sizes for layout: the deskew is laid out at the C2C width of
# 8 lanes (16 register-file macros)
ifeq ($(FLOW_VARIANT)$(DESIGN_NAME),pnrazd_deskew)
export VERILOG_TOP_PARAMS = LANES 8
endif

# Units whose logic differs between the builds are laid out again with the
# C2C parameters (make pnr PNR_UNITS=unit:c2c).
PNR_PARAMS.pnr_c2c.azd_regs = BUILD 1
PNR_PARAMS.pnr_c2c.azd_fc = BUILD 1
PNR_PARAMS.pnr_c2c.azd_link_mgr = BUILD 1 LANES 8
PNR_PARAMS.pnr_c2c.azd_lane_map_tx = LANES 8

# Units above 40,000 cells are laid out as their sub-units. The CRC24 beat
# module is used by the stamp (generator) and the parser (checker). The
# hold buffer of the commit stage is two flip-flop RAMs of 8 x 512
# bits.
PNR_PARAMS.pnr_stamp.azd_crc24_beat = CHECK 0 SIDE_W 9
PNR_PARAMS.pnr_parse.azd_crc24_beat = CHECK 1 SIDE_W 32
PNR_PARAMS.pnr_hold.azd_ram_1r1w = DEPTH 8 WIDTH 512 ADDR_W 3

ifneq ($(PNR_PARAMS.$(FLOW_VARIANT).$(DESIGN_NAME)),)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS.$(FLOW_VARIANT).$(DESIGN_NAME))
endif

# the doorbell receive buffer alone, at the depth of its instance in
# azd_msg (four register-file macros)
ifeq ($(DESIGN_NAME),azd_msg_rxbuf)
export VERILOG_TOP_PARAMS = DEPTH 512
endif

export SDC_FILE = $(SYN_DIR)/constraint.sdc

# The out-of-band transmitter must hold FC_DATA and FC_SYNC behind the
# forwarded FC_CLK at its pins. Those pins and fc_clk are placed together,
# as they are at the pads, and hold is repaired to a 20 ps margin, because
# detailed routing changes the delays of both routes.
ifeq ($(DESIGN_NAME),azd_oob_fc_tx)
export IO_CONSTRAINTS = $(SYN_DIR)/oob_fc_tx_pins.tcl
export HOLD_SLACK_MARGIN = 20
endif

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_MEMORY_MAX_BITS = 4096

# the tops keep units above SYNTH_MINIMUM_KEEP_SIZE as modules, so that each
# is mapped on its own rather than as one netlist of several hundred
# thousand cells
ifneq ($(filter azd_d2d_top azd_c2c_top,$(DESIGN_NAME)),)
export SYNTH_HIERARCHICAL = 1

# The slang front end makes a module of every instance, so each of the 16
# lanes and 234 RAM wrappers of D2D would be optimized and mapped on its own.
# Identical instances are merged back into one module before synthesis, and a
# module used more than once is kept whole, so that it is mapped once.
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/share_modules.tcl

# The speed script of ABC, ten rounds of restructuring per module, kept the
# D2D top in mapping for hours. The tops are mapped with the single-pass
# script instead. Timing figures of the tops are therefore those of that
# mapping, before placement.
export ABC_AREA = 1
endif

# ram macros used by the wrappers
SYN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 \
  fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners: optimize at the slow corner, sign off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT = 100

# units with wide buses have more pins than one layer per side holds
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
