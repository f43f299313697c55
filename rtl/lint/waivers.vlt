`verilator_config
// the package is shared by every build; each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*/eph_pkg.sv"
// assertions sample rst_n in disable iff, which lint reads as a synchronous use of the async reset
lint_off -rule SYNCASYNCNET
