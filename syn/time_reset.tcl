# The reset tree was buffered with the placement, so its recovery and removal
# checks count from clock tree synthesis on.
unset_path_exceptions -from [get_ports rst_n]
