# Wildcard match and lowest-index priority, run from the repository root
#
# Both modules are combinational, so a proof at depth 1 covers every input.

[tasks]
encoder
lookup

[options]
timeout 600
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
encoder: read_slang -F dv/formal/ldn_cls_prio_formal.f --top ldn_cls_prio_formal -G ENTRIES=256
lookup: read_slang -F dv/formal/ldn_cls_prio_formal.f --top ldn_cls_prio_lookup_formal -G ENTRIES=256
encoder: prep -top ldn_cls_prio_formal
lookup: prep -top ldn_cls_prio_lookup_formal

[files]
rtl rtl
dv/formal dv/formal
