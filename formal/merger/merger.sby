[tasks]
bmc
flush

[options]
mode bmc
bmc: depth 14
flush: depth 12

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL eph_pkg.sv eph_merge_node.sv eph_merger.sv eph_merger_props.sv merger_formal.sv --top merger_formal
flush: read_slang -D SYNTHESIS -D FORMAL -D MERGER_FORMAL_FLUSH eph_pkg.sv eph_merge_node.sv eph_merger.sv eph_merger_props.sv merger_formal.sv --top merger_formal
prep -top merger_formal
memory_map
opt -fast

[files]
../../rtl/eph_pkg.sv
../../rtl/eph_merge_node.sv
../../rtl/eph_merger.sv
eph_merger_props.sv
merger_formal.sv
