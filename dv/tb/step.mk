# Level steps at the cross orders, and two steps down on one channel. The
# other three seeds of the cross-order run take about four minutes of CPU
# each, so they run outside CI.
TOP_TESTS += test-tb-agc-step-odd test-tb-agc-double

.PHONY: test-tb-agc-step-odd test-tb-agc-step-odd-2 test-tb-agc-step-odd-3 test-tb-agc-step-odd-4 test-tb-agc-double

# 20 dB steps on locked 32- and 128-QAM channels at 6.92 and 1.74 MBaud,
# linear and decision feedback, one step in constant modulus and one live
# setpoint write; the four runs differ in seeds and in the roles of
# channels 4 to 7
test-tb-agc-step-odd: $(TB_SRRC_SET)
	@$(call tb_run,agc_step_odd,141,+test=agc_step_odd +cycles=24000000 $(PATH_ARGS))

test-tb-agc-step-odd-2 test-tb-agc-step-odd-3 test-tb-agc-step-odd-4: test-tb-agc-step-odd-%: $(TB_SRRC_SET)
	@$(call tb_run,agc_step_odd_$*,14$*,+test=agc_step_odd_$* +cycles=24000000 $(PATH_ARGS))

# Two 20 dB steps down 2, 6, 9 and 12 ms apart on 16- and 32-QAM, against
# the loss-of-signal margin
test-tb-agc-double: $(TB_SRRC_SET)
	@$(call tb_run,agc_double,151,+test=agc_double +cycles=10500000 $(PATH_ARGS))
