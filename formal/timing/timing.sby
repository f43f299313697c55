[tasks]
look3
look4
ranks_look3
ranks_look4
deep_look3
deep_look4

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
look3: read_slang -DSYNTHESIS -DEPH_FORMAL_BANKS -G LookCycles=3 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_spacings.sv eph_timing_engine.sv eph_timing_formal.sv
look4: read_slang -DSYNTHESIS -DEPH_FORMAL_BANKS -G LookCycles=4 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_spacings.sv eph_timing_engine.sv eph_timing_formal.sv
ranks_look3: read_slang -DSYNTHESIS -DEPH_FORMAL_BANKS -DEPH_RANKS_BUILD -G LookCycles=3 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_spacings.sv eph_timing_engine.sv eph_timing_formal.sv
ranks_look4: read_slang -DSYNTHESIS -DEPH_FORMAL_BANKS -DEPH_RANKS_BUILD -G LookCycles=4 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_spacings.sv eph_timing_engine.sv eph_timing_formal.sv
deep_look3: read_slang -DSYNTHESIS -G LookCycles=3 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_spacings.sv eph_timing_engine.sv eph_timing_formal.sv
deep_look4: read_slang -DSYNTHESIS -G LookCycles=4 --top eph_timing_formal eph_pkg.sv eph_slot_place.sv eph_timing_spacings.sv eph_timing_engine.sv eph_timing_formal.sv
prep -top eph_timing_formal

[files]
../../rtl/eph_pkg.sv
../../rtl/eph_slot_place.sv
../../rtl/eph_timing_spacings.sv
../../rtl/eph_timing_engine.sv
eph_timing_formal.sv
