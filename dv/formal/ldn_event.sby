# Event engine completion, run from the repository root

[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -F dv/formal/ldn_event_formal.f --top ldn_event_formal
prep -top ldn_event_formal

[files]
rtl rtl
dv/formal dv/formal
