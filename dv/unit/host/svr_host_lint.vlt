`verilator_config
// The shared package holds constants of every unit, and this lint sees one unit only.
lint_off -rule UNUSEDPARAM -file "*/svr_pkg.sv"
