// Coverage scope of the Verilator builds
`verilator_config

// Count no lines or branches of testbenches, checkers and macro models
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "rtl/*/chk/*"
coverage_off -file "*/rtl/*/chk/*"
coverage_off -file "rtl/lib/macros/*"
coverage_off -file "*/rtl/lib/macros/*"
coverage_off -file "*/verilated_std.sv"
