# Placement has buffered rst_n, so its paths are timed from here on like
# those of every other input (rgl_link.sdc, RESET).
unset_path_exceptions -from [get_ports rst_n]
