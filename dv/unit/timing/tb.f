rtl/eph_pkg.sv
rtl/eph_slot_place.sv
rtl/eph_timing_spacings.sv
rtl/eph_timing_engine.sv
dv/unit/timing/tb_eph_timing.sv
