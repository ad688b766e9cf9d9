# Returns of locked channels on the two-channel build: a clock and carrier
# ramp, a noise burst and frame-lock falls. Each seed variable selects
# another transmitter seed, so further seeds can be run by hand.
TOP_TESTS += test-tb-drift-two test-tb-drift-two-first test-tb-burst-two test-tb-fsync-fall

.PHONY: test-tb-drift-two test-tb-drift-two-first test-tb-burst-two test-tb-fsync-fall

DRIFT_TWO_SEED   ?= 1
DRIFT_FIRST_SEED ?= 4
BURST_TWO_SEED   ?= 11
FALL_SEED        ?= 1
two_suffix = $(if $(filter-out 1,$(1)),_s$(1))

# Both 256-QAM channels ramp from -4,000 ppm and +5% at the rate of
# test-tb-drift for 30,000 symbols, from 4,000 symbols after both hold
# LOCK.TS, or in the first variant from each channel's first packet
test-tb-drift-two: $(TB_SRRC_SET)
	@$(call tb_two_run,drift_two$(call two_suffix,$(DRIFT_TWO_SEED)),191,+test=drift_two@$(DRIFT_TWO_SEED) +cycles=1500000 $(PATH_ARGS))

test-tb-drift-two-first: $(TB_SRRC_SET)
	@$(call tb_two_run,drift_two_first$(call two_suffix,$(DRIFT_FIRST_SEED)),193,+test=drift_two_first@$(DRIFT_FIRST_SEED) +cycles=1500000 $(PATH_ARGS))

# A noise burst of 500 symbols at the signal's power on a 64-QAM
# decision-feedback channel with echoes and a clean 256-QAM channel
test-tb-burst-two: $(TB_SRRC_SET)
	@$(call tb_two_run,burst_two$(call two_suffix,$(BURST_TWO_SEED)),195,+test=burst_two@$(BURST_TWO_SEED) +cycles=1300000 $(PATH_ARGS))

# Three frame-lock falls per channel from sync bytes broken before RS
# coding, each channel on its own FSYNC pair; seeds 1 to 8 take all 16 pairs
test-tb-fsync-fall: $(TB_SRRC_SET)
	@$(call tb_two_run,fsync_fall$(call two_suffix,$(FALL_SEED)),197,+test=fsync_fall@$(FALL_SEED) +cycles=2500000 $(PATH_ARGS))

# The noise burst on transmitter seed 7, a listed known failure
TOP_TESTS += test-tb-burst-two-7
.PHONY: test-tb-burst-two-7
test-tb-burst-two-7: $(TB_SRRC_SET)
	@$(call tb_two_run,burst_two_s7,195,+test=burst_two@7 +cycles=1300000 $(PATH_ARGS))
