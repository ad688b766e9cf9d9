FORMAL_DIR   := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SEEDS ?= 1 2 3

# unit:task pairs of the .sby files that CI runs, longest first so that a
# parallel run ends early; cover tasks show that the proofs are not vacuous
FORMAL_RUNS := back:bmc eq:write eq:read agc:ctx sched:iso_timing derot:ctx ctx:tight back:reach \
               read:ted ctx:drain4 ctx:nodrain derot:trig read:interp read:decim read:mf seq:prove seq:cover \
               mailbox:prove mailbox:cover sched:cover

# Tasks that CI runs at once beside the mutants and tests
FORMAL_JOBS ?= 2

# REDUCED SIZES
# The scheduler and back-end proofs read the shared package with shorter slots,
# FIFOs, samples and packets. The packet store and output stage are read with
# their assertion statements cut out, because the proof front end refuses
# their sequence forms. Their logic is unchanged.
FORMAL_PKG      := $(FORMAL_BUILD)/small_pkg/dh_pkg.sv
FORMAL_BACK_RTL := $(addprefix $(FORMAL_BUILD)/back_rtl/,dh_pktbuf.sv dh_pktbuf_stream.sv dh_out.sv)

$(FORMAL_PKG): $(ROOT)/rtl/dh_pkg.sv
	@mkdir -p $(dir $@)
	@sed -e 's/\(localparam int SLOT_BEATS = \)16;/\14;/' \
	     -e 's/\(localparam int FIFO_DEPTH = \)64;/\116;/' \
	     -e 's/\(localparam int FIFO_WATERMARK = \)32;/\18;/' \
	     -e 's/\(localparam int IN_W = \)12;/\14;/' \
	     -e 's/\(localparam int PKT_BYTES = \)204;/\18;/' \
	     -e 's/\(localparam int TS_BYTES = \)188;/\14;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 6 || { echo "formal: package constants not found"; exit 1; }

# The AGC proof reads its package with a short window of 4 samples, so the
# first tracking update and an armed level-step detector come within the depth
FORMAL_AGC_PKG := $(FORMAL_BUILD)/small_agc/dh_agc_pkg.sv

$(FORMAL_AGC_PKG): $(ROOT)/rtl/agc/dh_agc_pkg.sv
	@mkdir -p $(dir $@)
	@sed -e 's/\(localparam int SHORT_WINDOW = \)64;/\14;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 1 || { echo "formal: AGC package constant not found"; exit 1; }

$(FORMAL_BUILD)/back_rtl/%.sv: $(ROOT)/rtl/pktbuf/%.sv
	@mkdir -p $(dir $@)
	@perl -0pe 's/^[ \t]*\w+[ \t]*:[ \t]*\n[ \t]*assert property\b.*?;[ \t]*\n//gms' $< > $@

$(FORMAL_BUILD)/back_rtl/%.sv: $(ROOT)/rtl/out/%.sv
	@mkdir -p $(dir $@)
	@perl -0pe 's/^[ \t]*\w+[ \t]*:[ \t]*\n[ \t]*assert property\b.*?;[ \t]*\n//gms' $< > $@

# PROOFS
# $(call formal_run,UNIT,TASK): one task of formal/UNIT/UNIT.sby, failing unless it passes.
# A reach task asserts that a point is never reached, and passes only when that
# assertion fails within the depth (sby's expected result), so the point is reached.
define formal_run
.PHONY: formal-$(1)-$(2)
formal-$(1)-$(2): $(FORMAL_PKG) $(FORMAL_BACK_RTL) $(FORMAL_AGC_PKG)
	@mkdir -p $(FORMAL_BUILD)
	@start=$$$$(date +%s); cd $(FORMAL_DIR)/$(1) && sby -f -d $(FORMAL_BUILD)/$(1)_$(2) $(1).sby $(2) > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1; \
	  rc=$$$$?; read result code seconds < $(FORMAL_BUILD)/$(1)_$(2)/status 2>/dev/null || result=ERROR; \
	  expected=PASS; [ "$(2)" = reach ] && expected=FAIL; \
	  verdict=FAILED; [ $$$$rc -eq 0 ] && [ "$$$$result" = "$$$$expected" ] && verdict=PASS; \
	  echo "formal $(1) $(2): $$$$verdict in $$$$(( $$$$(date +%s) - start )) s (sby $$$$result, expected $$$$expected)"; \
	  [ $$$$verdict = PASS ]
endef

# Bounded tasks that take longer than CI allows, run by make formal but not by
# CI (see README.rst)
FORMAL_LONG := sched:iso sched:order eq:iso derot:iso agc:iso

# A reach task that did not finish, kept as a target of its own
FORMAL_EXTRA := agc:reach

FORMAL_TARGETS := $(foreach r,$(FORMAL_RUNS),formal-$(subst :,-,$(r)))
FORMAL_LONG_TARGETS := $(foreach r,$(FORMAL_LONG),formal-$(subst :,-,$(r)))
$(foreach r,$(FORMAL_RUNS) $(FORMAL_LONG) $(FORMAL_EXTRA),$(eval $(call formal_run,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))))))

.PHONY: formal formal-ci formal-ci-tasks formal-sim

formal: $(FORMAL_TARGETS) $(FORMAL_LONG_TARGETS)

formal-ci-tasks: $(FORMAL_TARGETS)

# Every CI task, whatever fails, then the SVA testbenches and one closing
# count. The sub-make gets its own job count, so the proofs keep to
# FORMAL_JOBS cores beside the mutants and tests.
formal-ci:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); $(MAKE) -s -k -j$(FORMAL_JOBS) formal-ci-tasks > $(FORMAL_BUILD)/ci.log 2>&1; status=$$?; \
	  $(MAKE) -s formal-sim >> $(FORMAL_BUILD)/ci.log 2>&1 || status=1; \
	  cat $(FORMAL_BUILD)/ci.log; passed=$$(grep -c ': PASS in' $(FORMAL_BUILD)/ci.log); \
	  echo "formal: $$passed passed, $$(( $(words $(FORMAL_TARGETS)) - passed )) failed in $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] && [ $$passed -eq $(words $(FORMAL_TARGETS)) ]

# THE SAME PROPERTIES IN SIMULATION
# Full-size package and RAM models, registers of the named unit from a random
# start. The testbenches of two copies track channel seed mod 2.
FORMAL_SIMS := ctx:dh_ctx_sim:dh_ctx sched:dh_sched_sim:dh_sched back:dh_back_sim:dh_pktbuf \
               seq:dh_seq_sim:dh_seq mailbox:dh_mailbox_sim:dh_derot agc:dh_agc_sim:dh_agc \
               derot:dh_derot_sim:dh_derot eq:dh_eq_sim:dh_eq

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	@set -e; cd $(FORMAL_BUILD)/sim; for run in $(FORMAL_SIMS); do \
	  unit=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; dut=$${rest#*:}; \
	  for seed in $(FORMAL_SEEDS); do \
	    $(call sim_run,$(FORMAL_DIR)/$$unit/$${unit}_sim.f,,$$top,$$seed,$$dut,+chan=$$((seed % 2))) > $${top}_$$seed.log 2>&1 \
	      || { tail -n 20 $${top}_$$seed.log; echo "$$top seed $$seed FAILED"; exit 1; }; \
	    echo "seed $$seed: $$(grep -h PASSED $${top}_$$seed.log)"; \
	  done; \
	done
