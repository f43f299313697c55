+incdir+rtl
rtl/eph_pkg.sv
rtl/eph_ecc_pkg.sv
rtl/common/eph_stage.sv
rtl/common/eph_fifo.sv
rtl/eph_ecc_encode.sv
rtl/eph_merge_buffer.sv
rtl/eph_write_data_path.sv
dv/model/eph_ref_pkg.sv
dv/model/eph_ecc_ref_pkg.sv
dv/unit/write_data/tb_eph_write_data.sv
