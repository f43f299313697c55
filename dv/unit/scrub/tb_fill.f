rtl/eph_pkg.sv
rtl/eph_fill.sv
+incdir+dv/unit/power
dv/unit/scrub/tb_eph_fill.sv
