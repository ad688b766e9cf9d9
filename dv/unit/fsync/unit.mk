UNIT_TESTS += test-fsync

FSYNC_DIR   := $(ROOT)/dv/unit/fsync
FSYNC_BUILD := $(BUILD)/fsync
FSYNC_SEED  ?= 7

.PHONY: test-fsync

# Clean packet streams at every bit alignment of every symbol width up to 10
# bits, on two channels in slots, each with a run of corrupted sync bytes that
# drops lock, a 0x47 at a tentative group start, and a restart while a second
# byte is held
test-fsync:
	@mkdir -p $(FSYNC_BUILD)
	cd $(FSYNC_BUILD) && $(call sim_run,$(FSYNC_DIR)/tb.f,,tb_fsync,$(FSYNC_SEED),dh_fsync,+seed=$(FSYNC_SEED)) > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
