`verilator_config
// the package is shared by every build; each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*/eph_pkg.sv"
