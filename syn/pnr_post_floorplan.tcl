# Time the reset net from placement on
unset_path_exceptions -from [get_ports rst_n]
