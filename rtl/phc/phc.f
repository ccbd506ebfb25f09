rtl/phc/ul_phc_pkg.sv
rtl/phc/ul_phc_cmd.sv
rtl/phc/ul_phc_core.sv
rtl/phc/ul_phc.sv
