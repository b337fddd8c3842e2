`verilator_config

// The package also holds the cell header layout and slot timing constants
// that the testbench and the register header use, so the RTL of a given
// build does not read every one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mcq_pkg.sv"

// The cell interface signal abort clashes with a C++ name. Verilator renames
// it in the generated model, so the RTL name is kept.
lint_off -rule SYMRSVDWORD -file "*rtl/if/mcq_cell_if.sv" -match "*abort*"

// The multicast scheduler and the queue-proportional starter are not in this
// build, so the engine's early-allocation summary, the snapshot's queue
// counts and the starter and multicast-weight fields of the global
// configuration have no reader yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcq_mcast_if.sv" -match "*early_uc_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcq_snapshot_if.sv" -match "*req_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcq_cfg_if.sv" -match "*glb*"
