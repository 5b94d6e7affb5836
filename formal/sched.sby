# =============================================================================
# sched.sby : scheduler grants and starvation bound
# =============================================================================

[tasks]
cover
bmc        grants
prove      grants
wait       small
wait_tight small
wait_pdr

[options]
cover: mode cover
cover: depth 24
bmc:   mode bmc
bmc:   depth 40
prove: mode prove
small: mode prove
wait_tight: expect fail
# The trace is replayed by the Yosys simulator, which takes seconds where
# the SMT replay takes minutes
wait_tight: vcd_sim on
wait_pdr: mode prove

[engines]
cover: smtbmc yices
bmc:   abc scorr; dc2; bmc3
prove: abc scorr; dc2; pdr
small: abc scorr; dc2; pdr
wait_pdr: abc scorr; dc2; pdr

[script]
grants: read_slang -D SYNTHESIS -D YOSYS -G WAIT_CHECK=0 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# One read and one write entry in two banks, so that pdr closes S4. The
# bound of 26 is the smallest that holds, which wait_tight shows with a
# trace at 25.
wait: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -G WAIT_BOUND=26 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait_tight: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -G WAIT_BOUND=25 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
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
