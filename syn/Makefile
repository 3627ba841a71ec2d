# Synthesis and layout in the OpenROAD flow, IHP SG13G2 at 96 MHz

SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR  := $(abspath $(SYN_DIR)/..)
RTL_DIR   := $(ROOT_DIR)/rtl
BUILD_DIR := $(ROOT_DIR)/build/syn

FLOW_HOME ?= /opt/orfs/flow
PDK_ROOT  ?= /opt/pdk
NUM_CORES ?= 3
PYTHON    ?= python3

# Build and file list of the full-size synthesis
SYNTH_BUILD    ?= large
SYNTH_FILELIST ?= $(RTL_DIR)/hm_$(SYNTH_BUILD).f

# Take a relative file list from the top of the repository, because this
# Makefile runs in syn/ whether it is called from there or from the top
override SYNTH_FILELIST := $(if $(filter /%,$(SYNTH_FILELIST)),$(SYNTH_FILELIST),$(ROOT_DIR)/$(SYNTH_FILELIST))

# Unit and build of the layout run, and the last flow stage. A unit top
# takes the build that the define of its file list selects, so
# PNR_BUILD=small or reduced lays out the unit at that size. A stage short of
# the end leaves no final reports, so the sign-off check then fails.
PNR_TOP      ?= hm_ctrl
PNR_BUILD    ?= large
PNR_FILELIST ?= $(RTL_DIR)/hm_$(PNR_BUILD).f
PNR_TARGET   ?=

ifeq ($(wildcard $(PNR_FILELIST)),)
$(error syn: no file list $(PNR_FILELIST) for PNR_BUILD=$(PNR_BUILD))
endif

# Worst paths listed per corner
PATH_COUNT ?= 10

# Keep the hierarchy of the full design above about 1,000 NAND2 gates. Flat,
# the optimization loop after technology mapping ran for over 40 minutes on
# the whole receiver without finishing.
#
# Map the full design with the flow's area script. This Yosys runs ABC on the
# kept modules one after another, and slang gives every instance a module of
# its own, so the mapping time grows with all the logic of the receiver. The
# speed script repeats its mapping five times and then buffers and sizes the
# result, which took eight times as long on a complex multiplier, and sta.tcl
# removes those buffers again before it times the netlist.
SYNTH_FLOW_ARGS ?= SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=1000 ABC_AREA=1

export FLOW_HOME PDK_ROOT NUM_CORES
export TMPDIR := /tmp

RAM_FILES := $(SYN_DIR)/ram/hm_ram_macro_pkg.sv \
             $(SYN_DIR)/ram/hm_ram_sp_macro.sv \
             $(SYN_DIR)/ram/hm_ram_tp_macro.sv

# Make every path of a file list absolute, dropping comments and defines
#   $(1) source list, $(2) output list, $(3) files put first, $(4) more sed expressions
define make_filelist
	@mkdir -p $(dir $(2))
	@echo "syn: file list $(2) from $(1)"
	@{ printf '%s\n' $(3); \
	  sed -e '/^\/\//d' -e '/^+define+/d' -e '/^[[:space:]]*$$/d' $(4) \
	      -e 's#^\([^/]\)#$(RTL_DIR)/\1#' $(1); } > $(2)
endef

# Swap the RAM wrappers for their synthesis views
SWAP_RAMS := -e 's\#^common/hm_ram_sp\.sv$$\#$(SYN_DIR)/ram/hm_ram_sp.sv\#' \
             -e 's\#^common/hm_ram_1r1w\.sv$$\#$(SYN_DIR)/ram/hm_ram_1r1w.sv\#'

# Call the flow in its own work folder
#   $(1) work folder, $(2) top module, $(3) file list, $(4) build file list, $(5) target
define run_flow
	$(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_DIR)/config.mk \
	  WORK_HOME=$(1) \
	  HM_SYN_DIR=$(SYN_DIR) \
	  HM_TOP=$(2) \
	  HM_VERILOG_FILES="$$(tr '\n' ' ' < $(3))" \
	  HM_DEFINES="$$(sed -n 's/^+define+/-D /p' $(4))" \
	  $(5)
endef

SYNTH_WORK    := $(BUILD_DIR)/synth_$(SYNTH_BUILD)
SYNTH_LIST    := $(SYNTH_WORK)/files.f
SYNTH_NETLIST := $(SYNTH_WORK)/results/ihp-sg13g2/hm_top/base/1_2_yosys.v
PNR_WORK      := $(BUILD_DIR)/pnr_$(PNR_TOP)_$(PNR_BUILD)
PNR_LIST      := $(PNR_WORK)/files.f

.PHONY: synth synth-flow synth-sta synth-breakdown synth-units ramlist ramcheck gls gls-smoke pnr pnr-report clean

# Full design through synthesis, then timing at both corners
synth: synth-flow synth-breakdown synth-sta ramlist

synth-flow:
	$(call make_filelist,$(SYNTH_FILELIST),$(SYNTH_LIST),$(RAM_FILES),$(SWAP_RAMS))
	@echo "syn: synthesizing hm_top, $(SYNTH_BUILD) build, in $(SYNTH_WORK)"
	$(call run_flow,$(SYNTH_WORK),hm_top,$(SYNTH_LIST),$(SYNTH_FILELIST),$(SYNTH_FLOW_ARGS) synth)

# Corners timed by make synth-sta, each in its own run. Two make calls with
# one corner each can time them side by side where memory allows.
STA_CORNERS ?= slow fast

synth-sta:
	@for corner in $(STA_CORNERS); do \
	  echo "syn: timing $(SYNTH_NETLIST) at the $$corner corner"; \
	  HM_TOP=hm_top HM_NETLIST=$(SYNTH_NETLIST) HM_PATH_COUNT=$(PATH_COUNT) HM_CORNERS=$$corner \
	    openroad -no_init -exit $(SYN_DIR)/sta.tcl > $(SYNTH_WORK)/sta_$$corner.log 2>&1; \
	  grep -q "^sta: done" $(SYNTH_WORK)/sta_$$corner.log \
	    || { tail -5 $(SYNTH_WORK)/sta_$$corner.log; exit 1; }; \
	  for check in max min; do \
	    grep -q "^worst slack $$check $$corner " $(SYNTH_WORK)/sta_$$corner.log \
	      || { echo "syn: no $$check slack at the $$corner corner"; exit 1; }; \
	  done; \
	  sed -n '/^sta: totals/,$$p' $(SYNTH_WORK)/sta_$$corner.log; \
	done

# Cells and area of every top-level instance, summed over the modules kept
# below it. The flow reports each kept module on its own, named after the
# path of its instance.
SYNTH_STAT := $(SYNTH_WORK)/reports/ihp-sg13g2/hm_top/base/synth_stat.txt

synth-breakdown:
	@echo "syn: cells and area per top-level instance from $(SYNTH_STAT)"
	@printf "%-12s %10s %12s\n" instance cells "area (mm2)" > $(SYNTH_WORK)/breakdown.txt
	@awk '/^=== design hierarchy ===/ { exit } \
	  /^=== / { unit = $$2; sub(/^[^$$]*\$$hm_top\./, "", unit); sub(/\..*$$/, "", unit) } \
	  / cells$$/ { cells[unit] += $$1 } \
	  /Chip area for module/ { area[unit] += $$NF } \
	  END { for (unit in cells) printf "%-12s %10d %12.3f\n", unit, cells[unit], area[unit] / 1e6 }' \
	  $(SYNTH_STAT) | sort -k2 -n -r >> $(SYNTH_WORK)/breakdown.txt
	@cat $(SYNTH_WORK)/breakdown.txt

# Every unit of the large build synthesized and timed on its own, in order
UNITS ?= hm_eq hm_track hm_fft hm_chest hm_acq hm_detect hm_fine hm_nco hm_ingress hm_ctrl \
         hm_demap hm_replay
UNITS_WORK := $(BUILD_DIR)/synth_units

# Flow settings of the unit runs, and whether each unit is timed. The default
# maps with the speed script and times every unit. For the gate-level reset
# check alone, the settings of make synth and no timing are much faster.
UNITS_FLOW_ARGS ?=
UNITS_TIMING    ?= 1

synth-units:
	$(call make_filelist,$(SYNTH_FILELIST),$(UNITS_WORK)/files.f,$(RAM_FILES),$(SWAP_RAMS))
	@failed=""; \
	for unit in $(UNITS); do \
	  echo "syn: synthesizing $$unit in $(UNITS_WORK)/$$unit"; \
	  $(call run_flow,$(UNITS_WORK)/$$unit,$$unit,$(UNITS_WORK)/files.f,$(SYNTH_FILELIST),$(UNITS_FLOW_ARGS) synth) \
	    > $(UNITS_WORK)/$$unit.log 2>&1 || { failed="$$failed $$unit"; continue; }; \
	  grep -B3 "Chip area for" $(UNITS_WORK)/$$unit/reports/ihp-sg13g2/$$unit/base/synth_stat.txt \
	    | grep -E "cells|Chip area"; \
	  [ "$(UNITS_TIMING)" = 1 ] || continue; \
	  HM_TOP=$$unit HM_PATH_COUNT=$(PATH_COUNT) \
	    HM_NETLIST=$(UNITS_WORK)/$$unit/results/ihp-sg13g2/$$unit/base/1_2_yosys.v \
	    openroad -no_init -exit $(SYN_DIR)/sta.tcl > $(UNITS_WORK)/$$unit.sta.log 2>&1 \
	    || failed="$$failed $$unit"; \
	  grep "^worst slack" $(UNITS_WORK)/$$unit.sta.log; \
	  [ "$$(grep -c '^worst slack' $(UNITS_WORK)/$$unit.sta.log)" = 4 ] || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "syn: failed:$$failed"; exit 1; fi

# Memories of the elaborated design and the macros they map to
ramlist:
	$(call make_filelist,$(SYNTH_FILELIST),$(SYNTH_LIST),$(RAM_FILES),$(SWAP_RAMS))
	$(call make_filelist,$(SYNTH_FILELIST),$(SYNTH_WORK)/rtl_files.f)
	$(PYTHON) $(SYN_DIR)/ramlist.py --filelist $(SYNTH_LIST) \
	  --rtl-filelist $(SYNTH_WORK)/rtl_files.f \
	  --defines "$$(sed -n 's/^+define+//p' $(SYNTH_FILELIST))" \
	  --work $(SYNTH_WORK) | tee $(SYNTH_WORK)/ramlist.txt

# Random check of the synthesis RAM views on the IHP functional models
SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
CHECK_DIR   := $(BUILD_DIR)/ramcheck

ramcheck:
	@echo "syn: building the RAM check in $(CHECK_DIR)"
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -DFUNCTIONAL \
	  --top-module hm_ram_check_top -Mdir $(CHECK_DIR) \
	  $(RTL_DIR)/pkg/hm_pkg.sv $(RAM_FILES) $(SYN_DIR)/ram/hm_ram_sp.sv \
	  $(SYN_DIR)/ram/hm_ram_1r1w.sv $(wildcard $(SRAM_MODELS)/RM_IHPSG13_*P_core_*.v) \
	  $(wildcard $(SRAM_MODELS)/RM_IHPSG13_*P_*x*.v) \
	  $(SYN_DIR)/ram/check/hm_ram_check.sv $(SYN_DIR)/ram/check/hm_ram_check_top.sv \
	  > $(CHECK_DIR).log 2>&1 || { tail -20 $(CHECK_DIR).log; exit 1; }
	$(CHECK_DIR)/Vhm_ram_check_top

# Netlist of one unit or of the whole design, started from X in Icarus
GLS_TOP   ?= hm_ctrl
CELL_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
ifeq ($(GLS_TOP),hm_top)
GLS_WORK    := $(BUILD_DIR)/gls_hm_top_$(SYNTH_BUILD)
GLS_NETLIST ?= $(SYNTH_NETLIST)
else
GLS_WORK    := $(BUILD_DIR)/gls_$(GLS_TOP)
GLS_NETLIST ?= $(UNITS_WORK)/$(GLS_TOP)/results/ihp-sg13g2/$(GLS_TOP)/base/1_2_yosys.v
endif

# Leave out outputs that carry a payload beside a valid. Their flops have no
# reset by design, and the valids that qualify them are checked.
GLS_DATA_PORTS_hm_acq     := pair_o
GLS_DATA_PORTS_hm_ctrl    := burst_o cut_o cut_slot_o
GLS_DATA_PORTS_hm_chest   := noise_var_o ch_rd_data_o check_burst_o
GLS_DATA_PORTS_hm_eq      := pilot_o pilot_desc_o rec_o burst_done_id_o burst_done_replay_o burst_done_slot_o burst_done_snr_o
GLS_DATA_PORTS_hm_demap   := m_tdata_o m_tuser_o m_tlast_o
GLS_DATA_PORTS_hm_detect  := cand_o
GLS_DATA_PORTS_hm_fft     := bin_o desc_o
GLS_DATA_PORTS_hm_ingress := smp_o
GLS_DATA_PORTS_hm_nco     := rot_o desc_o
GLS_DATA_PORTS_hm_track   := corr_o upd_o shift_o
GLS_DATA_PORTS_hm_top     := m_llr_tdata m_llr_tuser m_llr_tlast
GLS_DATA_PORTS ?= $(GLS_DATA_PORTS_$(GLS_TOP))

# Port patterns of the clock and the active-low resets
GLS_CLOCK_PATTERN := ^clk(_i)?$$
GLS_RESET_PATTERN := ^(rst_ni?|presetn(_i)?)$$
PORT_NAME := s/^ *\(input\|output\) \(\[[^]]*\] \)\{0,1\}\([A-Za-z0-9_]*\);/\3/

gls:
	@test -f $(GLS_NETLIST) || { echo "syn: no netlist $(GLS_NETLIST)"; exit 1; }
	@echo "syn: gate-level reset check of $(GLS_NETLIST)"
	@rm -rf $(GLS_WORK) && mkdir -p $(GLS_WORK)
	@awk '/^module $(GLS_TOP)\(/,/^endmodule/' $(GLS_NETLIST) | grep -E '^ *(input|output) ' \
	  > $(GLS_WORK)/ports.txt
	@sed -e 's/^ *input /  logic /' -e 's/^ *output /  wire /' $(GLS_WORK)/ports.txt \
	  > $(GLS_WORK)/hm_gls_ports.vh
	@grep '^ *input ' $(GLS_WORK)/ports.txt | sed '$(PORT_NAME)' | grep -v -E '$(GLS_CLOCK_PATTERN)' \
	  | sed "s/.*/    & = '0;/" > $(GLS_WORK)/hm_gls_hold.vh
	@grep '^ *input ' $(GLS_WORK)/ports.txt | sed '$(PORT_NAME)' | grep -E '$(GLS_RESET_PATTERN)' \
	  | sed "s/.*/    & = 1'b1;/" > $(GLS_WORK)/hm_gls_release.vh
	@grep '^ *output ' $(GLS_WORK)/ports.txt | sed '$(PORT_NAME)' \
	  | grep -v -x -F -e "" $(foreach port,$(GLS_DATA_PORTS),-e $(port)) \
	  | sed 's/.*/    check_port("&", ^&);/' > $(GLS_WORK)/hm_gls_check.vh
	@test -s $(GLS_WORK)/hm_gls_release.vh || { echo "syn: no reset port in $(GLS_NETLIST)"; exit 1; }
	@echo "syn: compiling with Icarus, unchecked payload outputs: $(or $(GLS_DATA_PORTS),none)"
	@clock=$$(grep '^ *input ' $(GLS_WORK)/ports.txt | sed '$(PORT_NAME)' | grep -E '$(GLS_CLOCK_PATTERN)'); \
	  iverilog -g2012 -gno-specify -DFUNCTIONAL -I $(GLS_WORK) -DHM_GLS_TOP=$(GLS_TOP) \
	    -DHM_GLS_CLOCK=$$clock -s hm_gls_reset_tb -o $(GLS_WORK)/tb.vvp \
	    $(SYN_DIR)/gls/hm_gls_reset_tb.sv $(GLS_NETLIST) $(wildcard $(SRAM_MODELS)/RM_IHPSG13_*.v) \
	    $(CELL_MODELS)/sg13g2_stdcell.v $(CELL_MODELS)/sg13g2_udp.v > $(GLS_WORK)/iverilog.log 2>&1 \
	    || { grep -v "sorry: ifnone" $(GLS_WORK)/iverilog.log | tail -20; exit 1; }
	@vvp -n $(GLS_WORK)/tb.vvp > $(GLS_WORK)/gls.log 2>&1; cat $(GLS_WORK)/gls.log
	@grep -q "^gls: PASS" $(GLS_WORK)/gls.log

# Smoke burst of the top-level tests on a netlist in Verilator, with the cell
# functions from Liberty and the IHP models of the macros. GLS_SMOKE_TOP is
# hm_top for the netlist of make synth, or a unit whose netlist from make
# synth-units then replaces its RTL in the large build.
GLS_SMOKE_TOP  ?= hm_top
GLS_SMOKE_JOBS ?= 2

# C++ optimization of the smoke build, empty for the -Os of Verilator. GCC
# is slow at -Os on the few large files of a netlist model, and
# GLS_SMOKE_OPT=-O0 builds them faster for a slower simulation. Each level
# builds in its own folder.
GLS_SMOKE_OPT  ?=
GLS_CELLS      := $(BUILD_DIR)/gls_cells/sg13g2_cells.v
ifeq ($(GLS_SMOKE_TOP),hm_top)
GLS_SMOKE_BUILD   := $(SYNTH_BUILD)
GLS_SMOKE_NETLIST ?= $(SYNTH_NETLIST)
else
GLS_SMOKE_BUILD   := large
GLS_SMOKE_NETLIST ?= $(UNITS_WORK)/$(GLS_SMOKE_TOP)/results/ihp-sg13g2/$(GLS_SMOKE_TOP)/base/1_2_yosys.v
endif
GLS_SMOKE_AREA := gls_smoke_$(GLS_SMOKE_TOP)_$(GLS_SMOKE_BUILD)$(subst -,_,$(GLS_SMOKE_OPT))
GLS_SMOKE_WORK := $(BUILD_DIR)/$(GLS_SMOKE_AREA)

$(GLS_CELLS): $(SYN_DIR)/gls/hm_gls_cells.tcl
	@mkdir -p $(dir $@)
	@echo "syn: cell models from Liberty in $@"
	HM_CELLS=$@ yosys -q -l $(dir $@)/yosys.log -c $(SYN_DIR)/gls/hm_gls_cells.tcl

gls-smoke: SHELL := /bin/bash
gls-smoke: $(GLS_CELLS)
	@test -f $(GLS_SMOKE_NETLIST) || { echo "syn: no netlist $(GLS_SMOKE_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_SMOKE_WORK)
	HM_VERILATOR_JOBS=$(GLS_SMOKE_JOBS) $(PYTHON) $(SYN_DIR)/gls/hm_gls_smoke.py \
	  --netlist $(GLS_SMOKE_NETLIST) --top $(GLS_SMOKE_TOP) --cells $(GLS_CELLS) \
	  --build $(GLS_SMOKE_BUILD) --sram-models $(SRAM_MODELS) $(if $(GLS_SMOKE_OPT),--opt=$(GLS_SMOKE_OPT)) \
	  --area syn/$(GLS_SMOKE_AREA)/sim 2>&1 | tee $(GLS_SMOKE_WORK)/smoke.log; \
	  exit $${PIPESTATUS[0]}

# One unit through the whole flow to GDS
pnr:
	$(call make_filelist,$(PNR_FILELIST),$(PNR_LIST),$(RAM_FILES),$(SWAP_RAMS))
	@echo "syn: layout of $(PNR_TOP), $(PNR_BUILD) build, in $(PNR_WORK)"
	$(call run_flow,$(PNR_WORK),$(PNR_TOP),$(PNR_LIST),$(PNR_FILELIST),$(PNR_TARGET))
	@$(PYTHON) $(SYN_DIR)/pnr_report.py --work $(PNR_WORK) --top $(PNR_TOP) > $(PNR_WORK)/signoff.txt; \
	  status=$$?; cat $(PNR_WORK)/signoff.txt; exit $$status

# Sign-off figures of a finished layout
pnr-report:
	$(PYTHON) $(SYN_DIR)/pnr_report.py --work $(PNR_WORK) --top $(PNR_TOP)

clean:
	rm -rf $(BUILD_DIR)
