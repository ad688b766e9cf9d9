UNIT_TESTS += test-interp

INTERP_BUILD := $(BUILD)/interp
INTERP_UNIT := $(ROOT)/dv/unit/interp
INTERP_SEED ?= 7

.PHONY: test-interp test-interp-sim test-interp-loop test-interp-verilator

test-interp: test-interp-sim test-interp-loop test-interp-verilator

$(INTERP_BUILD)/vectors.txt $(INTERP_BUILD)/loop.txt &: $(INTERP_UNIT)/interp_model.py $(ROOT)/dv/scripts/farrow/farrow.py
	mkdir -p $(INTERP_BUILD)
	python3 $(INTERP_UNIT)/interp_model.py --out $(INTERP_BUILD)/vectors.txt --loop-out $(INTERP_BUILD)/loop.txt

test-interp-sim: $(INTERP_BUILD)/vectors.txt
	cd $(INTERP_BUILD) && $(call sim_run,$(INTERP_UNIT)/tb.f,,tb_interp,$(INTERP_SEED),dh_interp,+vectors=$(INTERP_BUILD)/vectors.txt) \
		> sim.log 2>&1; status=$$?; grep "tb_interp" sim.log; tail -n 3 sim.log; exit $$status

test-interp-loop: $(INTERP_BUILD)/loop.txt
	mkdir -p $(INTERP_BUILD)/loop
	cd $(INTERP_BUILD)/loop && $(call sim_run,$(INTERP_UNIT)/tb_timing.f,,tb_timing,$(INTERP_SEED),dh_interp,+loop=$(INTERP_BUILD)/loop.txt) \
		> sim.log 2>&1; status=$$?; grep "tb_timing" sim.log; tail -n 3 sim.log; exit $$status

# Both testbenches also build and run in Verilator with assertions on.
test-interp-verilator: $(INTERP_BUILD)/vectors.txt $(INTERP_BUILD)/loop.txt
	for top in tb_interp tb_timing; do \
	  mkdir -p $(INTERP_BUILD)/verilator/$$top && cd $(INTERP_BUILD)/verilator/$$top && \
	  { verilator --binary --timing --assert -Wno-fatal -j 2 --top-module $$top \
	      -F $(INTERP_UNIT)/$$( [ $$top = tb_interp ] && echo tb.f || echo tb_timing.f ) \
	      -o $$top > build.log 2>&1 || { tail -n 30 build.log; exit 1; }; } && \
	  { ./obj_dir/$$top +vectors=$(INTERP_BUILD)/vectors.txt +loop=$(INTERP_BUILD)/loop.txt \
	      +verilator+seed+$(INTERP_SEED) +verilator+rand+reset+2 > sim.log 2>&1; status=$$?; \
	    grep "^$$top" sim.log; tail -n 3 sim.log; [ $$status -eq 0 ] || exit 1; }; \
	done

# Prototype figures and the coefficient table
.PHONY: interp-study interp-table
interp-study:
	python3 $(ROOT)/dv/scripts/farrow/farrow.py study

interp-table:
	python3 $(ROOT)/dv/scripts/farrow/farrow.py table --out $(ROOT)/rtl/interp/dh_interp_coef_pkg.sv
