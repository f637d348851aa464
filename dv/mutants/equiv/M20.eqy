[gold]
read_slang gold/agc_detector.v --top agc_detector
prep -top agc_detector

[gate]
read_slang gate/agc_detector.v --top agc_detector
prep -top agc_detector

# Keep the state register unmatched so that the recurred_reg partition carries its own state
# machine. As a free cut point it would let the candidate state start with the flags apart.
[match agc_detector]
gold-nomatch recurred_reg
gold-nomatch state_reg

[strategy simple]
use sat
depth 5

# PDR is needed because the candidate state can hold for any number of beats, which no
# induction depth covers.
[strategy pdr]
use sby
engine abc pdr
depth 10
timeout 300
