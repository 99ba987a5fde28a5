# Retry unit: the verdict reaches the decision beat unchanged but for the field, run from
# the repository root
#
# The lanes are stand-ins whose outputs are free at every step, so the proof holds for any
# wait they give. Depth 16 spans the twelve stages from the verdict to the beat after the reset.

[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -F dv/formal/ldn_retry_beat_formal.f --top ldn_retry_beat_formal
prep -top ldn_retry_beat_formal
setundef -undriven -anyseq

[files]
rtl rtl
dv/formal dv/formal
