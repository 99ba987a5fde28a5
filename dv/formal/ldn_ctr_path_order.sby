# Counter path order and latency, run from the repository root

[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 18
cover: mode cover
cover: depth 22

[engines]
smtbmc yices

[script]
read_slang -F dv/formal/ldn_ctr_path_order_formal.f --top ldn_ctr_path_order_formal
prep -top ldn_ctr_path_order_formal

[files]
rtl rtl
dv/formal dv/formal
