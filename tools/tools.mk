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
