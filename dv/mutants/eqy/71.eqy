# The register's reset value reaches no output, because batch_all_hit also needs a batch read and
# the same reset clears the batch. The batch register and batch_any join batch_all_hit's partition,
# so that the batch starts from its reset value there, and the reset value of batch_rows_open is left
# unmatched, so abc pdr proves that the two differ only while the batch is empty.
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

# Each per-entry vector below is proved as one partition, which cuts fewer nets than one partition a
# bit. A vector left out is split by bit: with the five join and bank vectors left out the proof had
# 1,562 partitions (1,369 of them bank_match's) and took 5 to 15 minutes, against under 2 now.
[collect eph_sched_batch]
group batch_all_hit batch
group batch_all_hit batch_any
group row_conflict
group older_read
group chain_link
group rank_next
group rank
group chain_next
group chain_join
group chain_count
group chain_held
group join_now
group join_ready
group bank_match
group chain
group taken
group soft_ref
group settled
group read_issued
group joined
group eligible

[strategy sby]
use sby
depth 5
engine abc pdr
