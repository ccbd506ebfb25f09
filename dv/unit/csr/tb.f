rtl/pkg/ul_pkg.sv
rtl/if/ul_cfg_if.sv
rtl/if/ul_time_if.sv
rtl/if/ul_keyrd_if.sv
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/csr/csr.f
-f rtl/csr/csr_chk.f
rtl/gcm/ul_keystore.sv
+incdir+dv/unit/csr
dv/unit/csr/ul_regs_dpi.c
dv/unit/csr/tb_csr.sv
