# Ring-weighted detector outputs of single symbols
TOP_TESTS += test-tb-eq-ring

.PHONY: test-tb-eq-ring

# Symbols at 32- and 128-QAM in the innermost ring with the largest weight,
# past the modulus limit and held, against the rules for Q and for dropped
# symbols
test-tb-eq-ring:
	@mkdir -p $(TB_BUILD)/eq_ring && cd $(TB_BUILD)/eq_ring && \
	$(call sim_run,$(TB_DIR)/ring.f,,dh_tb_eq_ring,149,dh_eq_slicer,) > run.log 2>&1; \
	status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
