ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
RTL   := $(ROOT)/rtl

include $(ROOT)/tools/tools.mk

TOP          := dh_demod
SYNTH_LIST   := $(RTL)/dh_demod.f
SIM_LIST     := $(RTL)/dh_demod_sim.f
LINT_BUILDS  := 8 2

UNIT_TESTS :=
TOP_TESTS  :=
include $(wildcard $(ROOT)/dv/unit/*/unit.mk)
include $(wildcard $(ROOT)/dv/tb/tb.mk)

.PHONY: all ci lint lint-verilator lint-slang lint-format test elab synth pnr clean

all: lint test elab

# LINT
# Each shipped build is one value of NUM_CHANNELS.
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for n in $(LINT_BUILDS); do \
	  echo "verilator lint, NUM_CHANNELS=$$n"; \
	  verilator --lint-only -Wall -Wno-DECLFILENAME $(ROOT)/rtl/lint.vlt \
	    -F $(SIM_LIST) --top-module $(TOP) -GNUM_CHANNELS=$$n || exit 1; \
	done

lint-slang:
	@for n in $(LINT_BUILDS); do \
	  echo "slang, NUM_CHANNELS=$$n"; \
	  slang -q -F $(SIM_LIST) --top $(TOP) -G NUM_CHANNELS=$$n || exit 1; \
	done

lint-format:
	@files=$$(git -C $(ROOT) ls-files 'rtl/*.sv' 'dv/*.sv'); \
	verible-verilog-format --verify $$files || \
	  { echo "files differ from their Verible formatting"; exit 1; }

# TESTS
test:
	@python3 $(ROOT)/dv/scripts/run_tests.py $(UNIT_TESTS) $(TOP_TESTS)

# CI runs the three per-landing checks
ci: lint elab
	@$(MAKE) -s test

# ELABORATION CHECK
elab:
	@mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(call elab_lint,$(SYNTH_LIST),$(TOP))

clean:
	rm -rf $(BUILD)
