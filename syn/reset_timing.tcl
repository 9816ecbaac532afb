# Time the synchronized reset again now that placement has buffered it.
unset_path_exceptions -from [concat [get_cells -quiet u_rst_sync*] [get_ports rst_ni]]
