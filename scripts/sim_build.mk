# =============================================================================
# sim_build.mk : optimization of the testbench coroutines
# =============================================================================
# Read by the make of each Verilator build after the generated makefile. The
# initial block of a testbench becomes one coroutine with every test task
# inlined, up to 370,000 lines, and GCC takes over an hour to compile it at
# -O1 on a loaded machine. A file over 4 MB that defines a coroutine is
# compiled at -O0 instead. It then cannot use the PCH of the -O1 files, and it
# reads the headers itself rather than wait for the -O0 PCH, because make
# would start it only after every other file. The design stays at -O1.
TB_BIG_OBJS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M \
                 -exec grep -l '^VlCoroutine .* {$$' {} +))

$(TB_BIG_OBJS): override OPT_FAST := $(OPT_SLOW)
$(TB_BIG_OBJS): override VK_PCH_I_FAST :=
