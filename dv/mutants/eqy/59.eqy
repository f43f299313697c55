# eph_dmc instantiates the scrub unit only in the ECC build, where the branch that holds this line
# is not elaborated, so the proof takes the unit with the ECC configuration
[parameters]
CFG=eph_pkg::EphCfgEcc

# every net in one partition, because eight hundred one-bit partitions take twelve minutes
[collect eph_scrub]
group *
