# The logic holds no state, so a depth of 1 covers every input value

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ul_gcm_ref_pkg.sv ul_clmul_kara.sv ul_clmul_kara_prop.sv --top ul_clmul_kara_prop
prep -top ul_clmul_kara_prop

[files]
../../../rtl/gcm/chk/ul_gcm_ref_pkg.sv
../../../rtl/gcm/ul_clmul_kara.sv
ul_clmul_kara_prop.sv
