# =============================================================================
# sched.sby : scheduler grants and starvation bound
# =============================================================================

[tasks]
cover
bmc        grants
prove      grants
wait       small
wait_reach small
wait_pdr
wait3       zero
wait3_cover zero
wait3_pdr   zero

[options]
cover: mode cover
cover: depth 24
bmc:   mode bmc
bmc:   depth 40
prove: mode prove
small: mode prove
wait_reach: expect fail
# The trace is replayed by the Yosys simulator, which takes seconds where
# the SMT replay takes minutes
wait_reach: vcd_sim on
wait_pdr: mode prove
# The depth exceeds the longest threshold (7) plus the bound of 50, so that
# every wait up to the bound starts and ends inside it
wait3: mode bmc
wait3: depth 58
wait3: vcd_sim on
wait3_cover: mode cover
wait3_cover: depth 58
wait3_pdr: mode prove

[engines]
cover: smtbmc yices
bmc:   abc scorr; dc2; bmc3
prove: abc scorr; dc2; pdr
small: abc scorr; dc2; pdr
wait_pdr: abc scorr; dc2; pdr
wait3: abc scorr; dc2; bmc3
wait3_cover: smtbmc yices
wait3_pdr: abc scorr; dc2; pdr

[script]
grants: read_slang -D SYNTHESIS -D YOSYS -G WAIT_CHECK=0 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# One read and one write entry in two banks, so that pdr closes S4 at the
# service bound of the harness. wait_reach must find a wait of 20 cycles, so
# that the monitor is known to count long waits.
wait: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait_reach: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -G WAIT_BOUND=20 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# Two reads and one write in two banks, at the service bound that the
# harness takes from its size. wait3_cover reaches a wait one cycle short.
wait3: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait3_cover: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -G WAIT_CHECK=0 -G WAIT_REACH=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait3_pdr: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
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
# Undefined and undriven values become 0, as the simulator replays them,
# because yosys-witness stops on a bmc3 witness that sets the free inputs
# that stand for them. The only undriven bits are reads of bank_sel_r past
# the last slot, which no slot index reaches.
zero: memory_map
zero: opt -fast
zero: setundef -zero -undriven

[files]
rtl
formal
