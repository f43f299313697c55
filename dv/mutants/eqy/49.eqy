# the flag is set only on the fall-back to Active, which clears it in the next cycle, so the
# state register and the flag are left unmatched and the proof is unbounded
[match eph_power]
gold-nomatch state
gate-nomatch state
gold-nomatch sre_requested
gate-nomatch sre_requested

[strategy sby]
use sby
depth 5
engine abc pdr
