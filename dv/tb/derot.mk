# Derotator bench against a model of its NCO, offload step and lock posts
TOP_TESTS += test-tb-derot-nco

.PHONY: test-tb-derot-nco

# Two channels on the tracking gear with offload posts, empty beats and
# flagged tokens, every output bit-exact, and every lock post at its slot
# end once 4,096 outputs were taken
test-tb-derot-nco:
	@mkdir -p $(TB_BUILD)/derot_nco && cd $(TB_BUILD)/derot_nco && \
	$(call sim_run,$(TB_DIR)/derot.f,,dh_tb_derot,137,dh_derot,+seed=137) > run.log 2>&1; \
	status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
