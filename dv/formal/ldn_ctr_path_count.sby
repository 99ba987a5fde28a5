# Counter path update count, run from the repository root

[tasks]
bmc
cover

[options]
timeout 1800
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 26

[engines]
smtbmc bitwuzla

[script]
read_slang -F dv/formal/ldn_ctr_path_count_formal.f --top ldn_ctr_path_count_formal
prep -top ldn_ctr_path_count_formal
# Leave the headroom candidates of the interpolation free
cutpoint w:u_dut.ip?0?.head_a w:u_dut.ip?0?.head_b w:u_dut.ip?0?.prev_a w:u_dut.ip?0?.prev_b
opt_clean

[files]
rtl rtl
dv/formal dv/formal
