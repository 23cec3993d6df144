# Time the reset pins from CTS on, once placement has buffered the reset net
unset_path_exceptions -from [get_ports rst_ni]
