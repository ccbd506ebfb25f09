# The proof of gate.sby at 10 Gb/s, from every phase of the word pattern.
# k-induction at depth 16 covers the 11 cycles from an engine report to the verdict and the three
# cycles back to the previous valid word.

[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang ul_pkg.sv ul_txsched_gcl_pkg.sv ul_txsched_slots.sv ul_txsched_gate.sv gate_proof.sv -G RATE_10G=1 --top gate_proof
prep -top gate_proof

[files]
../../../rtl/pkg/ul_pkg.sv
../../../rtl/txsched/ul_txsched_gcl_pkg.sv
../../../rtl/txsched/ul_txsched_slots.sv
../../../rtl/txsched/ul_txsched_gate.sv
gate_proof.sv
