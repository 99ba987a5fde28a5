# Time gate compare against the plain compare, run from the repository root
#
# The tree is combinational, so a proof at depth 1 covers every pair of times.

[options]
timeout 600
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -F dv/formal/ldn_gate_compare_formal.f --top ldn_gate_compare_formal
prep -top ldn_gate_compare_formal

[files]
rtl rtl
dv/formal dv/formal
