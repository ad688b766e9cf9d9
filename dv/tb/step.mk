# Level steps at the cross orders, and two steps down on one channel. The
# other three seeds of the cross-order run take about four minutes of CPU
# each, so they run outside CI.
TOP_TESTS += test-tb-agc-step-odd test-tb-agc-double
TOP_TESTS += test-tb-agc-step-256-2 test-tb-agc-step-256-3 test-tb-agc-step-256-6 test-tb-agc-step-256-10 test-tb-agc-step-256-15
TOP_TESTS += test-tb-agc-setpoint test-tb-agc-setpoint-slow
TOP_TESTS += test-tb-agc-step-256-1 test-tb-agc-step-256-1p5 test-tb-agc-step-256-ladder
TOP_TESTS += test-tb-agc-setpoint-32 test-tb-agc-setpoint-64 test-tb-agc-setpoint-128
TOP_TESTS += test-tb-agc-step-256-sizes test-tb-agc-step-orders
# Further seeds of the two runs above: sizes 4 and 9 and orders 4 run in CI, the
# others in OUTSIDE_CI
STEP_SIZES_SEEDS  := 2 3 4 5 6 7 8 9 10
STEP_ORDERS_SEEDS := 2 3 4
STEP_SEED_TESTS   := $(STEP_SIZES_SEEDS:%=test-tb-agc-step-256-sizes-%) $(STEP_ORDERS_SEEDS:%=test-tb-agc-step-orders-%)
STEP_SEED_CI      := test-tb-agc-step-256-sizes-4 test-tb-agc-step-256-sizes-9 test-tb-agc-step-orders-4
TOP_TESTS += $(STEP_SEED_CI)

.PHONY: test-tb-agc-step-odd test-tb-agc-step-odd-2 test-tb-agc-step-odd-3 test-tb-agc-step-odd-4 test-tb-agc-double
.PHONY: test-tb-agc-step-256-2 test-tb-agc-step-256-3 test-tb-agc-step-256-6 test-tb-agc-step-256-10 test-tb-agc-step-256-15
.PHONY: test-tb-agc-setpoint test-tb-agc-setpoint-slow
.PHONY: test-tb-agc-step-256-1 test-tb-agc-step-256-1p5 test-tb-agc-step-256-ladder
.PHONY: test-tb-agc-setpoint-32 test-tb-agc-setpoint-64 test-tb-agc-setpoint-128
.PHONY: test-tb-agc-step-256-sizes test-tb-agc-step-orders $(STEP_SEED_TESTS)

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

# TWO-CHANNEL RUNS
# $(call tb_two_run,NAME,SEED,PLUSARGS) on the two-channel build
tb_two_run = $(call tb_run_top,$(TB_DIR)/tb_two.f,dh_tb_two,$(1),$(2),$(3))

# Two locked 256-QAM channels step down by 1, 1.5, 2, 3, 6, 10 or 15 dB and
# back up, eight steps each, 3,000 to 8,000 symbols apart. STEP_SEED selects
# another transmitter seed and dwell draw (1 in CI).
STEP_SEED ?= 1
step_suffix = $(if $(filter-out 1,$(STEP_SEED)),_s$(STEP_SEED))

test-tb-agc-step-256-2 test-tb-agc-step-256-3 test-tb-agc-step-256-6 test-tb-agc-step-256-10 \
  test-tb-agc-step-256-15: \
  test-tb-agc-step-256-%: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_$*$(if $(filter-out 1,$(STEP_SEED)),_s$(STEP_SEED)),16$*,+test=agc_step_256_$*@$(STEP_SEED) +cycles=2500000 $(PATH_ARGS))

# The 2 dB steps on transmitter seed 4, a listed known failure
TOP_TESTS += test-tb-agc-step-256-2-4
.PHONY: test-tb-agc-step-256-2-4
test-tb-agc-step-256-2-4: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_2_s4,162,+test=agc_step_256_2@4 +cycles=2500000 $(PATH_ARGS))

# Fourteen writes of the AGC setpoint on two locked 256-QAM channels, 3,000
# symbols apart (+1.5, 0, -3 and 0 dB over and over) and 8,000 apart
test-tb-agc-setpoint: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_setpoint$(if $(filter-out 1,$(STEP_SEED)),_s$(STEP_SEED)),171,+test=agc_setpoint_fast@$(STEP_SEED) +cycles=2000000 $(PATH_ARGS))

test-tb-agc-setpoint-slow: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_setpoint_slow$(if $(filter-out 1,$(STEP_SEED)),_s$(STEP_SEED)),173,+test=agc_setpoint_slow@$(STEP_SEED) +cycles=3000000 $(PATH_ARGS))

test-tb-agc-step-256-1: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_1$(step_suffix),1601,+test=agc_step_256_1@$(STEP_SEED) +cycles=2500000 $(PATH_ARGS))

test-tb-agc-step-256-1p5: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_1p5$(step_suffix),1602,+test=agc_step_256_1p5@$(STEP_SEED) +cycles=2500000 $(PATH_ARGS))

# Both channels step together by 1, 1.5, 3, 6, 10, 15 and 20 dB down and
# back up, each step once both hold LOCK.TS with 13 packets since the last,
# and each judged over the 12,000 symbols after it
test-tb-agc-step-256-ladder: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_ladder$(step_suffix),181,+test=agc_step_256_ladder@$(STEP_SEED) +cycles=3400000 $(PATH_ARGS))

# Ten writes of both channels' setpoint 9,000 symbols apart, channel 0 at
# 32-, 64- or 128-QAM and channel 1 at 256-QAM
test-tb-agc-setpoint-32 test-tb-agc-setpoint-64 test-tb-agc-setpoint-128: test-tb-agc-setpoint-%: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_setpoint_$*$(step_suffix),17$*,+test=agc_setpoint_$*@$(STEP_SEED) +cycles=2000000 $(PATH_ARGS))

# Both 256-QAM channels step together by 1, 1.5, 3, 6 and 10 dB down and back
# up as in the ladder, each step judged over the 4,000 symbols after it
test-tb-agc-step-256-sizes: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_sizes$(step_suffix),183,+test=agc_step_256_sizes@$(STEP_SEED) +cycles=2000000 $(PATH_ARGS))

# The same course at 3, 6 and 10 dB on 16- and 32-QAM, then after a stop on
# 64- and 128-QAM, each step judged over 12,000 symbols
test-tb-agc-step-orders: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_orders$(step_suffix),185,+test=agc_step_orders@$(STEP_SEED) +cycles=5000000 $(PATH_ARGS))

$(STEP_SIZES_SEEDS:%=test-tb-agc-step-256-sizes-%): test-tb-agc-step-256-sizes-%: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_256_sizes_s$*,183,+test=agc_step_256_sizes@$* +cycles=2000000 $(PATH_ARGS))

$(STEP_ORDERS_SEEDS:%=test-tb-agc-step-orders-%): test-tb-agc-step-orders-%: $(TB_SRRC_SET)
	@$(call tb_two_run,agc_step_orders_s$*,185,+test=agc_step_orders@$* +cycles=5000000 $(PATH_ARGS))
