# The loop's added pass writes covered[16], one past the end of the vector, and that write is
# dropped. The unit takes the ECC configuration, as eph_dmc instantiates it only in the ECC build.
[parameters]
CFG=eph_pkg::EphCfgEcc
