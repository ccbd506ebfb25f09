# No frame byte from /S/ to the end of its gap crosses a gate, against any engine that keeps its
# promise, at 25 Gb/s. gate_10g.sby runs the same proof at 10 Gb/s over every word phase.
# k-induction at depth 14 covers the 11 cycles from an engine report to the verdict and the cycle
# back to the previous word. Class 0 stands for every class, because the check runs one loop body
# per class.

[options]
mode prove
depth 14

[engines]
# Each step on the solver that was cheaper for it
smtbmc --basecase yices
smtbmc --induction bitwuzla

[script]
read_slang ul_pkg.sv ul_txsched_gcl_pkg.sv ul_txsched_slots.sv ul_txsched_gate.sv gate_proof.sv --top gate_proof
prep -top gate_proof

[files]
../../../rtl/pkg/ul_pkg.sv
../../../rtl/txsched/ul_txsched_gcl_pkg.sv
../../../rtl/txsched/ul_txsched_slots.sv
../../../rtl/txsched/ul_txsched_gate.sv
gate_proof.sv
