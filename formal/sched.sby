# =============================================================================
# sched.sby : scheduler grants and starvation bound
# =============================================================================

[tasks]
cover
bmc       grants
prove     grants
wait
wait_pdr

[options]
cover: mode cover
cover: depth 24
bmc:   mode bmc
bmc:   depth 40
prove: mode prove
wait:  mode bmc
wait:  depth 52
wait_pdr: mode prove

[engines]
cover: smtbmc yices
bmc:   abc scorr; dc2; bmc3
prove: abc scorr; dc2; pdr
wait:  abc scorr; dc2; bmc3
wait_pdr: abc scorr; dc2; pdr

[script]
grants: read_slang -D SYNTHESIS -D YOSYS -G WAIT_CHECK=0 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# The bounded run halves the hold time so that the whole bound fits in its depth
wait: read_slang -D SYNTHESIS -D YOSYS -G MODE_HOLD=2 -G WAIT_BOUND=40 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
cover: read_slang -D SYNTHESIS -D YOSYS -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait_pdr: read_slang -D SYNTHESIS -D YOSYS -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
prep -top hz_fv_sched
flatten
opt -fast
# Start every trace from the reset state, so that ABC can merge the entries
# that stay empty
async2sync
chformal -lower
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
opt -fast

[files]
rtl
formal
