# Top-level runs of dh_tb_sw_regs.c and dh_tb_sw_bus.c
TOP_TESTS += test-tb-regmap test-tb-regmap-two test-tb-counters test-tb-mer-reg test-tb-capture test-tb-irq
TOP_TESTS += test-tb-apb-reset test-tb-apb-reset-two

.PHONY: test-tb-regmap test-tb-regmap-two test-tb-counters test-tb-mer-reg test-tb-capture test-tb-irq
.PHONY: test-tb-apb-reset test-tb-apb-reset-two

# Reset value and access type of every register from the header, PSLVERR
# cases, the first cycle after reset, and writes meeting hardware updates
test-tb-regmap:
	@$(call tb_run,regmap,107,+test=regmap +cycles=100000)

# The same on the two-channel build, where SNAPSHOT and CAPTURE_CTRL can
# name a channel that does not exist
test-tb-regmap-two:
	@mkdir -p $(TB_BUILD)/regmap_two && cd $(TB_BUILD)/regmap_two && \
	$(call sim_run,$(TB_DIR)/tb_two.f,$(TB_DPI),dh_tb_two,109,dh_demod,+test=regmap +cycles=100000) > run.log 2>&1; \
	status=$$?; tail -n 40 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1

# Register, table, capture window and refused accesses met by a block reset
# of 1 to 3 cycles in their access or setup phase, each followed at once by a
# read of ID (runs of dh_tb_sw_bus.c)
test-tb-apb-reset:
	@$(call tb_run,apb_reset,139,+test=apb_reset +cycles=150000)

# The same on the two-channel build
test-tb-apb-reset-two:
	@mkdir -p $(TB_BUILD)/apb_reset_two && cd $(TB_BUILD)/apb_reset_two && \
	$(call sim_run,$(TB_DIR)/tb_two.f,$(TB_DPI),dh_tb_two,149,dh_demod,+test=apb_reset +cycles=150000) > run.log 2>&1; \
	status=$$?; tail -n 40 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1

# Packets of exactly eight and nine byte errors on channel 5 with every
# channel running, RS counts checked exactly, and the counter delays of
# input drops and sent packets
test-tb-counters: $(TB_SRRC_SET)
	@$(call tb_run,counters,113,+test=counters +trace_back +trace_demap +cycles=1600000 $(TB_TRACE_ARGS))

# MER and MER_INFO against the testbench's own sums over the same windows,
# 256-QAM noiseless on channels 0 to 3 and at 30 dB Es/N0 on 4 to 7
test-tb-mer-reg: $(TB_SRRC_SET)
	@$(call tb_run,mer_reg,127,+test=mer_register +trace_back +trace_demap +cycles=1500000 $(TB_TRACE_ARGS))

# A capture of every channel in turn with the other seven running, one armed
# before its channel starts, a second START, a restart in mid-capture and a
# capture that waits for LOCK.EQ_DD
test-tb-capture: $(TB_SRRC_SET)
	@$(call tb_run,capture,131,+test=capture +cycles=4500000 $(TB_TRACE_ARGS))

# Every STATUS source raised on its own channel, each bit alone through
# IRQ_SUMMARY and o_irq and cleared by W1C, and the interrupt's delay
test-tb-irq: $(TB_SRRC_SET)
	@$(call tb_run,irq,137,+test=irq +trace_back +cycles=2600000 $(TB_TRACE_ARGS))
