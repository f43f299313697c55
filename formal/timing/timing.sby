[tasks]
bmc
look4

[options]
bmc: mode bmc
bmc: depth 16
look4: mode bmc
look4: depth 16

[engines]
bmc: smtbmc bitwuzla
look4: smtbmc bitwuzla

[script]
~look4: read_slang -DSYNTHESIS --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_engine.sv eph_timing_formal.sv
look4: read_slang -DSYNTHESIS -G LookCycles=4 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_engine.sv eph_timing_formal.sv
prep -top eph_timing_formal

[files]
../../rtl/eph_pkg.sv
../../rtl/eph_slot_place.sv
../../rtl/eph_timing_engine.sv
eph_timing_formal.sv
