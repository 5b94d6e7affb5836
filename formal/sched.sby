# =============================================================================
# sched.sby : scheduler grants and starvation bound
# =============================================================================

[tasks]
cover
bmc        grants
prove      grants
wait       small
wait_reach small
wait_max   small
wait_long  small
wait_pdr
wait3       zero
wait3_cover zero
wait3_max   zero
wait3_long  zero
wait3_pdr   zero
head        zero
head_charge zero

[options]
cover: mode cover
cover: depth 24
bmc:   mode bmc
bmc:   depth 40
prove: mode prove
small: mode prove
wait_reach: expect fail
wait_long: expect fail
# The trace is replayed by the Yosys simulator, which takes seconds where
# the SMT replay takes minutes
wait_reach: vcd_sim on
wait_long: vcd_sim on
wait_pdr: mode prove
# The depth exceeds the longest threshold (7) plus the bound of 56, so that
# every wait up to the bound starts and ends inside it
wait3: mode bmc
wait3: depth 64
wait3: vcd_sim on
# The cover is an assertion that must fail, because abc bmc3 decides it
# within the task limit, where smtbmc with yices ran out of time
wait3_cover: mode bmc
wait3_cover: depth 64
wait3_cover: expect fail
wait3_cover: vcd_sim on
wait3_max: mode bmc
wait3_max: depth 58
wait3_long: mode bmc
wait3_long: depth 58
wait3_long: expect fail
wait3_long: vcd_sim on
wait3_pdr: mode prove
head: mode bmc
head: depth 30
head: vcd_sim on
head_charge: mode bmc
head_charge: depth 30
head_charge: vcd_sim on

[engines]
cover: smtbmc yices
bmc:   abc scorr; dc2; bmc3
prove: abc scorr; dc2; pdr
small: abc scorr; dc2; pdr
wait_pdr: abc scorr; dc2; pdr
wait3: abc scorr; dc2; bmc3
wait3_cover: abc scorr; dc2; bmc3
wait3_max: abc scorr; dc2; bmc3
wait3_long: abc scorr; dc2; bmc3
wait3_pdr: abc scorr; dc2; pdr
head: abc scorr; dc2; bmc3
head_charge: abc scorr; dc2; bmc3

[script]
grants: read_slang -D SYNTHESIS -D YOSYS -G WAIT_CHECK=0 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# One read and one write entry in two banks, so that pdr closes S4 at the
# service bound of the harness. wait_reach must find a wait of 20 cycles, so
# that the monitor is known to count long waits.
wait: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait_reach: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -G WAIT_BOUND=20 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# Longest wait of the same harness: none passes 24 cycles, one reaches 24
wait_max: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -G WAIT_BOUND=24 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait_long: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=1 -G WQ_SLOTS=1 -G BANKS_FV=2 -G WAIT_BOUND=23 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# Two reads and one write in two banks, at the service bound that the
# harness takes from its size. wait3_cover reaches a wait one cycle short.
wait3: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait3_cover: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -G WAIT_CHECK=0 -G WAIT_REACH=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# Longest wait of the same harness within 58 cycles: none passes 41 cycles,
# one reaches 41
wait3_max: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -G WAIT_BOUND=41 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait3_long: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -G WAIT_BOUND=40 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
wait3_pdr: read_slang -D SYNTHESIS -D YOSYS -G RQ_SLOTS=2 -G WQ_SLOTS=1 -G BANKS_FV=2 -G ENV_RULES=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# Every head of the default harness is granted within ENTRY cycles
head: read_slang -D SYNTHESIS -D YOSYS -G ENV_RULES=1 -G WAIT_CHECK=0 -G HEAD_CHECK=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
# The same, with the cycles lost to grants of other starving entries charged
# to those entries
head_charge: read_slang -D SYNTHESIS -D YOSYS -G ENV_RULES=1 -G WAIT_CHECK=0 -G HEAD_CHARGE=1 -f rtl/hz_ddr5_mc.f formal/hz_fv_sched.sv --top hz_fv_sched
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
