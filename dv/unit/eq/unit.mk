UNIT_TESTS += test-eq

EQ_DIR   := $(ROOT)/dv/unit/eq
EQ_BUILD := $(BUILD)/eq
# Seed and channel configuration pairs (see cfg in tb_eq.sv) at two channels,
# and settings 1 and 5 at eight. Settings 5 and 6 carry a carrier offset and a
# phase step through every gear of the phase loop, and 7 a level step with holds.
EQ_RUNS  := 1 2 3 4 5 6 7 8
EQ_WIDE  := 5
EQ_WIDE_LOOP := 8
EQ_C     := $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_source.c

.PHONY: test-eq test-eq-sim test-eq-verilator test-eq-converge test-eq-echo test-eq-echo-loop mutant-eq

test-eq: test-eq-sim test-eq-verilator

test-eq-sim:
	@mkdir -p $(EQ_BUILD)
	cd $(EQ_BUILD) && for run in $(EQ_RUNS); do \
	  $(call sim_run,$(EQ_DIR)/tb_eq.f,$(EQ_C),tb_eq,$$run,dh_eq,+cfg=$$run) || exit 1; \
	done
	cd $(EQ_BUILD) && $(call sim_run,$(EQ_DIR)/tb_eq.f,$(EQ_C),tb_eq,$(EQ_WIDE),dh_eq,+cfg=1 -GNUM_CHANNELS=8)
	cd $(EQ_BUILD) && $(call sim_run,$(EQ_DIR)/tb_eq.f,$(EQ_C),tb_eq,$(EQ_WIDE_LOOP),dh_eq,+cfg=5 -GNUM_CHANNELS=8)

# Setting 2 with eq_enter programmed above eq_exit on channel 1, where a
# figure between the two must post bad and never good.
UNIT_TESTS += test-eq-thresh
.PHONY: test-eq-thresh
test-eq-thresh:
	@mkdir -p $(EQ_BUILD)/thresh
	cd $(EQ_BUILD)/thresh && $(call sim_run,$(EQ_DIR)/tb_eq.f,$(EQ_C),tb_eq,2,dh_eq,+cfg=2 +swap_thresh)

# Setting 1 with both restarts moved to 3 to 9 cycles after the on-time
# token, which puts them on and after the sweep starts of the symbols in
# flight.
UNIT_TESTS += test-eq-restart
.PHONY: test-eq-restart
test-eq-restart:
	@mkdir -p $(EQ_BUILD)/restart
	cd $(EQ_BUILD)/restart && for delay in 3 4 5 6 7 8 9; do \
	  $(call sim_run,$(EQ_DIR)/tb_eq.f,$(EQ_C),tb_eq,$$delay,dh_eq,+cfg=1 +restart_delay0=$$delay +restart_delay1=$$delay) || exit 1; \
	done

# The same testbench under Verilator, for line and branch coverage.
test-eq-verilator:
	@mkdir -p $(EQ_BUILD)
	cd $(EQ_BUILD) && verilator --binary --timing --assert -Wno-fatal --top-module tb_eq \
	  -F $(EQ_DIR)/tb_eq.f $(EQ_C) -Mdir $(EQ_BUILD)/verilator -o tb_eq >/dev/null
	cd $(EQ_BUILD) && for run in $(EQ_RUNS); do \
	  ./verilator/tb_eq +verilator+seed+$$run +verilator+rand+reset+2 +cfg=$$run || exit 1; \
	done

# Step sizes on the model alone: blind start, then decision-directed, every
# order, over eight data sequences. Then the long echo profile with the phase
# loop off and closed.
UNIT_TESTS += test-eq-converge test-eq-echo test-eq-echo-loop
test-eq-converge: $(EQ_BUILD)/eq_converge
	$(EQ_BUILD)/eq_converge short

test-eq-echo: $(EQ_BUILD)/eq_converge
	$(EQ_BUILD)/eq_converge long

test-eq-echo-loop: $(EQ_BUILD)/eq_converge
	$(EQ_BUILD)/eq_converge loop

# The test runner builds the three targets at once, so each build renames
# its own output into place.
$(EQ_BUILD)/eq_converge: $(EQ_DIR)/eq_converge.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_model.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -o $@.$$$$ $(EQ_DIR)/eq_converge.c $(EQ_DIR)/eq_model.c -lm && mv -f $@.$$$$ $@

# A planted fault in a copy of the equalizer must make the test fail. The fault
# sends every error write to the working set, so the error of a slot's last
# symbol lands in the next channel's context.
EQ_MUTANT := $(EQ_BUILD)/mutant
mutant-eq:
	rm -rf $(EQ_MUTANT) && mkdir -p $(EQ_MUTANT)/rtl
	cp -r $(ROOT)/rtl/eq $(EQ_MUTANT)/rtl/
	grep -qF "assign err_in_work = !stage_retired_r[ERR_STAGE];" $(EQ_MUTANT)/rtl/eq/dh_eq.sv
	sed -i "s/assign err_in_work = !stage_retired_r\[ERR_STAGE\];/assign err_in_work = 1'b1;/" \
	  $(EQ_MUTANT)/rtl/eq/dh_eq.sv
	grep -qF "assign err_in_work = 1'b1;" $(EQ_MUTANT)/rtl/eq/dh_eq.sv
	printf '%s\n' $(ROOT)/rtl/dh_pkg.sv "-F $(ROOT)/rtl/common/common.f" "-F $(ROOT)/rtl/ram/ram.f" "-F $(ROOT)/rtl/ram/models/models.f" \
	  "-F $(ROOT)/rtl/ctx/ctx.f" $(ROOT)/rtl/derot/dh_derot_table_pkg.sv "-F $(EQ_MUTANT)/rtl/eq/eq.f" \
	  $(EQ_DIR)/tb_eq.sv > $(EQ_MUTANT)/tb.f
	cd $(EQ_MUTANT) && if $(call sim_run,$(EQ_MUTANT)/tb.f,$(EQ_C),tb_eq,1,dh_eq,+cfg=1) > $(EQ_MUTANT)/sim.log 2>&1; \
	  then echo "planted fault survived"; exit 1; fi
	@# a run that failed to build or crashed is no catch
	grep -q "FAILED with\|watchdog" $(EQ_MUTANT)/sim.log
	@echo "planted fault caught:"; grep -m 3 "ERROR.*tb_eq.sv" $(EQ_MUTANT)/sim.log

# Lock figure that constant modulus reaches on the model, locked and rotating,
# which sets the reset thresholds. Not part of make test.
.PHONY: eq-floor
eq-floor:
	@mkdir -p $(EQ_BUILD)
	cc -O2 -o $(EQ_BUILD)/eq_floor $(EQ_DIR)/eq_floor.c $(EQ_DIR)/eq_model.c -lm
	$(EQ_BUILD)/eq_floor

# Model decision between the plain and the ring-weighted fourth power at the
# cross orders: detector statistics over interference and scale, the phase
# loop alone over seeds, and blind acquisition of the whole model on the echo
# profiles against the model of build 93272e3, whose detector was the plain
# fourth power. Not part of make test.
EQ_RING_BASE := 93272e3
.PHONY: eq-ring eq-ring-echo
eq-ring:
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) -o $(EQ_BUILD)/eq_ring $(EQ_DIR)/eq_ring.c -lm
	$(EQ_BUILD)/eq_ring all 20000

eq-ring-echo:
	@mkdir -p $(EQ_BUILD)
	git -C $(ROOT) show $(EQ_RING_BASE):dv/unit/eq/eq_model.c > $(EQ_BUILD)/eq_model_base.c
	cc -O2 -I$(EQ_DIR) -o $(EQ_BUILD)/eq_ring_echo $(EQ_DIR)/eq_ring_echo.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_source.c -lm
	cc -O2 -I$(EQ_DIR) -o $(EQ_BUILD)/eq_ring_echo_base $(EQ_DIR)/eq_ring_echo.c $(EQ_BUILD)/eq_model_base.c \
	  $(EQ_DIR)/eq_source.c -lm
	$(EQ_BUILD)/eq_ring_echo "ring-weighted model"
	$(EQ_BUILD)/eq_ring_echo_base "model of $(EQ_RING_BASE)"

# Clean-channel acquisitions at every order with the sequencer's LMS rule:
# losses of the narrow gear and EQ_DD falls, as built (the narrow gear
# starts from the wide gear's phase advance averaged over 2^7 symbols), with
# that average over 2^6 and 2^8 symbols, with f alone averaged over 2^7, and
# started from the f of one symbol. Not part of make test.
EQ_LOCK_VARIANTS := built advance_6 advance_8 plain_7 plain_0
EQ_LOCK_FLAGS_built :=
EQ_LOCK_FLAGS_advance_6 := -DFREQ_AVG_SHIFT=6
EQ_LOCK_FLAGS_advance_8 := -DFREQ_AVG_SHIFT=8
EQ_LOCK_FLAGS_plain_7 := -DFREQ_START_PLAIN=1 -DFREQ_AVG_SHIFT=7
EQ_LOCK_FLAGS_plain_0 := -DFREQ_START_PLAIN=1 -DFREQ_AVG_SHIFT=0
.PHONY: eq-lock

$(EQ_LOCK_VARIANTS:%=$(EQ_BUILD)/eq_lock_%): $(EQ_BUILD)/eq_lock_%: $(EQ_DIR)/eq_lock.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_source.c $(EQ_DIR)/eq_model.h \
  $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) $(EQ_LOCK_FLAGS_$*) -o $@.$$$$ $(EQ_DIR)/eq_lock.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_source.c -lm && mv -f $@.$$$$ $@

eq-lock: $(EQ_LOCK_VARIANTS:%=$(EQ_BUILD)/eq_lock_%)
	$(EQ_BUILD)/eq_lock_built "model as built"
	$(EQ_BUILD)/eq_lock_advance_6 "narrow gear from the phase advance averaged over 64 symbols"
	$(EQ_BUILD)/eq_lock_advance_8 "narrow gear from the phase advance averaged over 256 symbols"
	$(EQ_BUILD)/eq_lock_plain_7 "narrow gear from f averaged over 128 symbols"
	$(EQ_BUILD)/eq_lock_plain_0 "narrow gear from the f of one symbol"
	$(EQ_BUILD)/eq_lock_built "model as built, good posts after 256 symbols of narrow gear" 8 256

# Frame-lock falls on a locked channel of the model at every order, clean
# and with white noise at 38 dB MER: as built, and returning to the fourth
# power at every fallback. Not part of make test.
EQ_FALL_SRC := $(EQ_DIR)/eq_fall.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_source.c
.PHONY: eq-fall

$(EQ_BUILD)/eq_fall: $(EQ_FALL_SRC) $(EQ_DIR)/eq_model.h $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) -o $@.$$$$ $(EQ_FALL_SRC) -lm && mv -f $@.$$$$ $@

$(EQ_BUILD)/eq_fall_fourth: $(EQ_FALL_SRC) $(EQ_DIR)/eq_model.h $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) -DSPELL_STEP=1024 -o $@.$$$$ $(EQ_FALL_SRC) -lm && mv -f $@.$$$$ $@

eq-fall: $(EQ_BUILD)/eq_fall $(EQ_BUILD)/eq_fall_fourth
	$(EQ_BUILD)/eq_fall "model as built" 8
	$(EQ_BUILD)/eq_fall_fourth "fourth power at every fallback" 8
	$(EQ_BUILD)/eq_fall "model as built" 8 38
	$(EQ_BUILD)/eq_fall_fourth "fourth power at every fallback" 8 38

# 1024-QAM settings on the model: constant modulus, LMS steps and
# misadjustment, phase jitter, gear figures, blind acquisition and level
# steps, then the traces of the acquisition and the level-step remedies.
# Each target prints its table. Not part of make test. Builds rename their
# output into place, since the targets may run at once.
EQ_1024_SRC := $(EQ_DIR)/eq_1024.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_source.c
EQ_1024_VARIANTS := count restore_256 stop_go levels_31 levels_15 levels_9 longer agc_sample agc_up_16 agc_pool bounded \
  agc_pool_levels_15 agc_pool_bounded agc_pool_sample_bounded fresh fresh_33 agc_pool_bounded_fresh \
  agc_pool_bounded_fresh_33
EQ_1024_FLAGS_count := -DHANDOVER_1024='(1 << 30)'
EQ_1024_FLAGS_restore_256 := -DSPAN_1024=88 -DRESTORE_SAMPLES_1024=48 -DGAIN_INNER_1024=3 -DGAIN_TRACK_1024=6
EQ_1024_FLAGS_stop_go := -DSTOP_GO_1024=1
EQ_1024_FLAGS_levels_31 := -DGAIN_SLOW_INNER_1024=11 -DGAIN_TRACK_INNER_1024=31 -DGAIN_TRACK_1024=9
EQ_1024_FLAGS_levels_15 := -DGAIN_SLOW_INNER_1024=9 -DGAIN_TRACK_INNER_1024=15 -DGAIN_TRACK_1024=7
EQ_1024_FLAGS_levels_9 := -DGAIN_SLOW_INNER_1024=9 -DGAIN_TRACK_INNER_1024=9 -DGAIN_TRACK_1024=7
EQ_1024_FLAGS_longer := -DRESTORE_SAMPLES_1024=192 -DGAIN_TRACK_1024=7
EQ_1024_FLAGS_agc_sample := -DAGC_AT_SAMPLE=1
EQ_1024_FLAGS_agc_up_16 := -DAGC_UP_COUNT=16
EQ_1024_FLAGS_agc_pool := -DAGC_POOL=1 -DAGC_SETTLE_COUNT=32 -DAGC_RAMP_LIMIT='(0.25 / 6.0206)'
EQ_1024_FLAGS_bounded := $(EQ_1024_FLAGS_levels_15) -DGAIN_MIN_1024=225703 -DGAIN_MAX_1024=304469
EQ_1024_FLAGS_agc_pool_levels_15 := $(EQ_1024_FLAGS_agc_pool) $(EQ_1024_FLAGS_levels_15)
EQ_1024_FLAGS_agc_pool_bounded := $(EQ_1024_FLAGS_agc_pool) $(EQ_1024_FLAGS_bounded)
EQ_1024_FLAGS_agc_pool_sample_bounded := $(EQ_1024_FLAGS_agc_pool_bounded) -DAGC_AT_SAMPLE=1
EQ_1024_FLAGS_fresh := -DSTEP_SEED_OFFSET=16
EQ_1024_FLAGS_agc_pool_bounded_fresh := $(EQ_1024_FLAGS_agc_pool_bounded) -DSTEP_SEED_OFFSET=16
EQ_1024_FLAGS_fresh_33 := -DSTEP_SEED_OFFSET=32
EQ_1024_FLAGS_agc_pool_bounded_fresh_33 := $(EQ_1024_FLAGS_agc_pool_bounded) -DSTEP_SEED_OFFSET=32
.PHONY: eq-1024 eq-1024-cma eq-1024-lms eq-1024-phase eq-1024-gears eq-1024-acquire eq-1024-step \
  eq-1024-depth eq-1024-handover eq-1024-step-agc

$(EQ_BUILD)/eq_1024: $(EQ_1024_SRC) $(EQ_DIR)/eq_model.h $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) -o $@.$$$$ $(EQ_1024_SRC) -lm && mv -f $@.$$$$ $@

$(addprefix $(EQ_BUILD)/eq_1024_,$(EQ_1024_VARIANTS)): $(EQ_BUILD)/eq_1024_%: $(EQ_1024_SRC) $(EQ_DIR)/eq_model.h \
  $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) $(EQ_1024_FLAGS_$*) -o $@.$$$$ $(EQ_1024_SRC) -lm && mv -f $@.$$$$ $@

eq-1024: eq-1024-cma eq-1024-lms eq-1024-phase eq-1024-gears eq-1024-acquire eq-1024-step eq-1024-depth \
  eq-1024-handover eq-1024-step-agc

eq-1024-cma: $(EQ_BUILD)/eq_1024
	$(EQ_BUILD)/eq_1024 cma

eq-1024-lms: $(EQ_BUILD)/eq_1024
	$(EQ_BUILD)/eq_1024 lms

eq-1024-phase: $(EQ_BUILD)/eq_1024
	$(EQ_BUILD)/eq_1024 phase

eq-1024-gears: $(EQ_BUILD)/eq_1024
	$(EQ_BUILD)/eq_1024 gears

# The hand-over as built, on the LMS count alone as at the other orders, and
# with the stop-and-go start, also with the narrow gear two shifts slower
eq-1024-acquire: $(EQ_BUILD)/eq_1024 $(EQ_BUILD)/eq_1024_count $(EQ_BUILD)/eq_1024_stop_go
	$(EQ_BUILD)/eq_1024 acquire "hand-over after 1,023 LMS symbols and below F = 8,192"
	$(EQ_BUILD)/eq_1024_count acquire "hand-over after 1,023 LMS symbols"
	$(EQ_BUILD)/eq_1024_stop_go acquire "stop-and-go start"
	$(EQ_BUILD)/eq_1024_stop_go acquire "stop-and-go start" 2

# The restore as built, with the span, levels and tracking of the other
# orders, with more levels (three sets) and with a longer average
eq-1024-step: $(EQ_BUILD)/eq_1024 $(addprefix $(EQ_BUILD)/eq_1024_,restore_256 levels_31 levels_15 levels_9 longer)
	$(EQ_BUILD)/eq_1024 step "restore of 1024-QAM"
	$(EQ_BUILD)/eq_1024_restore_256 step "restore of the other orders"
	$(EQ_BUILD)/eq_1024_levels_31 step "slow restore to level 11, tracking on every level at 2^-9"
	$(EQ_BUILD)/eq_1024_levels_15 step "slow restore to level 9, tracking to level 15 at 2^-7"
	$(EQ_BUILD)/eq_1024_levels_9 step "slow restore and tracking to level 9, tracking at 2^-7"
	$(EQ_BUILD)/eq_1024_longer step "restore over 192 samples, tracking at 2^-7"

# Constant modulus against the sent symbols, by step and narrow-gear gain
eq-1024-depth: $(EQ_BUILD)/eq_1024
	$(EQ_BUILD)/eq_1024 depth

# The hand-over traced against the sent symbols: as built, without carrier
# offset, with the phase given, taps frozen, both, and decisions given; then
# the stop-and-go start alone and with the narrow gear two shifts slower
eq-1024-handover: $(EQ_BUILD)/eq_1024 $(EQ_BUILD)/eq_1024_stop_go
	$(EQ_BUILD)/eq_1024 handover "model as built" 012345
	$(EQ_BUILD)/eq_1024_stop_go handover "stop-and-go start" 06
# Level steps with the AGC's jump taken at the sample, 16 samples before the
# jump of a step up, and the pooled second correction with a limited ramp;
# the restore bounded to 1.3 dB with the level set to 15; and the
# combinations. The last four runs repeat the model as built and the pooled,
# bounded variant on seeds 17 to 32 and 33 to 48.
EQ_1024_STEP_AGC := agc_sample agc_up_16 agc_pool bounded agc_pool_levels_15 agc_pool_bounded agc_pool_sample_bounded \
  fresh fresh_33 agc_pool_bounded_fresh agc_pool_bounded_fresh_33
eq-1024-step-agc: $(addprefix $(EQ_BUILD)/eq_1024_,$(EQ_1024_STEP_AGC))
	$(EQ_BUILD)/eq_1024_agc_sample step "step jump at the sample that completes its rule"
	$(EQ_BUILD)/eq_1024_agc_up_16 step "16 samples before the jump of a step up"
	$(EQ_BUILD)/eq_1024_agc_pool step "pooled second correction after 32 samples, ramp limited to 0.25 dB"
	$(EQ_BUILD)/eq_1024_bounded step "restore bounded to 1.3 dB, slow to level 9, tracking to level 15 at 2^-7"
	$(EQ_BUILD)/eq_1024_agc_pool_levels_15 step "pooled second correction, limited ramp, slow to 9, tracking to 15"
	$(EQ_BUILD)/eq_1024_agc_pool_bounded step "pooled second correction, limited ramp, bounded restore"
	$(EQ_BUILD)/eq_1024_agc_pool_sample_bounded step "as the line above, with the step jump at the sample"
	$(EQ_BUILD)/eq_1024_fresh step "restore of 1024-QAM, seeds 17 to 32"
	$(EQ_BUILD)/eq_1024_fresh_33 step "restore of 1024-QAM, seeds 33 to 48"
	$(EQ_BUILD)/eq_1024_agc_pool_bounded_fresh step "pooled second correction, limited ramp, bounded restore, seeds 17 to 32"
	$(EQ_BUILD)/eq_1024_agc_pool_bounded_fresh_33 step "pooled second correction, limited ramp, bounded restore, seeds 33 to 48"

# Level steps and setpoint writes of 256-QAM on the model with a
# floating-point copy of the AGC's rules, and the false-trigger rate of the
# level detector on a steady channel at 16-, 64- and 256-QAM. Then noise
# bursts on a locked channel, as built and with the detector's triggers
# left out for reference. Not part of make test.
.PHONY: eq-step eq-step-burst eq-step-ramp

$(EQ_BUILD)/eq_step: $(EQ_DIR)/eq_step.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_model.h $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) -o $@.$$$$ $(EQ_DIR)/eq_step.c $(EQ_DIR)/eq_model.c -lm && mv -f $@.$$$$ $@

eq-step: $(EQ_BUILD)/eq_step
	$(EQ_BUILD)/eq_step steps 16
	$(EQ_BUILD)/eq_step writes 8
	$(EQ_BUILD)/eq_step steady 4 250000

$(EQ_BUILD)/eq_step_detector_off: $(EQ_DIR)/eq_step.c $(EQ_DIR)/eq_model.c $(EQ_DIR)/eq_model.h \
  $(EQ_DIR)/eq_study.h
	@mkdir -p $(EQ_BUILD)
	cc -O2 -I$(EQ_DIR) -DLEVEL_DETECTOR=0 -o $@.$$$$ $(EQ_DIR)/eq_step.c $(EQ_DIR)/eq_model.c -lm && mv -f $@.$$$$ $@

eq-step-burst: $(EQ_BUILD)/eq_step $(EQ_BUILD)/eq_step_detector_off
	for build in eq_step eq_step_detector_off; do \
	  echo "== $$build"; \
	  $(EQ_BUILD)/$$build bursts 16 256 none,in-span,long,far && \
	  $(EQ_BUILD)/$$build bursts 16 64 none,long && \
	  $(EQ_BUILD)/$$build bursts 16 16 none || exit 1; \
	done

# The carrier ramp of test-tb-drift on a locked channel, and at 256-QAM also
# 1.2 times as steep, as built and with the detector's triggers left out.
# Then a flagged hold and level steps of 1 to 10 dB on that ramp.
# Not part of make test.
eq-step-ramp: $(EQ_BUILD)/eq_step $(EQ_BUILD)/eq_step_detector_off
	for build in eq_step eq_step_detector_off; do \
	  echo "== $$build"; \
	  $(EQ_BUILD)/$$build ramp 64 256 && $(EQ_BUILD)/$$build ramp 64 256 8.3e-7 && \
	  $(EQ_BUILD)/$$build ramp 64 64 && $(EQ_BUILD)/$$build ramp 64 16 || exit 1; \
	done
	for order in 256 64 16; do $(EQ_BUILD)/eq_step ramp-flag 16 $$order || exit 1; done
	$(EQ_BUILD)/eq_step ramp-flag 16 256 0
	for size in 1 3 6 10; do $(EQ_BUILD)/eq_step ramp-flag 32 256 6.94e-7 5000 $$size || exit 1; done
