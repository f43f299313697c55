[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 8

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang -DSYNTHESIS --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_engine.sv eph_timing_formal.sv
prep -top eph_timing_formal

[files]
../../rtl/eph_pkg.sv
../../rtl/eph_slot_place.sv
../../rtl/eph_timing_engine.sv
eph_timing_formal.sv
