# Time the synchronized reset again from placement on
unset_path_exceptions -from [get_cells {u_reset_sync*}]
