# The reset was buffered in placement, so its paths are timed for setup again from here on.
# Only the setup side is taken back, which leaves the least delay of the reset feedthroughs.
unset_path_exceptions -setup -from [get_ports i_rst_n]
