# Counter path bucket level, run from the repository root

[tasks]
bmc
cover

[options]
timeout 1800
bmc: mode bmc
bmc: depth 25
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -F dv/formal/ldn_ctr_path_bucket_formal.f --top ldn_ctr_path_bucket_formal
prep -top ldn_ctr_path_bucket_formal
# Leave the headroom candidates free and the drains to the harness
cutpoint w:u_dut.ip?0?.head_a w:u_dut.ip?0?.head_b w:u_dut.ip?0?.prev_a w:u_dut.ip?0?.prev_b
cutpoint w:u_dut.g_tier?0?.u_interp.drain_down_q w:u_dut.g_tier?0?.u_interp.drain_up_q
cutpoint w:u_dut.u_commit.allow
opt_clean

[files]
rtl rtl
dv/formal dv/formal
