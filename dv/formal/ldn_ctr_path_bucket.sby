# Counter path bucket level, run from the repository root

# Steps 22 to 24 are checked one by one, each assuming every assertion in the steps
# before it. The bmc task proves steps 0 to 21, so together the tasks prove every step
# to 24, and each decides in a fraction of the time of one incremental run to step 24.
# The longest tasks are listed first, so that they start first when job slots are few.
[tasks]
step_24
cover
bmc
step_23
step_22

[options]
timeout 1800
bmc: mode bmc
bmc: depth 22
step_22: mode bmc
step_22: depth 23
step_22: skip 22
step_23: mode bmc
step_23: depth 24
step_23: skip 23
step_24: mode bmc
step_24: depth 25
step_24: skip 24
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
step_22: smtbmc bitwuzla -- --assume-skipped 0
step_23: smtbmc bitwuzla -- --assume-skipped 0
step_24: smtbmc bitwuzla -- --assume-skipped 0
cover: smtbmc bitwuzla

[script]
read_slang -F dv/formal/ldn_ctr_path_bucket_formal.f --top ldn_ctr_path_bucket_formal
prep -top ldn_ctr_path_bucket_formal
# Leave the headroom candidates free and the drain to the harness
cutpoint w:u_dut.ip?0?.head_a w:u_dut.ip?0?.head_b w:u_dut.ip?0?.prev_a w:u_dut.ip?0?.prev_b
cutpoint w:u_dut.g_tier?0?.u_interp.drain_cand_q w:u_dut.g_tier?0?.u_interp.difference
cutpoint w:u_dut.u_commit.allow
opt_clean

[files]
rtl rtl
dv/formal dv/formal
