rtl/pkg/ul_pkg.sv
rtl/if/ul_ks_if.sv
rtl/if/ul_gh_if.sv
rtl/if/ul_keyrd_if.sv
-f rtl/lib/lib.f
-f rtl/gcm/gcm.f
-f rtl/gcm/gcm_chk.f
dv/unit/gcm/tb_gcm_pkg.sv
dv/unit/gcm/tb_gcm_driver.sv
dv/unit/gcm/tb_gcm.sv
