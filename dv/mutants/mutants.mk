ifndef ROOT
ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD := $(ROOT)/build
endif

MUTANT_DIR   := $(ROOT)/dv/mutants
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_RUN   := python3 $(MUTANT_DIR)/run_mutants.py

# Units whose own tests pass. Rows of the other units stay pending until
# their test passes and the unit is added here.
MUTANT_UNITS   := rs sched ctx ram eq interp decim agc derot mf demap ctrl fsync deint pktbuf out meas common gate
MUTANT_PENDING :=
# Rows whose catching run does not pass yet; they run in make mutants-pending
MUTANT_PENDING_IDS := m58 m59 m66 m67 m83 m93
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 300

.PHONY: mutants mutants-check mutants-pending mutants-draw

mutants:
	@$(MUTANT_RUN) --units $(MUTANT_UNITS) --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --build $(MUTANT_BUILD) --pending-ids $(MUTANT_PENDING_IDS)

# Table against the sources, no simulation
mutants-check:
	@$(MUTANT_RUN) --check --units $(MUTANT_UNITS)

# Rows of units not yet in MUTANT_UNITS and the pending rows, with a one-hour limit per test
mutants-pending:
ifeq ($(strip $(MUTANT_PENDING) $(MUTANT_PENDING_IDS)),)
	@echo "no rows pending, every row runs in make mutants"
else
	@$(MUTANT_RUN) --units $(MUTANT_UNITS) $(MUTANT_PENDING) --jobs $(MUTANT_JOBS) --timeout 3600 \
	  --build $(MUTANT_BUILD) $(if $(strip $(MUTANT_PENDING)),,--ids $(MUTANT_PENDING_IDS))
endif

# Later draws only add rows, optionally from some units only
MUTANT_ADD ?= 0
MUTANT_DRAW_UNITS ?=
MUTANT_DRAW_FILES ?=
mutants-draw:
	@python3 $(MUTANT_DIR)/draw_mutants.py --active $(MUTANT_UNITS) \
	  $(if $(filter-out 0,$(MUTANT_ADD)),--add $(MUTANT_ADD)) \
	  $(if $(MUTANT_DRAW_UNITS),--units $(MUTANT_DRAW_UNITS)) \
	  $(if $(MUTANT_DRAW_FILES),--files $(MUTANT_DRAW_FILES))
