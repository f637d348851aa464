[gold]
read_slang gold/agc_detector.v --top agc_detector
prep -top agc_detector

[gate]
read_slang gate/agc_detector.v --top agc_detector
prep -top agc_detector

# One partition per signal rather than per bit, which takes the proof from 1,687 solver
# runs to 191.
[collect agc_detector]
join *

# Keep the state register unmatched so that the recurred_reg partition carries its own state
# machine. As a free cut point it would let the candidate state start with the flags apart.
[match agc_detector]
gold-nomatch recurred_reg
gold-nomatch state_reg

# PDR decides every partition. The candidate state can hold for any number of beats, which
# no induction depth covers. The SAT induction of the sat strategy starts the registers
# undefined and passed the inverted load enable of M05 and the reset value of M37, which
# the tests kill, so it is not used.
[strategy pdr]
use sby
engine abc pdr
depth 10
timeout 300
