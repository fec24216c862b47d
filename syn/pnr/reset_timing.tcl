# the SDC leaves rst_ni untimed while its net is unbuffered, because recovery checks would only
# measure the missing tree. placement has buffered it by now, so recovery and removal are checked
unset_path_exceptions -from [get_ports rst_ni]
