# the reset tree is buffered by now, so its paths are timed from here on
unset_path_exceptions -from [get_ports rst_ni]
