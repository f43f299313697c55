+incdir+rtl
rtl/eph_pkg.sv
rtl/eph_sched_pkg.sv
rtl/common/eph_stage.sv
rtl/eph_phy_update.sv
rtl/eph_init_seq.sv
rtl/eph_regs_control.sv
+incdir+dv/unit/power
dv/unit/power/tb_eph_init_seq.sv
