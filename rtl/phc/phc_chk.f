rtl/phc/chk/ul_phc_chk.sv
rtl/phc/chk/ul_phc_bind.sv
