# Time the reset port, now that placement has buffered its net
unset_path_exceptions -from [get_ports rst_ni]
