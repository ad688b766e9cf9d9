# The reset was buffered in placement, so its paths are timed again from here on
unset_path_exceptions -from [get_ports i_rst_n]
