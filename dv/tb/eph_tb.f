dv/tb/eph_regs_pkg.sv
dv/tb/eph_tb_pkg.sv
dv/tb/eph_ddr5_model.sv
dv/tb/eph_phy_model.sv
dv/tb/eph_stream_bfm.sv
dv/tb/eph_axi_bfm.sv
dv/tb/eph_apb_bfm.sv
dv/tb/eph_cover.sv
dv/tb/eph_cover_bind.sv
dv/tb/eph_tb.sv
formal/merger/eph_merger_props.sv
dv/tb/eph_merger_check.sv
dv/tb/eph_merger_drain.sv
dv/tb/eph_capture_watch.sv
dv/tb/eph_dfi_trace.sv
dv/tb/eph_owner_watch.sv
