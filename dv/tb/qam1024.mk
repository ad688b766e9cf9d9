# 1024-QAM target runs of dh_tb_sw_qam1024.c. The design does not yet carry
# order 5, so they stay out of TOP_TESTS and LONG_TESTS and run only by name.
QAM1024_TESTS := test-tb-qam1024-closed test-tb-qam1024-closed-mirror test-tb-qam1024-pullin test-tb-qam1024-ser \
                 test-tb-qam1024-agc-step test-tb-qam1024-echo

.PHONY: $(QAM1024_TESTS) test-tb-qam1024

test-tb-qam1024: $(QAM1024_TESTS)

# MER and transport-stream lock on all eight channels at +4,000 ppm and +10%
# carrier, then mirrored
test-tb-qam1024-closed: $(TB_SRRC_SET)
	@$(call tb_run,qam1024_closed,571,+test=qam1024_closed +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

test-tb-qam1024-closed-mirror: $(TB_SRRC_SET)
	@$(call tb_run,qam1024_closed_mirror,581,+test=qam1024_closed_mirror +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

test-tb-qam1024-pullin: $(TB_SRRC_SET)
	@$(call tb_run,qam1024_pullin,591,+test=qam1024_pullin +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

# Pre-RS SER at theory +1.0, +0.5 and +0 dB, 2,000 pooled errors a point; the
# 95% interval of the distance from theory at 1e-3 must lie inside 1.0 dB
test-tb-qam1024-ser: $(TB_SRRC_SET)
	@export DH_ES_N0_1024=$$(python3 $(ROOT)/dv/scripts/qam_ser.py --order 1024 --ser 1e-3) && \
	dir=$(TB_BUILD)/qam1024_ser && mkdir -p $$dir && cd $$dir && \
	$(call sim_run,$(TB_LIST),$(TB_DPI),dh_tb,601,dh_demod,+test=qam1024_ser +cycles=160000000 $(PATH_ARGS)) > run.log 2>&1; \
	status=$$?; grep -h "QAM\|LOCK.TS\|ERROR\|TEST" run.log | tail -n 30; \
	python3 $(ROOT)/dv/scripts/ser_judge.py --log run.log --points 1024:$$DH_ES_N0_1024 --limit-db 1.0 --min-errors 2000 && \
	grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

# 20 dB steps up and down on eight locked channels, linear and decision feedback
test-tb-qam1024-agc-step: $(TB_SRRC_SET)
	@$(call tb_run,qam1024_agc_step,611,+test=qam1024_agc_step +cycles=6800000 $(PATH_ARGS))

# The in-span, long and far echo profiles, linear and decision feedback
test-tb-qam1024-echo: $(TB_SRRC_SET)
	@$(call tb_run,qam1024_echo,621,+test=qam1024_echo +cycles=5300000 $(PATH_ARGS))
