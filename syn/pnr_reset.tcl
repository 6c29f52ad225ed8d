# Reset timed from clock tree synthesis on
unset_path_exceptions -from [get_ports rst_n]
