+incdir+rtl
+incdir+dv/unit/power
rtl/eph_pkg.sv
rtl/common/eph_stage.sv
rtl/eph_regs_control.sv
rtl/eph_settings.sv
dv/unit/regs/tb_eph_regs_control.sv
