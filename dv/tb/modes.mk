# Mode sweep of dh_tb_sw_modes.c: the 120 crosses of order, rate band, filter
# set, inversion and equalizer mode, eight channels a run over 15 runs. Run N
# loads the roll-off 0.11, 0.25 or 0.40 set in turn. Runs 1 to 9 hold the
# square orders, 10 to 15 the cross orders. test-tb-modes runs all 15 outside
# CI; CI runs test-tb-modes-ci, runs 1 and 10, which hold every order and both
# equalizer modes.
MODES_RUNS     := $(shell seq 1 15)
MODES_TESTS    := $(MODES_RUNS:%=test-tb-modes-%)
MODES_ROLLOFFS := 0.11 0.25 0.40
MODES_SET_040  := $(TB_BUILD)/srrc_040.txt

TOP_TESTS += test-tb-modes-1 test-tb-modes-10

.PHONY: test-tb-modes test-tb-modes-ci test-tb-modes-square test-tb-modes-cross $(MODES_TESTS) modes-table

$(MODES_SET_040): $(ROOT)/dv/scripts/srrc_set.py
	@mkdir -p $(TB_BUILD)
	python3 $< --rolloff 0.40 --out $@

modes_rolloff = $(word $(shell echo $$(( ($(1) - 1) % 3 + 1 ))),$(MODES_ROLLOFFS))
modes_set = $(TB_BUILD)/srrc_$(subst .,,$(call modes_rolloff,$(1))).txt

$(MODES_TESTS): test-tb-modes-%: $(ACQ_SRRC_011) $(TB_SRRC_SET) $(MODES_SET_040)
	@$(call tb_run,modes_$*,$*91,+test=acq_modes@$* +trace_back +cycles=13000000 \
	  +srrc_set=$(call modes_set,$*) +srrc_rolloff=$(call modes_rolloff,$*))

test-tb-modes-ci: test-tb-modes-1 test-tb-modes-10

MODES_JOBS ?= 2

test-tb-modes-square:
	@$(MAKE) -s -k -j $(MODES_JOBS) $(wordlist 1,9,$(MODES_TESTS)) > /dev/null 2>&1; status=$$?; \
	  python3 $(ROOT)/dv/scripts/modes_table.py $(TB_BUILD) || true; exit $$status

test-tb-modes-cross:
	@$(MAKE) -s -k -j $(MODES_JOBS) $(wordlist 10,15,$(MODES_TESTS)) > /dev/null 2>&1; status=$$?; \
	  python3 $(ROOT)/dv/scripts/modes_table.py $(TB_BUILD) || true; exit $$status

test-tb-modes:
	@$(MAKE) -s -k -j $(MODES_JOBS) $(MODES_TESTS) > /dev/null 2>&1; status=$$?; \
	  python3 $(ROOT)/dv/scripts/modes_table.py $(TB_BUILD) || status=1; exit $$status

# Table of the sweep's channels from the logs that exist
modes-table:
	@python3 $(ROOT)/dv/scripts/modes_table.py $(TB_BUILD)

# A mode change on channel 0 while the seven others hold frame lock on
# 256-QAM; channel 0 then runs at an NCO step of 0.95
TOP_TESTS += test-tb-mode-seven

.PHONY: test-tb-mode-seven

test-tb-mode-seven: $(TB_SRRC_SET)
	@$(call tb_run,mode_seven,157,+test=acq_mode_seven +trace_back +cycles=6000000 $(TB_TRACE_ARGS))
