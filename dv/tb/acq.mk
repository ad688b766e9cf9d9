# Top-level runs of dh_tb_sw_acq.c
TOP_TESTS += test-tb-closed-mirror test-tb-pullin test-tb-slip test-tb-los test-tb-skip

.PHONY: test-tb-closed-mirror test-tb-pullin test-tb-slip test-tb-los test-tb-skip

# BLIND ACQUISITION
# The sequencer drives every loop from the reset values of the tuning
# registers. Each run ends once every channel has locked and measured, or
# when a channel's lock time has run out.

# The target conditions mirrored: -4,000 ppm and a carrier offset of -10%
test-tb-closed-mirror: $(TB_SRRC_SET)
	@$(call tb_run,closed_mirror,52,+test=closed_mirror +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

# Eight channels over +-12% carrier and +-4,000 ppm at 16-, 64- and 256-QAM,
# 6.92 MBaud and 1.74 MBaud at D = 2
test-tb-pullin: $(TB_SRRC_SET)
	@$(call tb_run,pullin,107,+test=acq_pullin +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

# A 90-degree carrier slip on two locked 256-QAM channels
test-tb-slip: $(TB_SRRC_SET)
	@$(call tb_run,slip,109,+test=acq_slip +trace_back +cycles=4200000 $(TB_TRACE_ARGS))

# Loss of signal on channel 3 (loaded SRRC set, a retune staged), automatic
# restart and reacquisition while seven channels run on
test-tb-los: $(TB_SRRC_SET)
	@$(call tb_run,los,113,+test=acq_los +trace_back +cycles=7600000 $(TB_TRACE_ARGS))

# One decision per transmitted symbol after lock at +4,000 ppm, D of 1, 2 and 4
test-tb-skip: $(TB_SRRC_SET)
	@$(call tb_run,skip,127,+test=acq_skip +trace_back +cycles=11000000 $(TB_TRACE_ARGS))
