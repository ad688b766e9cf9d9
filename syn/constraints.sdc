# One clock at 384 MHz, in the picoseconds of the standard-cell libraries
create_clock -name clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are registered on the far side: a third of the period each way at most, none at least
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay  -max 868 -clock clk $non_clock_inputs
set_input_delay  -min 0 -clock clk $non_clock_inputs
set_output_delay -max 868 -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# PORT LOAD AND DRIVE
# The integrating top drives every input from a small buffer and loads every output
# with a few cell inputs (about 0.5 fF each) on a short wire (about 0.17 fF per um),
# so each port sees BUFx2 on the input and 4 fF on the output, not an ideal edge into 0 fF.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4 [all_outputs]

# i_rst_n reaches o_s_tready, o_pready, o_pslverr and o_m_tvalid through one gate each,
# because no port may offer a transfer in a cycle that the synchronous reset takes. The
# port budgets above leave those paths a third of the period, so they need no exception.
