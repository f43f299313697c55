[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top eph_sched_mode_formal eph_pkg.sv eph_sched_pkg.sv eph_sched_mode.sv eph_sched_mode_formal.sv
prep -top eph_sched_mode_formal

[files]
../../rtl/eph_pkg.sv
../../rtl/eph_sched_pkg.sv
../../rtl/eph_sched_mode.sv
eph_sched_mode_formal.sv
