# Commands of the simulator, synthesis, router and equivalence checker.
# Every other make file reaches them through the variables and functions below.

SIM_EXE     ?= poppy
SYNTH_EXE   ?= gatesyn
ROUTER_EXE  ?= laypnr
EQUIV_EXE   ?= eqcheck

# $(call sim_run,FILELIST,EXTRA_SOURCES,TOP,SEED,RANDOM_START_MODULE,PLUSARGS)
# Compiles and runs one test; a failed assertion or $error exits non-zero.
# Registers of RANDOM_START_MODULE start from a random two-state value drawn from SEED.
sim_run = $(SIM_EXE) sim -F $(1) $(2) --top $(3) --seed $(4) \
	$(if $(5),--two-state=random:$(4) --two-state-module $(5)) $(6)

# $(call sim_run_x,FILELIST,EXTRA_SOURCES,TOP,SEED,PLUSARGS): four-state run from X
sim_run_x = $(SIM_EXE) sim -F $(1) $(2) --top $(3) --seed $(4) $(5)

# $(call elab_lint,FILELIST,TOP): refuses latches, loops and undriven or multiply driven nets
elab_lint = $(SYNTH_EXE) lint --top $(2) --rules chip --no-latches -F $(1)

# $(call elab_macros,MODEL_FILES,MACRO_NAMES): macro models read as trusted black boxes of the elaboration check
elab_macros = $(foreach f,$(1),--ours $(f)) $(foreach m,$(2),--blackbox $(m))

# $(call synth_run,OUT_DIR,FILELIST,SDC,TOP,NUM_CHANNELS,RESET,DONT_USE_PATTERNS,LIBERTY_FILES)
# With SYNTH_AIM set (0.9 for a 10% margin) the mapping aims at that share of the clock period, so
# a positive estimated slack shows every path within that share.
# Maps the design and writes the netlist, the reports, the word-level view (words.v) and figures.txt
# into OUT_DIR. The first Liberty file sets the time unit.
SYNTH_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))synth.tcl
SYNTH_AIM ?=
synth_run = DH_SYNTH_AIM=$(SYNTH_AIM) $(SYNTH_EXE) $(SYNTH_SCRIPT) $(1) $(2) $(3) $(4) $(5) $(6) '$(7)' $(8)

# NETLISTS
# $(call sim_run_netlist,FILELIST,EXTRA_SOURCES,CELL_MODEL_FILES,TOP,SEED,PLUSARGS)
# Four-state run of a netlist from X: the cell models are read as libraries, so none of their cells
# becomes a top, and their specify blocks are off.
sim_run_netlist = $(SIM_EXE) sim -nospecify --timescale 1ns/1ps -F $(1) $(2) $(foreach f,$(3),-v $(f)) \
	--top $(4) --seed $(5) $(6)

# $(call equiv_reference,OUT_FILE,FINDINGS_FILE,FILELIST,TOP,LIBERTY_FILES)
# The RTL as a flat word-level reference for the equivalence check; the macros are library cells.
equiv_reference = $(SYNTH_EXE) ref --top $(4) $(foreach f,$(5),--lib $(f)) -o $(1) --findings $(2) -F $(3)

# $(call equiv_run,RUN_DIR,JOB_PREFIX,REFERENCE,NETLIST,HINTS,TOP,CLOCK,RESET,BUDGET_S,IGNORED_CELLS,LIBERTY_FILES)
# Proves NETLIST equal to REFERENCE after RESET (PORT=LEVEL), with the stages of its synthesis as
# HINTS ("-" for none); see equiv.sh.
EQUIV_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))equiv.sh
equiv_run = $(EQUIV_SCRIPT) $(1) $(2) $(3) $(4) $(5) $(6) $(7) $(8) $(9) '$(10)' $(11)

# $(call pnr_run,WORK_DIR,CONFIG,RESULTS_DIR,MAKE_WORDS)
# Runs the stock OpenROAD-flow-scripts with the router in place of openroad. The netlist and
# constraints in RESULTS_DIR are named up to date (-o), so the flow never synthesizes again.
FLOW_HOME ?= /opt/orfs/flow
# Two hooks of the router's own: after the floorplan the virtual clock of the port delays starts to
# follow the clock tree, and the final report gets the figures of each corner.
TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
pnr_run = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(2) WORK_HOME=$(1) \
	OPENROAD_EXE=$(shell command -v $(ROUTER_EXE)) POST_FLOORPLAN_TCL=$(TOOLS_DIR)/pnr_clock_follow.tcl \
	POST_FINAL_REPORT_TCL=$(TOOLS_DIR)/pnr_figures.tcl -o $(3)/1_2_yosys.v -o $(3)/1_2_yosys.sdc $(4)
