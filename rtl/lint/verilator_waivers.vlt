`verilator_config

// The package also holds the cell header layout and slot timing constants
// that the testbench and the register header use, so the RTL of a given
// build does not read every one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mcq_pkg.sv"

// The cell interface signal abort clashes with a C++ name. Verilator renames
// it in the generated model, so the RTL name is kept.
lint_off -rule SYMRSVDWORD -file "*rtl/if/mcq_cell_if.sv" -match "*abort*"

// The register block feeds the port state machines from its own copy of
// the global configuration, so no unit reads port_up_min, the low 16 bits
// of glb. The match names those bits alone, so a field that loses its
// reader still warns.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mcq_cfg_if.sv" -match "*: 'glb'[15:0]"
