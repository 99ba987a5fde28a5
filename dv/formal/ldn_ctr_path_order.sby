# Counter path order and latency, run from the repository root

[tasks]
prove
cover

[options]
timeout 2700
prove: mode prove
prove: depth 18
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang -F dv/formal/ldn_ctr_path_order_formal.f --top ldn_ctr_path_order_formal --blackboxed-module ldn_retry_lane
prep -top ldn_ctr_path_order_formal

[files]
rtl rtl
dv/formal dv/formal
