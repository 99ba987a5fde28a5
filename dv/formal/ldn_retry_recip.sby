# Reciprocal never early on the first and last seed intervals, run from the repository root
#
# Depth 10 covers the nine pipeline stages, so every divisor of the interval is checked.

[tasks]
first
last

[options]
timeout 900
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
first: read_slang -F dv/formal/ldn_retry_recip_formal.f --top ldn_retry_recip_formal -G INDEX_LOW=0 -G INDEX_HIGH=0
last: read_slang -F dv/formal/ldn_retry_recip_formal.f --top ldn_retry_recip_formal -G INDEX_LOW=255 -G INDEX_HIGH=255
prep -top ldn_retry_recip_formal

[files]
rtl rtl
dv/formal dv/formal
