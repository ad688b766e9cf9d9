UNIT_TESTS += test-ctrl-count test-ctrl-apb

CTRL_DIR   := $(ROOT)/dv/unit/ctrl
CTRL_BUILD := $(BUILD)/ctrl
CTRL_SEED  ?= 5

.PHONY: test-ctrl-count test-ctrl-apb

# Saturating counters, snapshots with and without CLEAR, and the saturation
# flag, with counts deposited a little below the limit
test-ctrl-count:
	@mkdir -p $(CTRL_BUILD)
	cd $(CTRL_BUILD) && $(call sim_run,$(CTRL_DIR)/tb.f,,tb_ctrl_count,$(CTRL_SEED),dh_ctrl_count,+seed=$(CTRL_SEED)) > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1

# APB transfers cut by a block reset in every phase and wait state, at eight
# and two channels, and a setup phase in the first cycle after reset
test-ctrl-apb:
	@mkdir -p $(CTRL_BUILD)/apb_8 $(CTRL_BUILD)/apb_2
	@for n in 8 2; do \
	  cd $(CTRL_BUILD)/apb_$$n && $(call sim_run,$(CTRL_DIR)/apb.f,,tb_ctrl_apb,$(CTRL_SEED),,-G NUM_CHANNELS=$$n) > run.log 2>&1; \
	  status=$$?; tail -n 5 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ] || exit 1; \
	done
