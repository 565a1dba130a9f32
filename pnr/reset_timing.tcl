unset_path_exceptions -from [get_ports rst_ni]
unset_path_exceptions -to [all_registers -async_pins]
