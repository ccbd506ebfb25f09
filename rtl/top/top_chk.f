rtl/top/chk/ul_axi_arb_chk.sv
rtl/top/chk/ul_axi_arb_bind.sv
