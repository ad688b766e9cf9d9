# Top-level runs of dh_tb_sw_probe.c, and further seeds of the acquisition, AGC-step and echo runs
PROBE_TESTS := test-tb-probe-mer-odd test-tb-probe-mer-odd-2 test-tb-probe-dip test-tb-probe-dip-2 \
               test-tb-probe-mer-mode
TOP_TESTS += $(PROBE_TESTS)

.PHONY: $(PROBE_TESTS)

# Every MER post of eight 128-QAM channels at 1.74 MBaud after their first
# packet, matched exactly against the testbench's sum over the same decisions
test-tb-probe-mer-odd: $(TB_SRRC_SET)
	@$(call tb_run,probe_mer_odd,161,+test=probe_mer_odd +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

test-tb-probe-mer-odd-2: $(TB_SRRC_SET)
	@$(call tb_run,probe_mer_odd_2,261,+test=probe_mer_odd@2 +trace_back +cycles=12000000 $(TB_TRACE_ARGS))

# 20 dB dips of 16 samples, 100 and 1,000 symbols on locked 16- and 256-QAM
# channels, linear and decision feedback, with the RS counters against the
# model after each
test-tb-probe-dip: $(TB_SRRC_SET)
	@$(call tb_run,probe_dip,163,+test=probe_dip +cycles=6800000 $(PATH_ARGS))

test-tb-probe-dip-2: $(TB_SRRC_SET)
	@$(call tb_run,probe_dip_2,263,+test=probe_dip_2 +cycles=6800000 $(PATH_ARGS))

# The MER window at a change of LOOPCTL.EQ_MODE, HOLD and constant modulus
# included, with the loops open
test-tb-probe-mer-mode: $(TB_SRRC_SET)
	@$(call tb_run,probe_mer_mode,165,+test=probe_mer_mode +cycles=1000000 $(TB_TRACE_ARGS))

# FURTHER SEEDS
AUDIT_TESTS := test-tb-echo-64 test-tb-echo-128
TOP_TESTS += $(AUDIT_TESTS)

.PHONY: $(AUDIT_TESTS)

# The echo run on 64-QAM and on a cross order
test-tb-echo-64 test-tb-echo-128: test-tb-echo-%: $(TB_SRRC_SET)
	@$(call tb_run,echo_$*,$*13,+test=echo_$* +cycles=5300000 $(PATH_ARGS))
