# Time the reset at the register pins from CTS on, once placement has buffered the net
unset_path_exceptions -from [get_ports rst_ni] -to [all_registers -async_pins]
