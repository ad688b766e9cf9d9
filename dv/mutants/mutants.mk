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
MUTANT_PENDING_IDS :=
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 300

.PHONY: mutants mutants-check mutants-pending mutants-draw mutants-proofs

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

# Proofs of equivalent rows that need a harness of their own, as file:task
# pairs of dv/mutants/proof. A task whose name ends in reach asserts that a
# using cycle with a nonzero value never comes, and passes only when that
# assertion fails.
MUTANT_PROOFS := eq_phase:epoch eq_phase:epoch_reach eq_phase:run eq_phase:run_reach eq_phase:mean \
                 eq_phase:mean_reach eq_phase:settle eq_phase:settle_reach

mutants-proofs:
	@mkdir -p $(MUTANT_BUILD)/proofs; status=0; \
	for run in $(MUTANT_PROOFS); do \
	  file=$${run%%:*}; task=$${run##*:}; expected=PASS; case $$task in *reach) expected=FAIL;; esac; \
	  (cd $(MUTANT_DIR)/proof && sby -f -d $(MUTANT_BUILD)/proofs/$${file}_$$task $$file.sby $$task \
	    > $(MUTANT_BUILD)/proofs/$${file}_$$task.log 2>&1); \
	  result=ERROR; read result rest < $(MUTANT_BUILD)/proofs/$${file}_$$task/status 2>/dev/null; \
	  verdict=FAILED; [ "$$result" = $$expected ] && verdict=PASS; [ $$verdict = PASS ] || status=1; \
	  echo "mutant proof $$file $$task: $$verdict (sby $$result, expected $$expected)"; \
	done; exit $$status
