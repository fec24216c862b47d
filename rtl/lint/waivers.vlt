`verilator_config

// the platform's macro models keep the pin names of its Liberty files
lint_off -rule DECLFILENAME -file "*/macro_models/*"
lint_off -rule UNUSEDSIGNAL -file "*/macro_models/*"

// chc_pkg holds the product's constants; each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/chc_pkg.sv"

// the package's line helpers each select one field of a line address
lint_off -rule UNUSEDSIGNAL -file "*/chc_pkg.sv"

// a macro column wider than the word leaves its top bits unread
lint_off -rule UNUSEDSIGNAL -file "*/chc_ram_1r1w.sv" -match "*rd_data_padded*"

// tag writes are an observation point for the testbench's state checker
lint_off -rule UNUSEDSIGNAL -file "*/chc_dcc.sv" -match "*tag_obs*"

// the assertion macros disable their checks on the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// chc_home_pkg holds the home's constants and line helpers; each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/chc_home_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/chc_home_pkg.sv"

// the response grant is used one-hot, since an index into five sources can name a sixth
lint_off -rule PINCONNECTEMPTY -file "*/chc_home_link_send.sv" -match "*grant_idx_o*"

// the home reads the bank package only for the pseudo-LRU type of chc_plru
lint_off -rule UNUSEDPARAM -file "*/chc_bank_pkg.sv"
