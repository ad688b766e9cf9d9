# Top-level runs of dh_tb_sw_acq.c
ACQ_SEEDS      := 2 3 4 5 6 7 8
ACQ_CLOSED     := $(ACQ_SEEDS:%=test-tb-closed-%) test-tb-closed-mirror $(ACQ_SEEDS:%=test-tb-closed-mirror-%)
ACQ_PULLIN     := test-tb-pullin test-tb-pullin-2 test-tb-pullin-3 test-tb-pullin-4 test-tb-pullin-odd test-tb-pullin-odd-2 \
                  test-tb-pullin-odd-3 test-tb-pullin-odd-4
ACQ_LOCKDET    := test-tb-lockdet test-tb-lockdet-011 test-tb-lockdet-128 test-tb-lockdet-032 test-tb-lockdet-mixed \
                  test-tb-lockdet-mixed-two test-tb-lockdet-mixed-256
ACQ_TESTS      := $(ACQ_CLOSED) $(ACQ_PULLIN) $(ACQ_LOCKDET) test-tb-slip test-tb-los test-tb-los-noise test-tb-skip \
                  test-tb-acq-limit

# Further seeds of test-tb-lockdet-mixed-256: 2, 3, 5 and 6 run in CI,
# the other in OUTSIDE_CI
MIXED_256_SEEDS := 2 3 4 5 6
MIXED_256_TESTS := $(MIXED_256_SEEDS:%=test-tb-lockdet-mixed-256-%)
MIXED_256_CI    := test-tb-lockdet-mixed-256-2 test-tb-lockdet-mixed-256-3 test-tb-lockdet-mixed-256-5 \
                   test-tb-lockdet-mixed-256-6

TOP_TESTS += $(ACQ_TESTS) $(MIXED_256_CI)

.PHONY: $(ACQ_TESTS) $(MIXED_256_TESTS) acq-table

# BLIND ACQUISITION
# The sequencer drives every loop from the reset values of the tuning
# registers. Each run ends once every channel has locked and measured, or
# when a channel's lock time has run out. A test name ending in @N runs seed
# N, with its own data, start phases and channel start times.

# The target conditions at seeds 2 to 8 (seed 1 is test-tb-closed), and
# mirrored: -4,000 ppm and a carrier offset of -10%
$(ACQ_SEEDS:%=test-tb-closed-%): test-tb-closed-%: $(TB_SRRC_SET)
	@$(call tb_run,closed_$*,$*51,+test=closed_loop@$* +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

test-tb-closed-mirror: $(TB_SRRC_SET)
	@$(call tb_run,closed_mirror,52,+test=closed_mirror +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

$(ACQ_SEEDS:%=test-tb-closed-mirror-%): test-tb-closed-mirror-%: $(TB_SRRC_SET)
	@$(call tb_run,closed_mirror_$*,$*52,+test=closed_mirror@$* +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

# Eight channels over +-12% carrier and +-4,000 ppm at 6.92 MBaud and 1.74
# MBaud at D = 2: 16-, 64- and 256-QAM, then 32- and 128-QAM, two seeds each
test-tb-pullin: $(TB_SRRC_SET)
	@$(call tb_run,pullin,107,+test=acq_pullin +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-2: $(TB_SRRC_SET)
	@$(call tb_run,pullin_2,207,+test=acq_pullin@2 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-3: $(TB_SRRC_SET)
	@$(call tb_run,pullin_3,307,+test=acq_pullin@3 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-4: $(TB_SRRC_SET)
	@$(call tb_run,pullin_4,407,+test=acq_pullin@4 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-odd: $(TB_SRRC_SET)
	@$(call tb_run,pullin_odd,108,+test=acq_pullin_odd +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-odd-2: $(TB_SRRC_SET)
	@$(call tb_run,pullin_odd_2,208,+test=acq_pullin_odd@2 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-odd-3: $(TB_SRRC_SET)
	@$(call tb_run,pullin_odd_3,308,+test=acq_pullin_odd@3 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-pullin-odd-4: $(TB_SRRC_SET)
	@$(call tb_run,pullin_odd_4,408,+test=acq_pullin_odd@4 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

# Lock-detector verdicts against the testbench's timing truth: false locks
# during repeated pull-ins on four channels and unlocks on four locked ones,
# at roll-off 0.15 (built-in set) and 0.11 (loaded set). ACQ_LOCKDET_ARGS
# takes extra plusargs, such as +trace_lock for the lock-post probe.
ACQ_SRRC_011 := $(TB_BUILD)/srrc_011.txt
ACQ_LOCKDET_ARGS ?=

$(ACQ_SRRC_011): $(ROOT)/dv/scripts/srrc_set.py
	@mkdir -p $(TB_BUILD)
	python3 $< --rolloff 0.11 --out $@

test-tb-lockdet: $(TB_SRRC_SET)
	@$(call tb_run,lockdet,131,+test=acq_lockdet +trace_back +cycles=8000000 $(TB_TRACE_ARGS) $(ACQ_LOCKDET_ARGS))

test-tb-lockdet-011: $(ACQ_SRRC_011)
	@$(call tb_run,lockdet_011,137,+test=acq_lockdet_loaded +trace_back +cycles=8000000 +srrc_set=$(ACQ_SRRC_011) +srrc_rolloff=0.11 $(ACQ_LOCKDET_ARGS))

# The same at 128-QAM on the built-in set, with the ring-weighted detector
test-tb-lockdet-128: $(TB_SRRC_SET)
	@$(call tb_run,lockdet_128,139,+test=acq_lockdet_128 +trace_back +cycles=8000000 $(TB_TRACE_ARGS) $(ACQ_LOCKDET_ARGS))

# The same at 32-QAM, where the phase loop also uses the ring-weighted detector
test-tb-lockdet-032: $(TB_SRRC_SET)
	@$(call tb_run,lockdet_032,143,+test=acq_lockdet_032 +trace_back +cycles=8000000 $(TB_TRACE_ARGS) $(ACQ_LOCKDET_ARGS))

# False locks of LOCK.CARRIER and LOCK.EQ_DD over acquisitions that each
# draw their order (32- to 256-QAM) and small or corner offsets, eight on the
# eight-channel build and six on the two-channel one. MIXED_SEED selects
# other draws, data and start times (1 in CI).
MIXED_SEED ?= 1
MIXED_NAME  = lockdet_mixed$(if $(filter-out 1,$(MIXED_SEED)),_s$(MIXED_SEED))

test-tb-lockdet-mixed: $(TB_SRRC_SET)
	@$(call tb_run,$(MIXED_NAME),147,+test=lockdet_mixed@$(MIXED_SEED) +trace_back +cycles=3300000 $(TB_TRACE_ARGS))

test-tb-lockdet-mixed-two: $(TB_SRRC_SET)
	@$(call tb_two_run,$(MIXED_NAME)_two,149,+test=lockdet_mixed@$(MIXED_SEED) +trace_back +cycles=2600000 $(TB_TRACE_ARGS))

# The same at 256-QAM alone, twelve acquisitions on the two-channel build
test-tb-lockdet-mixed-256: $(TB_SRRC_SET)
	@$(call tb_two_run,$(MIXED_NAME)_256,153,+test=lockdet_mixed_256@$(MIXED_SEED) +trace_back +cycles=5000000 $(TB_TRACE_ARGS))

$(MIXED_256_TESTS): test-tb-lockdet-mixed-256-%: $(TB_SRRC_SET)
	@$(call tb_two_run,lockdet_mixed_s$*_256,153,+test=lockdet_mixed_256@$* +trace_back +cycles=5000000 $(TB_TRACE_ARGS))

# A 90-degree carrier slip on two locked 256-QAM channels
test-tb-slip: $(TB_SRRC_SET)
	@$(call tb_run,slip,109,+test=acq_slip +trace_back +cycles=4200000 $(TB_TRACE_ARGS))

# Loss of signal on channel 3 (loaded SRRC set, a retune staged), automatic
# restart and reacquisition while seven channels run on
test-tb-los: $(TB_SRRC_SET)
	@$(call tb_run,los,113,+test=acq_los +trace_back +cycles=7600000 $(TB_TRACE_ARGS))

# The same with AWGN 30 dB below the signal left on channel 3 when its carrier goes
test-tb-los-noise: $(TB_SRRC_SET)
	@$(call tb_run,los_noise,114,+test=acq_los_noise +trace_back +cycles=7600000 $(TB_TRACE_ARGS))

# One decision per transmitted symbol after lock at +4,000 ppm, D of 1, 2 and 4
test-tb-skip: $(TB_SRRC_SET)
	@$(call tb_run,skip,127,+test=acq_skip +trace_back +cycles=11000000 $(TB_TRACE_ARGS))

# A CW tone in place of channel 2's signal: AGC lock without timing lock, so
# the sequencer must restart the channel at each FREQ limit while the others lock
test-tb-acq-limit: $(TB_SRRC_SET)
	@$(call tb_run,acq_limit,141,+test=acq_limit +trace_back +cycles=3000000 $(TB_TRACE_ARGS))

# Table of every acquisition in the logs of the runs above, with the worst case
acq-table:
	@python3 $(ROOT)/dv/scripts/acq_table.py $(TB_BUILD)
