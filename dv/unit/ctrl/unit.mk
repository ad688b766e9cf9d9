UNIT_TESTS += test-ctrl-count

CTRL_DIR   := $(ROOT)/dv/unit/ctrl
CTRL_BUILD := $(BUILD)/ctrl
CTRL_SEED  ?= 5

.PHONY: test-ctrl-count

# Saturating counters, snapshots with and without CLEAR, and the saturation
# flag, with counts deposited a little below the limit
test-ctrl-count:
	@mkdir -p $(CTRL_BUILD)
	cd $(CTRL_BUILD) && $(call sim_run,$(CTRL_DIR)/tb.f,,tb_ctrl_count,$(CTRL_SEED),dh_ctrl_count,+seed=$(CTRL_SEED)) > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
