# Hook after the floorplan

# Time the reset from placement on, once it is about to get its buffer tree
unset_path_exceptions -from [get_ports rst_n]
