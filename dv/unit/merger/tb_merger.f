rtl/eph_pkg.sv
rtl/common/eph_ram_1r1w.sv
rtl/eph_ingress_fifo.sv
rtl/eph_ingress_lane.sv
rtl/eph_ingress.sv
rtl/eph_merge_node.sv
rtl/eph_merger.sv
formal/merger/eph_merger_props.sv
dv/unit/merger/tb_merger.sv
