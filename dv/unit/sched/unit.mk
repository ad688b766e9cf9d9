UNIT_TESTS += test-sched

SCHED_DIR   := $(ROOT)/dv/unit/sched
SCHED_BUILD := $(BUILD)/sched
SCHED_SEED  ?= 1
SCHED_TOPS  := tb_sched_n2:dh_sched tb_sched_n8:dh_sched tb_ctx_n2:dh_ctx tb_ctx_n8:dh_ctx

.PHONY: test-sched test-sched-verilator mutant-sched

# Each top runs from a random start of the registers of the design it checks.
test-sched:
	@mkdir -p $(SCHED_BUILD)
	@set -e; cd $(SCHED_BUILD); for pair in $(SCHED_TOPS); do \
	  top=$${pair%%:*}; dut=$${pair##*:}; echo "$$top"; \
	  $(call sim_run,$(SCHED_DIR)/sched_tb.f,,$$top,$(SCHED_SEED),$$dut,) > $$top.log 2>&1 \
	    || { tail -n 20 $$top.log; echo "$$top FAILED"; exit 1; }; \
	  grep -h "PASSED" $$top.log; \
	done

# The same testbench under Verilator, for line and branch coverage.
test-sched-verilator:
	@mkdir -p $(SCHED_BUILD)/verilator
	@set -e; cd $(SCHED_BUILD); for pair in $(SCHED_TOPS); do \
	  top=$${pair%%:*}; \
	  verilator --binary --timing --assert -Wno-fatal --top-module $$top \
	    -F $(SCHED_DIR)/sched_tb.f -Mdir $(SCHED_BUILD)/verilator/$$top -o $$top > /dev/null 2>&1; \
	  ./verilator/$$top/$$top +verilator+seed+$(SCHED_SEED) +verilator+rand+reset+2 > $$top.vlog 2>&1 \
	    || { tail -n 20 $$top.vlog; echo "$$top FAILED"; exit 1; }; \
	  grep -h "PASSED" $$top.vlog; \
	done

# Planted faults in copies of the RTL must make the tests fail. The scheduler
# fault flushes a FIFO one cycle early, so the beat accepted in the cycle before
# a restart is lost instead of flushed with the rest. The context store fault
# ignores a restart in the swap cycle of the incoming channel.
SCHED_MUTANT := $(SCHED_BUILD)/mutant

# $(call sched_fault,FILE,TOP,DUT,OLD,NEW): apply one fault to a copy and run TOP
define sched_fault
	@rm -rf $(SCHED_MUTANT)/$(2) && mkdir -p $(SCHED_MUTANT)/$(2)/rtl $(SCHED_MUTANT)/$(2)/dv
	@cp -r $(ROOT)/rtl/dh_pkg.sv $(ROOT)/rtl/ram $(ROOT)/rtl/ctx $(ROOT)/rtl/sched $(SCHED_MUTANT)/$(2)/rtl/
	@cp $(SCHED_DIR)/*.sv $(SCHED_DIR)/sched_tb.f $(SCHED_MUTANT)/$(2)/dv/
	@sed -i 's#\.\./\.\./\.\./rtl/#../rtl/#' $(SCHED_MUTANT)/$(2)/dv/sched_tb.f
	@OLD='$(4)' NEW='$(5)' perl -e 'local $$/; $$_ = <>; s/\Q$$ENV{OLD}\E/$$ENV{NEW}/ or die "fault line not found\n"; print' \
	  $(ROOT)/rtl/$(1) > $(SCHED_MUTANT)/$(2)/rtl/$(1)
	@cd $(SCHED_MUTANT)/$(2) && if $(call sim_run,$(SCHED_MUTANT)/$(2)/dv/sched_tb.f,,$(2),$(SCHED_SEED),$(3),) > sim_$(2).log 2>&1; \
	  then echo "planted fault in $(1) survived $(2)"; exit 1; \
	  else echo "planted fault in $(1) caught by $(2):"; grep -m 2 -E "ERROR|FATAL" sim_$(2).log; fi
endef

mutant-sched:
	$(call sched_fault,sched/dh_sched.sv,tb_sched_n8,dh_sched,assign flush = restart_r | ~enable_r;,assign flush = i_restart | ~enable_r;)
	$(call sched_fault,ctx/dh_ctx.sv,tb_ctx_n2,dh_ctx,incoming_fresh = shadow_fresh_r || i_restart[shadow_chan_r[CH_W-1:0]];,incoming_fresh = shadow_fresh_r;)
