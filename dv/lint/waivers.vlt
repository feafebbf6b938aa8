`verilator_config
// the package holds constants and helpers for every unit; a build of one unit uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/common/ppn_pkg.sv"
// helpers take the whole configuration struct and read only the mesh fields, and route_shift
// drops the turn code it has consumed
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ppn_pkg.sv" -match "*function variable*"
// assertions read resets in disable iff, which Verilator counts as a synchronous use; logic uses them asynchronously only
// the units waive it around their assertions, and the tile resets reach those through the aresetn port of ppn_top
lint_off -rule SYNCASYNCNET -file "*rtl/top/ppn_top.sv" -match "*'aresetn'"
