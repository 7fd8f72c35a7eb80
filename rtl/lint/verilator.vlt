`verilator_config

// The shared package gives constants for every unit and every build, and any
// one build reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/mkl1_pkg.sv"

// The disable iff of every assertion macro is taken here for a synchronous
// use of rst_ni, though no flop is built from it. Note that a real
// synchronous use of the reset is then not reported by this tool either.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"

// The same holds for the synchronized reset that the top hands to every unit.
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q'"


// Only a queue whose entries are looked up reads the slot outputs of the
// FIFO. The other instances leave them open by name.
lint_off -rule PINCONNECTEMPTY -file "*rtl/mkl1_*.sv" -match "*'slot_*'"
