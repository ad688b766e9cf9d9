ifndef ROOT
ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD := $(ROOT)/build
endif

MUTANT_DIR   := $(ROOT)/dv/mutants
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_RUN   := python3 $(MUTANT_DIR)/run_mutants.py

# Units whose own tests pass. Rows of the other units stay pending until
# their test passes and the unit is added here.
MUTANT_UNITS   := rs sched ctx ram eq interp decim agc derot mf demap ctrl
MUTANT_PENDING := fsync deint pktbuf out
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 300

.PHONY: mutants mutants-check mutants-pending mutants-draw

mutants:
	@$(MUTANT_RUN) --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --build $(MUTANT_BUILD)

# Table against the sources, no simulation
mutants-check:
	@$(MUTANT_RUN) --check --units $(MUTANT_UNITS)

# The end-to-end runs behind these rows take far longer than a CI landing allows
mutants-pending:
	@$(MUTANT_RUN) --units $(MUTANT_PENDING) --jobs $(MUTANT_JOBS) --timeout 3600 \
	  --build $(MUTANT_BUILD)

# Later draws only add rows, optionally from some units only
MUTANT_ADD ?= 0
MUTANT_DRAW_UNITS ?=
mutants-draw:
	@python3 $(MUTANT_DIR)/draw_mutants.py --active $(MUTANT_UNITS) \
	  $(if $(filter-out 0,$(MUTANT_ADD)),--add $(MUTANT_ADD)) \
	  $(if $(MUTANT_DRAW_UNITS),--units $(MUTANT_DRAW_UNITS))
