# One clock at 384 MHz, in the picoseconds of the standard-cell libraries
create_clock -name clk -period 2604 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports are registered on the far side: a third of the period each way at most, none at least
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay  -max 868 -clock clk $non_clock_inputs
set_input_delay  -min 0 -clock clk $non_clock_inputs
set_output_delay -max 868 -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# i_rst_n reaches o_s_tready and o_pready through one gate each, because neither
# port may offer a transfer in a cycle that the synchronous reset takes. The port
# budgets above leave that path a third of the period, so it needs no exception.
