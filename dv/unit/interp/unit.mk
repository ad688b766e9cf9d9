UNIT_TESTS += test-interp

INTERP_BUILD := $(BUILD)/interp
INTERP_UNIT := $(ROOT)/dv/unit/interp
INTERP_SEED ?= 7

.PHONY: test-interp test-interp-sim test-interp-verilator

test-interp: test-interp-sim test-interp-verilator

$(INTERP_BUILD)/vectors.txt: $(INTERP_UNIT)/interp_model.py $(ROOT)/dv/scripts/farrow/farrow.py
	mkdir -p $(INTERP_BUILD)
	python3 $(INTERP_UNIT)/interp_model.py --out $@

test-interp-sim: $(INTERP_BUILD)/vectors.txt
	cd $(INTERP_BUILD) && $(call sim_run,$(INTERP_UNIT)/tb.f,,tb_interp,$(INTERP_SEED),dh_interp,+vectors=$(INTERP_BUILD)/vectors.txt) \
		> sim.log 2>&1; status=$$?; grep "tb_interp" sim.log; tail -n 3 sim.log; exit $$status

test-interp-verilator: $(INTERP_BUILD)/vectors.txt
	mkdir -p $(INTERP_BUILD)/verilator
	cd $(INTERP_BUILD)/verilator && verilator --binary --timing --assert -Wno-fatal -j 2 \
		--top-module tb_interp -F $(INTERP_UNIT)/tb.f -o tb_interp > build.log 2>&1 \
		|| { tail -n 30 build.log; exit 1; }
	cd $(INTERP_BUILD)/verilator && ./obj_dir/tb_interp +vectors=$(INTERP_BUILD)/vectors.txt \
		+verilator+seed+$(INTERP_SEED) +verilator+rand+reset+2 > sim.log 2>&1; status=$$?; \
		grep "tb_interp" sim.log; tail -n 3 sim.log; exit $$status

# Prototype figures and the coefficient table
.PHONY: interp-study interp-table
interp-study:
	python3 $(ROOT)/dv/scripts/farrow/farrow.py study

interp-table:
	python3 $(ROOT)/dv/scripts/farrow/farrow.py table --out $(ROOT)/rtl/interp/dh_interp_coef_pkg.sv
