# Reset trees timed again from placement on

unset_path_exceptions -from [get_cells {*rst.sync_q*}]
