# Phase loop gear at its thresholds
TOP_TESTS += test-tb-eq-gear

.PHONY: test-tb-eq-gear

# The lock figure placed exactly on the enter and exit thresholds and one
# below and above them, from either gear
test-tb-eq-gear:
	@mkdir -p $(TB_BUILD)/eq_gear && cd $(TB_BUILD)/eq_gear && \
	$(call sim_run,$(TB_DIR)/gear.f,,dh_tb_eq_gear,139,dh_eq_phase,) > run.log 2>&1; \
	status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
