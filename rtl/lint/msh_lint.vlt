`verilator_config
// Packages publish constants for every unit, so most are unused in any one build
lint_off -rule UNUSEDPARAM -file "*/msh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/msh_common_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/msh_trig_table_pkg.sv"
// Latency checks look back over the whole pipeline on purpose
lint_off -rule TICKCOUNT -file "*/chk/*"
// The core reset is the system reset gated by the stop flop, so the system reset also feeds
// a synchronizer's data path
lint_off -rule SYNCASYNCNET -file "*/msh_reset_sync.sv"
