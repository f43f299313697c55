rtl/eph_pkg.sv
rtl/eph_scrub.sv
+incdir+dv/unit/power
dv/unit/scrub/tb_eph_scrub.sv
