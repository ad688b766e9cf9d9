# Line, branch and cover-bin coverage: the top-level testbench and the unit
# benches built in Verilator with coverage counters, merged, then one report
# per RTL unit. A run that fails, crashes or leaves no coverage file fails the
# target, and so does a unit below the goal in lines or branches or a cover
# bin never hit.
COV_BUILD      := $(BUILD)/coverage
COV_VERILATOR  := verilator --binary --timing --assert --coverage-line -Wno-fatal
COV_BUILD_JOBS ?= 2
COV_TB_SOURCES := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*/*.sv $(TB_DIR)/*.sv $(TB_DIR)/*.c) $(TB_MODEL)
COV_MODEL      := $(COV_BUILD)/top/dh_tb_cov

.PHONY: coverage

# TOP-LEVEL MODEL
# The cover groups are bound into dh_tb, so the simulator's build is unchanged.
$(COV_MODEL): $(COV_TB_SOURCES)
	@mkdir -p $(COV_BUILD)/top
	cd $(COV_BUILD)/top && $(COV_VERILATOR) --coverage-user -j $(COV_BUILD_JOBS) -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	  -CFLAGS "-DDH_SW_COROUTINE -O1" -F $(TB_LIST) $(TB_DIR)/dh_tb_cover.sv $(SEQ_PROBE) $(TB_DPI) --top-module dh_tb \
	  -Mdir $(COV_BUILD)/top -o dh_tb_cov > build.log 2>&1 || { tail -n 30 build.log; exit 1; }

# TOP-LEVEL RUNS
# Seed and plusargs of each run; the names follow the simulator's targets.
# The longest runs come first, so a parallel make starts them first. Each
# run reaches a point or a bin that the others miss.
COV_TOP_RUNS := los seven capture seq closed lms modes one counters irq cadence mode trace regmap regs
cov_run_trace    := 11 +test=trace +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=150000
cov_run_mode     := 13 +test=mode_change +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=200000
cov_run_cadence  := 19 +test=cadence +trace_eq +trace_decim +trace_agc +trace_derot +trace_demap +trace_mf +cycles=300000
cov_run_regs     := 101 +test=registers +cycles=40000
cov_run_one      := 21 +test=one_channel +trace_eq +trace_demap +trace_back +trace_mf +cycles=3000000
cov_run_closed   := 51 +test=closed_loop +trace_back +cycles=3000000
cov_run_los      := 113 +test=acq_los +trace_back +cycles=7600000
cov_run_regmap   := 107 +test=regmap +cycles=100000
cov_run_counters := 113 +test=counters +trace_back +trace_demap +cycles=1600000
cov_run_capture  := 131 +test=capture +cycles=4500000
cov_run_irq      := 137 +test=irq +trace_back +cycles=2600000
cov_run_seq      := 149 +test=seq_steps +trace_back +cycles=6000000
cov_run_seven    := 157 +test=acq_mode_seven +trace_back +cycles=6000000
cov_run_modes    := 163 +test=acq_modes_start +cycles=6000000
cov_run_lms      := 129 +test=stale_lms +path_probe +path_tokens +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=3300000

COV_TOP_DATA := $(COV_TOP_RUNS:%=$(COV_BUILD)/run/%/coverage.dat)

$(COV_BUILD)/run/%/coverage.dat: $(COV_MODEL) $(TB_SRRC_SET)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && args="$(cov_run_$*)" && [ -n "$$args" ] && seed=$${args%% *} && \
	  $(COV_MODEL) $${args#* } $(TB_TRACE_ARGS) +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(@D)/run.dat > run.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q "TEST PASSED" run.log || [ ! -s run.dat ]; then \
	    tail -n 20 run.log; echo "coverage run $* failed"; exit 1; fi; \
	  mv run.dat $@; echo "coverage run $*: $$(grep -m 1 '^test ' run.log)"

# UNIT BENCHES
# $(call cov_unit_build,NAME,FILELIST,TOP,EXTRA_SOURCES): one bench built with coverage counters
cov_unit_build = mkdir -p $(COV_BUILD)/unit/$(1) && cd $(COV_BUILD)/unit/$(1) && rm -f *.dat && \
	$(COV_VERILATOR) -j $(COV_BUILD_JOBS) --top-module $(3) -F $(2) $(4) -Mdir obj -o $(3) > build.log 2>&1 || \
	{ tail -n 30 build.log; exit 1; }

# $(call cov_unit_run,NAME,TOP,RUN,PLUSARGS): one run that must pass and leave its coverage file
cov_unit_run = cd $(COV_BUILD)/unit/$(1) && rm -f $(3).dat && \
	./obj/$(2) $(4) +verilator+rand+reset+2 +verilator+coverage+file+$(COV_BUILD)/unit/$(1)/$(3).dat > $(3).log 2>&1; \
	status=$$?; if [ $$status -ne 0 ] || ! grep -q -E "PASSED|no errors" $(3).log || [ ! -s $(3).dat ]; then \
	  tail -n 20 $(3).log; echo "coverage run $(1) $(3) failed"; exit 1; fi

COV_UNITS := eq interp timing rs sched_n2 sched_n8 ctx_n2 ctx_n8 ctrl_count fsync demap
COV_UNIT_DATA := $(COV_UNITS:%=$(COV_BUILD)/unit/%/done)

$(COV_BUILD)/unit/eq/done: $(COV_TB_SOURCES) $(wildcard $(EQ_DIR)/*)
	@$(call cov_unit_build,eq,$(EQ_DIR)/tb_eq.f,tb_eq,--coverage-user $(EQ_DIR)/tb_eq_cover.sv $(EQ_C))
	@for run in $(EQ_RUNS); do \
	  $(call cov_unit_run,eq,tb_eq,cfg$$run,+verilator+seed+$$run +cfg=$$run) || exit 1; \
	done
	@touch $@

$(COV_BUILD)/unit/interp/done: $(COV_TB_SOURCES) $(wildcard $(INTERP_UNIT)/*) $(INTERP_BUILD)/vectors.txt
	@$(call cov_unit_build,interp,$(INTERP_UNIT)/tb.f,tb_interp,)
	@$(call cov_unit_run,interp,tb_interp,vectors,+verilator+seed+$(INTERP_SEED) +vectors=$(INTERP_BUILD)/vectors.txt)
	@touch $@

$(COV_BUILD)/unit/timing/done: $(COV_TB_SOURCES) $(wildcard $(INTERP_UNIT)/*) $(INTERP_BUILD)/loop.txt
	@$(call cov_unit_build,timing,$(INTERP_UNIT)/tb_timing.f,tb_timing,)
	@$(call cov_unit_run,timing,tb_timing,loop,+verilator+seed+$(INTERP_SEED) +loop=$(INTERP_BUILD)/loop.txt)
	@touch $@

$(COV_BUILD)/unit/rs/done: $(COV_TB_SOURCES) $(wildcard $(RS_DIR)/*) $(RS_BUILD)/vectors.txt
	@$(call cov_unit_build,rs,$(RS_DIR)/tb.f,tb_rs,)
	@$(call cov_unit_run,rs,tb_rs,vectors,+verilator+seed+$(RS_SEED) +vectors=$(RS_BUILD)/vectors.txt +seed=$(RS_SEED))
	@touch $@

# $(call cov_sched,NAME): one top of the scheduler and context-store bench
cov_sched = $(call cov_unit_build,$(1),$(SCHED_DIR)/sched_tb.f,tb_$(1),) && \
	$(call cov_unit_run,$(1),tb_$(1),run,+verilator+seed+$(SCHED_SEED))

$(COV_BUILD)/unit/sched_%/done: $(COV_TB_SOURCES) $(wildcard $(SCHED_DIR)/*)
	@$(call cov_sched,sched_$*)
	@touch $@

$(COV_BUILD)/unit/ctx_%/done: $(COV_TB_SOURCES) $(wildcard $(SCHED_DIR)/*)
	@$(call cov_sched,ctx_$*)
	@touch $@

$(COV_BUILD)/unit/ctrl_count/done: $(COV_TB_SOURCES) $(wildcard $(CTRL_DIR)/*)
	@$(call cov_unit_build,ctrl_count,$(CTRL_DIR)/tb.f,tb_ctrl_count,)
	@$(call cov_unit_run,ctrl_count,tb_ctrl_count,run,+verilator+seed+$(CTRL_SEED) +seed=$(CTRL_SEED))
	@touch $@

$(COV_BUILD)/unit/fsync/done: $(COV_TB_SOURCES) $(wildcard $(FSYNC_DIR)/*)
	@$(call cov_unit_build,fsync,$(FSYNC_DIR)/tb.f,tb_fsync,)
	@$(call cov_unit_run,fsync,tb_fsync,run,+verilator+seed+$(FSYNC_SEED) +seed=$(FSYNC_SEED))
	@touch $@

# The demapper bench reads the package copy with widened rails, as make test-demap does
$(COV_BUILD)/unit/demap/done: $(COV_TB_SOURCES) $(wildcard $(DEMAP_DIR)/*) $(DEMAP_PKG)
	@mkdir -p $(@D) && { echo $(DEMAP_PKG); sed 's|^|$(DEMAP_DIR)/|' $(DEMAP_DIR)/tb.f; } > $(@D)/tb.f
	@$(call cov_unit_build,demap,$(@D)/tb.f,tb_demap,)
	@$(call cov_unit_run,demap,tb_demap,run,+verilator+seed+$(DEMAP_SEED) +seed=$(DEMAP_SEED))
	@touch $@

# MERGE AND REPORT
# Percent of lines and of branches that every unit must reach
COV_GOAL := 90

# Listed misses, each as UNIT:lines|branches:FLOOR, and the unit then fails
# below its floor instead of the goal. None is listed.
COV_FLOORS :=

coverage: $(COV_TOP_DATA) $(COV_UNIT_DATA)
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_TOP_DATA) \
	  $(foreach u,$(COV_UNITS),$(wildcard $(COV_BUILD)/unit/$(u)/*.dat))
	@python3 $(ROOT)/dv/scripts/coverage_report.py --data $(COV_BUILD)/merged.dat --root $(ROOT) \
	  --goal $(COV_GOAL) $(COV_FLOORS:%=--floor %) \
	  --uncovered $(COV_BUILD)/uncovered.txt > $(COV_BUILD)/report.txt; status=$$?; \
	  cat $(COV_BUILD)/report.txt; exit $$status
