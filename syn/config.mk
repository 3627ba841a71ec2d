# OpenROAD flow configuration for IHP SG13G2
#
# The Makefile beside this file sets HM_TOP, HM_VERILOG_FILES and
# HM_DEFINES before it calls the flow.

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(HM_TOP)
export DESIGN_NICKNAME = $(HM_TOP)

export VERILOG_FILES   = $(HM_VERILOG_FILES)
export VERILOG_DEFINES = $(HM_DEFINES)
export SDC_FILE        = $(HM_SYN_DIR)/constraint.sdc

# Read the RTL with slang, which takes its packages, structs and type
# parameters. The flow maps with its own ABC step after synthesis, at the
# 96 MHz period of every unit, so the generic pass skips ABC.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 10416

# Allow the constant tables past the memory limit. The largest is the NCO's
# sine table (28 kbit as Yosys infers it, 2,048 x 14 bits), and the twiddle
# octants are 15 kbit. They become logic, and every RAM over 4,096 bits is
# already a macro behind the RAM wrapper.
export SYNTH_MEMORY_MAX_BITS = 32768

# Offer every IHP SRAM macro to the flow, because the RAM wrapper picks the
# shapes from the depth and width of each array.
HM_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
HM_SRAM_NAMES = $(basename $(notdir $(wildcard $(HM_SRAM_DIR)/lef/*.lef)))

export ADDITIONAL_LEFS      = $(foreach m,$(HM_SRAM_NAMES),$(HM_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(HM_SRAM_NAMES),$(HM_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(wildcard $(HM_SRAM_DIR)/lib/*_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(wildcard $(HM_SRAM_DIR)/lib/*_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(wildcard $(HM_SRAM_DIR)/lib/*_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS      = $(ADDITIONAL_TYP_LIBS)

# Time setup and hold at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C
# for the cells) corners, as sign-off requires
export CORNERS = slow fast

# Leave 60 % of the core for the buffers of timing repair and for routing,
# and spread the cells a little more than the platform's density of 0.65.
export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.60

# Keep cells 20 um clear of a macro, half the platform's halo. That leaves
# room for the macro straps and pin escape without wasting the area around
# the many small macros of the larger units.
export MACRO_PLACE_HALO  ?= 20 20

# Extend the platform's power grid to the supply pins of the macros
export PDN_TCL            = $(HM_SYN_DIR)/pdn.tcl

# Repair every failing endpoint, because sign-off allows no negative slack
export TNS_END_PERCENT    = 100

# Spread the sine table of hm_nco. Its two 1,024-word copies become dense
# logic of many-pin cells, which filled some 20 um squares to 80 % at a
# density of 0.60. One site of padding and a lower target density leave free
# tracks between the pins of neighbouring cells.
ifeq ($(HM_TOP),hm_nco)
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# Pack the replay store closer. Its 16 two-port macros take 4.2 mm2 against
# 0.95 mm2 of cells, and at 40 % the macro placer spread them round a 3.6 mm
# die, so the read data ran up to 2.5 mm to the bank mux. The macros leave
# about 2.6 ns of the slow-corner period after their 7.4 ns access time.
ifeq ($(HM_TOP),hm_replay)
export CORE_UTILIZATION = 55
endif

# Lay the tracks on the cell grid (0.48 um sites, 3.78 um rows). The
# platform's own track script predates the turn of the layer directions in the
# PDK, and puts Metal2 on a 0.42 um pitch that misses the cell pins.
export MAKE_TRACKS = $(HM_SYN_DIR)/make_tracks.tcl

# Global routing layers and their derating
export FASTROUTE_TCL = $(HM_SYN_DIR)/fastroute.tcl

# Repair hold to 0.2 ns and setup to 0.05 ns before detailed routing. The
# margins cover the change from global-route to extracted parasitics.
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.05

# Fill every empty site with the platform's filler and decap cells, so the
# rows are continuous for the wells and the supply rails.
export USE_FILL = 1

# Write the figures that pnr_report.py checks after the final report
export POST_FINAL_REPORT_TCL = $(HM_SYN_DIR)/pnr_signoff.tcl
