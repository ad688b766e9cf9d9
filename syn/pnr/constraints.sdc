# CLOCK
# One clock at 384 MHz, in the picoseconds of the standard-cell libraries
create_clock -name clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# The neighbours' registers hang on the same clock tree, so the port delays count from a
# virtual clock that the flow aligns with the tree's arrival at our registers. Against
# the ideal edge at i_clk every input would miss hold by the whole insertion delay.
create_clock -name clk_io -period 2604
set_clock_uncertainty 50 [get_clocks {clk clk_io}]

# Ports are registered on the far side: a third of the period each way at most, none at least
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay  -max 868 -clock clk_io $non_clock_inputs
set_input_delay  -min 0 -clock clk_io $non_clock_inputs
set_output_delay -max 868 -clock clk_io [all_outputs]
set_output_delay -min 0 -clock clk_io [all_outputs]

# PORT LOAD AND DRIVE
# The integrating top drives every input from a small buffer and loads every output
# with a few cell inputs (about 0.5 fF each) on a short wire (about 0.17 fF per um),
# so each port sees BUFx2 on the input and 4 fF on the output, not an ideal edge into 0 fF.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4 [all_outputs]

# RESET
# Before placement the synchronous reset is one unbuffered net to some 40,000 register
# data pins, so only the other data paths are timed for setup then. The hook
# reset_timing.tcl takes this exception back before the clock tree, once placement has
# buffered the net. Hold is first repaired behind the tree, so it needs no exception.
set_false_path -setup -from [get_ports i_rst_n] -comment "reset unbuffered before placement"

# RESET FEEDTHROUGHS
# i_rst_n reaches o_s_tready, o_pready, o_pslverr and o_m_tvalid through one gate each,
# so that no port offers a transfer in a cycle that the reset takes. Registers of the
# neighbours launch and catch these paths on one tree at one corner, but the virtual
# clock has a single latency over both corners, so its hold check would ask the block
# for the spread between the fast tree's earliest and the slow tree's latest arrival.
# Their hold is therefore a least delay of the clock uncertainty through the block.
set_min_delay -ignore_clock_latency 50 -from [get_ports i_rst_n] \
  -to [get_ports {o_s_tready o_pready o_pslverr o_m_tvalid}]
