# Reset recovery and removal are timed from here on, on the buffered net
unset_path_exceptions -from [get_ports rst_n]
