# Sequencer state changes of dh_tb_sw_seq.c: one run whose eight channel
# scripts reach and judge all 17 changes of the sequencer note. The state
# probe is bound into dh_tb for this run only.
SEQ_PROBE := $(TB_DIR)/dh_tb_seq_probe.sv

TOP_TESTS += test-tb-seq-steps

.PHONY: test-tb-seq-steps

test-tb-seq-steps: $(TB_SRRC_SET)
	@mkdir -p $(TB_BUILD)/seq_steps && cd $(TB_BUILD)/seq_steps && \
	$(call sim_run,$(TB_LIST),$(TB_DPI) $(SEQ_PROBE),dh_tb,149,dh_demod,+test=seq_steps +trace_back +cycles=6000000 \
	  $(TB_TRACE_ARGS)) > run.log 2>&1; \
	status=$$?; tail -n 60 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
