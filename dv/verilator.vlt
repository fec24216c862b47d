`verilator_config

// coverage is counted on the shipped rtl only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*/tb_*"
coverage_off -file "*dv/unit/trk/trk_*"
coverage_off -file "*/macro_models/*"
