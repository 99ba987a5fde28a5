# Counter bank forwarding, run from the repository root

[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -F dv/formal/ldn_ctr_bank_formal.f --top ldn_ctr_bank_formal
prep -top ldn_ctr_bank_formal

[files]
rtl rtl
dv/formal dv/formal
