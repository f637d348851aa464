[gold]
read_slang gold/agc_frame_seq.v --top agc_frame_seq
prep -top agc_frame_seq

[gate]
read_slang gate/agc_frame_seq.v --top agc_frame_seq
prep -top agc_frame_seq

# One partition per signal rather than per bit.
[collect agc_frame_seq]
join *

# The window index and everything computed from it before the quiet_reg gate differ while
# the window is closed. Leave them unmatched so that they stay inside the partitions that
# also hold quiet_reg.
[match agc_frame_seq]
gold-nomatch quiet_*
gold-nomatch ver_early
gold-nomatch reached*

# PDR alone, as in M20.eqy, because the sat strategy passed mutants that the tests kill.
[strategy pdr]
use sby
engine abc pdr
depth 10
timeout 300
