# Top-level runs of dh_tb_sw_path.c
TOP_TESTS += test-tb-stale-sample test-tb-stale-post test-tb-stale-lock test-tb-stale-lms test-tb-neighbour
TOP_TESTS += test-tb-agc-step test-tb-agc-step-2 test-tb-agc-step-3 test-tb-agc-step-4 test-tb-echo test-tb-echo-orders
TOP_TESTS += test-tb-ser-closed-64 test-tb-ser-closed-256 test-tb-ser-edge-64 test-tb-ser-edge-256
TOP_TESTS += test-tb-drift test-tb-mode-load test-tb-ratio-ends

.PHONY: test-tb-stale-sample test-tb-stale-post test-tb-stale-lock test-tb-stale-lms test-tb-neighbour
.PHONY: test-tb-agc-step test-tb-agc-step-2 test-tb-agc-step-3 test-tb-agc-step-4 test-tb-echo test-tb-echo-orders
.PHONY: test-tb-ser-closed test-tb-ser-edge
.PHONY: test-tb-ser-closed-64 test-tb-ser-closed-256 test-tb-ser-edge-64 test-tb-ser-edge-256
.PHONY: test-tb-drift test-tb-mode-load test-tb-mode-load-long test-tb-ratio-ends

# STALE SAMPLES AND LOOP POSTS
# 128 software restarts of channel 2, each a beat later in the frame than
# the last, compared point by point with channel 6 cold-started on the same
# transmitter
test-tb-stale-sample: $(TB_SRRC_SET)
	@$(call tb_run,stale_sample,107,+test=stale_sample +path_probe +path_tokens +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=3300000 $(TB_TRACE_ARGS))

# The same with the timing and carrier loops of both channels closed
test-tb-stale-post: $(TB_SRRC_SET)
	@$(call tb_run,stale_post,109,+test=stale_post +path_probe +path_tokens +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=3300000 $(TB_TRACE_ARGS))

# The same with the sequencer driving every channel, so lock posts of the
# old epoch are in flight as well; no equalizer trace, since the sequencer
# moves the equalizer out of its held mode
test-tb-stale-lock: $(TB_SRRC_SET)
	@$(call tb_run,stale_lock,125,+test=stale_lock +path_probe +path_tokens +trace_decim +trace_agc +trace_demap +trace_back +trace_mf +cycles=3300000 $(TB_TRACE_ARGS))

# The same with both channels in LMS with decision feedback and the loops
# closed; no equalizer trace, since the taps adapt
test-tb-stale-lms: $(TB_SRRC_SET)
	@$(call tb_run,stale_lms,129,+test=stale_lms +path_probe +path_tokens +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=3300000 $(TB_TRACE_ARGS))

# Channels 2 and 6 on the same samples with the carrier frequency loop
# closed, beside a channel on another plan
test-tb-neighbour: $(TB_SRRC_SET)
	@$(call tb_run,neighbour,127,+test=neighbour +path_probe +path_tokens +trace_decim +trace_agc +trace_interp +trace_derot +trace_mf +cycles=60000 $(TB_TRACE_ARGS))

# SEQUENCER RUNS
# The channels are left to the acquisition sequencer from their start, and
# every packet is checked against the model's decoder on the design's bytes.
PATH_ARGS := +path_probe +trace_decim +trace_agc +trace_demap +trace_back $(TB_TRACE_ARGS)

# 20 dB steps up and down on locked 16- and 256-QAM channels, linear and
# decision feedback
test-tb-agc-step: $(TB_SRRC_SET)
	@$(call tb_run,agc_step,111,+test=agc_step +cycles=6800000 $(PATH_ARGS))

# The same on other transmitter seeds
test-tb-agc-step-2: $(TB_SRRC_SET)
	@$(call tb_run,agc_step_2,131,+test=agc_step_2 +cycles=6800000 $(PATH_ARGS))

test-tb-agc-step-3: $(TB_SRRC_SET)
	@$(call tb_run,agc_step_3,133,+test=agc_step_3 +cycles=6800000 $(PATH_ARGS))

test-tb-agc-step-4: $(TB_SRRC_SET)
	@$(call tb_run,agc_step_4,139,+test=agc_step_4 +cycles=6800000 $(PATH_ARGS))

# Echo profiles within the forward taps' reach, and one beyond it that only
# the feedback taps reach, linear and decision feedback from blind start;
# then a noise burst forces two feedback channels back to constant modulus
test-tb-echo: $(TB_SRRC_SET)
	@$(call tb_run,echo,113,+test=echo +cycles=5300000 $(PATH_ARGS))

# The in-span and the far profile on 64- and 32-QAM, linear and decision
# feedback, with a noise burst on one decision-feedback channel of each order
test-tb-echo-orders: $(TB_SRRC_SET)
	@$(call tb_run,echo_orders,114,+test=echo_orders +cycles=5300000 $(PATH_ARGS))

# Pre-RS SER of one order on eight channels, loops closed from reset, at
# three Es/N0 points around the theoretical one for 1e-3 (from SciPy). The
# edge runs sit near the bottom of the D = 2 band with the channelizer's
# slot filter and content beside the channel. Each pair runs as two jobs.
SER_ES_N0 = es64=$$(python3 $(ROOT)/dv/scripts/qam_ser.py --order 64 --ser 1e-3) && \
	es256=$$(python3 $(ROOT)/dv/scripts/qam_ser.py --order 256 --ser 1e-3)

test-tb-ser-closed: test-tb-ser-closed-64 test-tb-ser-closed-256
test-tb-ser-edge: test-tb-ser-edge-64 test-tb-ser-edge-256

test-tb-ser-closed-64 test-tb-ser-closed-256: test-tb-ser-closed-%: $(TB_SRRC_SET)
	@$(SER_ES_N0) && $(call tb_run,ser_closed_$*,115,+test=ser_closed_$* +cycles=16500000 +es_n0_64=$$es64 +es_n0_256=$$es256 $(PATH_ARGS))

test-tb-ser-edge-64 test-tb-ser-edge-256: test-tb-ser-edge-%: $(TB_SRRC_SET)
	@$(SER_ES_N0) && $(call tb_run,ser_edge_$*,117,+test=ser_edge_$* +cycles=62000000 +es_n0_64=$$es64 +es_n0_256=$$es256 $(PATH_ARGS))

# The closed-loop SER runs with 1,000 errors per point at 64-QAM and 2,000 at
# 256-QAM, on transmitter seeds 1 and 2, outside CI. Each seed is judged on its own: the 95% interval of the
# distance from theory at 1e-3 must lie inside 0.5 dB. The two seeds of an
# order run as two jobs.
SER_RELEASE_RUNS := 64-1 64-2 256-1 256-2

.PHONY: test-tb-ser-release test-tb-ser-release-64 test-tb-ser-release-256 $(SER_RELEASE_RUNS:%=test-tb-ser-release-%)

test-tb-ser-release: test-tb-ser-release-64 test-tb-ser-release-256

test-tb-ser-release-64 test-tb-ser-release-256: test-tb-ser-release-%: $(TB_SRRC_SET)
	@$(MAKE) -s -j2 --no-print-directory test-tb-ser-release-$*-1 test-tb-ser-release-$*-2

$(SER_RELEASE_RUNS:%=test-tb-ser-release-%): test-tb-ser-release-%: $(TB_SRRC_SET)
	@order=$(word 1,$(subst -, ,$*)); seed=$(word 2,$(subst -, ,$*)); \
	$(SER_ES_N0) && dir=$(TB_BUILD)/ser_release_$* && mkdir -p $$dir && cd $$dir && \
	$(call sim_run,$(TB_LIST),$(TB_DPI),dh_tb,$${seed}15,dh_demod,+test=ser_release_$$order@$$seed +cycles=80000000 \
	  +es_n0_64=$$es64 +es_n0_256=$$es256 $(PATH_ARGS)) > run.log 2>&1; \
	status=$$?; grep -h "QAM\|LOCK.TS\|ERROR\|TEST" run.log | tail -n 30; \
	theory=$$( [ $$order = 64 ] && echo $$es64 || echo $$es256 ); \
	python3 $(ROOT)/dv/scripts/ser_judge.py --log run.log --points $$order:$$theory --min-errors $$( [ $$order = 64 ] && echo 1000 || echo 2000 ) && \
	grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

# Clock ramp from -4,000 to +4,000 ppm and carrier from +5% to -5% while locked.
# DRIFT_SEED selects other transmitter seeds (1 in CI).
DRIFT_SEED ?= 1
test-tb-drift: $(TB_SRRC_SET)
	@$(call tb_run,drift$(if $(filter-out 1,$(DRIFT_SEED)),_s$(DRIFT_SEED)),119,+test=drift@$(DRIFT_SEED) +cycles=7800000 $(PATH_ARGS))

# Six mode changes on channel 3 while seven channels carry 256-QAM at the
# target conditions, beside a control run without them. The seven must decide
# exactly as in the control run, and their window MER must agree with it.
# $(call mode_load_run,DIR,TEST,CYCLES)
mode_load_run = mkdir -p $(TB_BUILD)/$(1) && cd $(TB_BUILD)/$(1) && \
	$(call sim_run,$(TB_LIST),$(TB_DPI),dh_tb,121,dh_demod,+test=$(2) +cycles=$(3) $(PATH_ARGS)) > run.log 2>&1

# $(call mode_load_pair,SUFFIX,CYCLES,COMPARE_OPTIONS): both runs at once, then the comparison
mode_load_pair = ( $(call mode_load_run,mode_load_control$(1),mode_load_control$(1),$(2)) ) & \
	( $(call mode_load_run,mode_load$(1),mode_load$(1),$(2)) ); wait; \
	cd $(TB_BUILD) && grep -h "LOCK.TS\|MER moved\|mode [0-9] \|stop [-+]\|SW ERROR\|ERROR\|TEST" \
	  mode_load$(1)/run.log | head -n 80; \
	echo "control run:"; grep -h "LOCK.TS\|MER moved\|SW ERROR\|TEST" mode_load_control$(1)/run.log; \
	python3 $(ROOT)/dv/scripts/mode_load_compare.py --control mode_load_control$(1)/run.log \
	  --run mode_load$(1)/run.log $(3) && \
	grep -q "TEST PASSED" mode_load_control$(1)/run.log && grep -q "TEST PASSED" mode_load$(1)/run.log

test-tb-mode-load: $(TB_SRRC_SET)
	@$(call mode_load_pair,,9600000,)

# Windows of 200,000 symbols from 600,000 symbols after the last lock, long
# enough that the control run moves by at most 0.05 dB, so the 0.2 dB rule is
# also judged within the run (outside CI, about 10 minutes)
test-tb-mode-load-long: $(TB_SRRC_SET)
	@$(call mode_load_pair,_long,62500000,--control-move 0.05)

# 1.74 MBaud at D = 4 and 6.92 MBaud at D = 1 at the target conditions
test-tb-ratio-ends: $(TB_SRRC_SET)
	@$(call tb_run,ratio_ends,123,+test=ratio_ends +cycles=12500000 $(PATH_ARGS))

# RESTART WITHIN A SLOT
# Channel 2 is restarted at 77 phases across the frame, beside a control run
# without restarts. The restart probe checks every stage with a context, and
# the other seven channels' values at every probe point and their packets
# must equal the control run's, in order per channel and point. Outside CI,
# about 4 minutes with both runs at once, because the slowest channels need
# about 1.7 million cycles for their packets.
.PHONY: test-tb-restart-slot

# $(call restart_slot_run,TEST,PLUSARGS)
restart_slot_run = mkdir -p $(TB_BUILD)/$(1) && cd $(TB_BUILD)/$(1) && \
	$(call sim_run,$(TB_LIST),$(TB_DPI),dh_tb,151,dh_demod,+test=$(1) $(2) +path_probe +path_tokens \
	  +packet_dump=packets.txt +cycles=1800000 $(TB_TRACE_ARGS)) > run.log 2>&1 && grep -q "TEST PASSED" run.log

test-tb-restart-slot: $(TB_SRRC_SET)
	@( $(call restart_slot_run,restart_slot_control,) ) & control=$$!; \
	( $(call restart_slot_run,restart_slot,+restart_probe=2) ); status=$$?; \
	wait $$control || { echo "control run failed"; status=1; }; \
	cd $(TB_BUILD) && grep -h "restart probe\|SW ERROR\|ERROR\|TEST" restart_slot/run.log | head -n 40; \
	grep -h "SW ERROR\|ERROR\|TEST" restart_slot_control/run.log | head -n 10; \
	python3 $(ROOT)/dv/scripts/restart_slot_compare.py --control restart_slot_control --run restart_slot \
	  --subject 2 || status=1; \
	exit $$status

# Further transmitter seeds of the echo runs, since each burst return is one
# acquisition per seed (outside CI)
ECHO_SEEDS := 2 3 4
ECHO_SEED_TESTS := $(ECHO_SEEDS:%=test-tb-echo-seed-%) $(ECHO_SEEDS:%=test-tb-echo-orders-seed-%)

.PHONY: $(ECHO_SEED_TESTS)

$(ECHO_SEEDS:%=test-tb-echo-seed-%): test-tb-echo-seed-%: $(TB_SRRC_SET)
	@$(call tb_run,echo_seed_$*,$*13,+test=echo@$* +cycles=5300000 $(PATH_ARGS))

$(ECHO_SEEDS:%=test-tb-echo-orders-seed-%): test-tb-echo-orders-seed-%: $(TB_SRRC_SET)
	@$(call tb_run,echo_orders_seed_$*,$*14,+test=echo_orders@$* +cycles=5300000 $(PATH_ARGS))
