# Reset timing after placement

# Time the reset paths from here on, now that placement has buffered the reset net
unset_path_exceptions -from [get_ports i_rst_n]
