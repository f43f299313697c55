`verilator_config
// line and branch exclusions from the RTL figures, each with its reason
// the testbench's own lines are not measured, which keeps its generated C++ small enough to build
coverage_off -file "dv/*"
