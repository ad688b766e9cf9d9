FORMAL_DIR   := $(ROOT)/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SEEDS ?= 1 2 3

# unit:task pairs of the .sby files; cover tasks show that the proofs are not vacuous
FORMAL_RUNS := ctx:drain4 ctx:nodrain ctx:tight sched:order sched:iso sched:iso_timing sched:cover back:bmc back:cover derot:trig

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

$(FORMAL_BUILD)/back_rtl/%.sv: $(ROOT)/rtl/pktbuf/%.sv
	@mkdir -p $(dir $@)
	@perl -0pe 's/^[ \t]*\w+[ \t]*:[ \t]*\n[ \t]*assert property\b.*?;[ \t]*\n//gms' $< > $@

$(FORMAL_BUILD)/back_rtl/%.sv: $(ROOT)/rtl/out/%.sv
	@mkdir -p $(dir $@)
	@perl -0pe 's/^[ \t]*\w+[ \t]*:[ \t]*\n[ \t]*assert property\b.*?;[ \t]*\n//gms' $< > $@

# PROOFS
# $(call formal_run,UNIT,TASK): one task of formal/UNIT/UNIT.sby, failing unless it passes
define formal_run
.PHONY: formal-$(1)-$(2)
formal-$(1)-$(2): $(FORMAL_PKG) $(FORMAL_BACK_RTL)
	@cd $(FORMAL_DIR)/$(1) && sby -f -d $(FORMAL_BUILD)/$(1)_$(2) $(1).sby $(2) > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1; \
	  rc=$$$$?; read result code seconds < $(FORMAL_BUILD)/$(1)_$(2)/status 2>/dev/null || result=ERROR; \
	  echo "formal $(1) $(2): $$$$result in $$$${seconds:-?} s"; \
	  [ $$$$rc -eq 0 ] && [ "$$$$result" = PASS ]
endef

FORMAL_TARGETS := $(foreach r,$(FORMAL_RUNS),formal-$(subst :,-,$(r)))
$(foreach r,$(FORMAL_RUNS),$(eval $(call formal_run,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))))))

.PHONY: formal formal-sim

formal: $(FORMAL_TARGETS)

# THE SAME PROPERTIES IN SIMULATION
# Full-size package and RAM models, registers of the named unit from a random start
FORMAL_SIMS := ctx:dh_ctx_sim:dh_ctx sched:dh_sched_sim:dh_sched back:dh_back_sim:dh_pktbuf

formal-sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	@set -e; cd $(FORMAL_BUILD)/sim; for run in $(FORMAL_SIMS); do \
	  unit=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; dut=$${rest#*:}; \
	  for seed in $(FORMAL_SEEDS); do \
	    $(call sim_run,$(FORMAL_DIR)/$$unit/$${unit}_sim.f,,$$top,$$seed,$$dut,) > $${top}_$$seed.log 2>&1 \
	      || { tail -n 20 $${top}_$$seed.log; echo "$$top seed $$seed FAILED"; exit 1; }; \
	    echo "seed $$seed: $$(grep -h PASSED $${top}_$$seed.log)"; \
	  done; \
	done
