// Scheduler testbench settings
`verilator_config

// Keep the gate-list engine a module of its own. The tests force the engine
// outputs at the scheduler, and an inlined engine would see the forced values
// at its own ports, where its checker expects the values it drives.
no_inline -module "ul_txsched_gcl"
