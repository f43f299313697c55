# The register's reset value reaches no output, because batch_all_hit also needs a batch read and
# the same reset clears the batch. Both registers start from reset and share one partition, and
# the reset value is left unmatched, so abc pdr proves that the two differ only while the batch
# is empty.
[parameters]
CFG=eph_pkg::EphCfgEcc

[gold]
setattr -set init 37'b0 w:batch
setattr -set init 1'b0 w:batch_rows_open

[gate]
setattr -set init 37'b0 w:batch
setattr -set init 1'b1 w:batch_rows_open

[match eph_sched_batch]
gold-nomatch batch_rows_open
gate-nomatch batch_rows_open

[collect eph_sched_batch]
group batch*

[strategy sby]
use sby
depth 5
engine abc pdr
