# Event engine completion, run from the repository root

[tasks]
bmc
cover

[options]
timeout 1500
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -F dv/formal/ldn_event_formal.f --top ldn_event_formal
prep -top ldn_event_formal

[files]
rtl rtl
dv/formal dv/formal
