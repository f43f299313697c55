# The loop's added pass writes covered[16], one past the end of the vector, and that write is
# dropped. The unit takes the ECC configuration, as eph_dmc instantiates it only in the ECC build.
[parameters]
CFG=eph_pkg::EphCfgEcc

# each per-slot vector is proved as one partition, 14 in all against 52 one-bit ones
[collect eph_rmw_track]
group covered
group rmw_req
group slot_entry
group merge_release
group issue_match
group slot_addr
group line_match
