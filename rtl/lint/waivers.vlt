`verilator_config

// the platform's macro models keep the pin names of its Liberty files
lint_off -rule DECLFILENAME -file "*/macro_models/*"
lint_off -rule UNUSEDSIGNAL -file "*/macro_models/*"

// chc_pkg holds the product's constants; each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/chc_pkg.sv"
