# time the reset once placement has buffered it: the SDC's false path from rst_ni only covers
# synthesis and placement, where the unbuffered net would dominate every recovery check
unset_path_exceptions -from [get_ports rst_ni]
