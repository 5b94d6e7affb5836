# =============================================================================
# Makefile : lint, elaboration, simulation, coverage, proofs and layout
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
RTL_F      := rtl/hz_ddr5_mc.f
TOP        := hz_ddr5_mc
VERILATOR  ?= verilator
CORES      := $(shell nproc)
# Jobs of a build outside make test, such as a mutant's, of which up to
# CORES run at once
JOBS       ?= $(shell echo $$(( $(CORES) > 4 ? $(CORES) / 4 : ($(CORES) > 1 ? 2 : 1) )))
# The C++ compiles of every simulation build in make test draw on the job
# server of that make, so its job count, not JOBS or TOP_JOBS, bounds them.
# It is the core count, and the top-level build, which takes longest with its
# tests, starts first.
TOP_JOBS   ?= $(CORES)

VFLAGS     := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique \
              -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
              -MAKEFLAGS "-f $(abspath scripts/sim_build.mk)"

# The test binaries carry line, branch and cover-point coverage, so that one
# build and one run serve both make test and make coverage
COVERAGE   ?= 1
COV_DIR     = $(abspath $(BUILD))/coverage
ifeq ($(COVERAGE),1)
COV_FLAGS  := --coverage-line --coverage-user
RUNNER     := .run
else
COV_FLAGS  :=
RUNNER     :=
endif

# The hz_bank_timing testbench compiles to one very large function, which
# takes over an hour with coverage, so that unit test runs without it. The
# top-level tests give the coverage of hz_bank_timing.
NOCOV_UNITS := hz_bank_timing
unit_cov     = $(if $(filter $(1),$(NOCOV_UNITS)),,$(COV_FLAGS))
unit_runner  = $(if $(filter $(1),$(NOCOV_UNITS)),,$(RUNNER))
export HZ_COV_DIR = $(COV_DIR)/data

# Mutant builds differ from the test builds in one module, so a shared
# compiler cache lets them recompile only the files of that module
export OBJCACHE   ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

UNITS      := $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f)))

# slang waivers. The unused_* sinks exist for Verilator's UNUSED check, package
# constants also serve the testbenches and the register header, and the only
# unused ports are the AXI attributes that the top ignores by definition, which
# Verilator -Wall still checks module by module.
SLANG_WAIVERS := -Wno-unused-but-set-variable -Wno-unused-package-parameter -Wno-unused-port
ELAB_CHECKS = tee -q -o $(BUILD)/elab/latches.txt select -list t:\$$dlatch t:\$$adlatch \
              t:\$$dlatchsr t:\$$sr; tee -o $(BUILD)/elab/check.txt check -noinit

.PHONY: all lint elab test test-unit test-top top-bin test-top-small top-small-bin coverage model formal synth pnr mutants clean

all: lint elab test

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP) rtl/hz_lint.vlt
	slang -f $(RTL_F) --top $(TOP) -Weverything -Werror $(SLANG_WAIVERS)
	$(VERILATOR) --lint-only -Wall -DHZ_REDUCED -f $(RTL_F) --top-module $(TOP) rtl/hz_lint.vlt
	slang -DHZ_REDUCED -f $(RTL_F) --top $(TOP) -Weverything -Werror $(SLANG_WAIVERS)

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "script syn/elab.ys; $(ELAB_CHECKS)"
	python3 scripts/check_elab.py $(BUILD)/elab

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test:
	rm -rf $(BUILD)/results $(COV_DIR)
	mkdir -p $(HZ_COV_DIR)
	$(MAKE) --no-print-directory -k -j $(CORES) test-top test-top-small test-unit; \
	python3 scripts/summary.py $(BUILD)/results

test-unit: $(addprefix unit-,$(UNITS))

unit-%:
	mkdir -p $(BUILD)/unit/$* $(BUILD)/results $(HZ_COV_DIR)
	$(VERILATOR) $(VFLAGS) -j $(JOBS) $(call unit_cov,$*) -Mdir $(BUILD)/unit/$*/obj -f $(RTL_F) \
	  -f dv/unit/$*/tb.f --top-module tb_$* -o tb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; echo "FAIL unit_$*_build" > $(BUILD)/results/unit_$*.txt; exit 1; }
	cp scripts/cov_run.sh $(BUILD)/unit/$*/obj/tb_$*.run
	bash dv/unit/$*/run.sh $(BUILD)/unit/$*/obj/tb_$*$(call unit_runner,$*) $(BUILD)/results/unit_$*.txt

test-top: top-bin
	mkdir -p $(HZ_COV_DIR)
	bash dv/tb/run.sh $(BUILD)/top/obj/tb_top$(RUNNER) $(BUILD)/results/top.txt

top-bin:
	mkdir -p $(BUILD)/top $(BUILD)/results
	$(VERILATOR) $(VFLAGS) -j $(TOP_JOBS) $(COV_FLAGS) -Mdir $(BUILD)/top/obj -f $(RTL_F) -f dv/tb/tb.f -f dv/cov/hz_cov.f \
	  --top-module tb_top -o tb_top > $(BUILD)/top/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top/build.log; echo "FAIL top_build" > $(BUILD)/results/top.txt; exit 1; }
	cp scripts/cov_run.sh $(BUILD)/top/obj/tb_top.run

# The small build (HZ_REDUCED) runs the few tests of dv/tb/small_build.list.
# It carries no coverage, so that make coverage reads the full-size build only.
test-top-small: top-small-bin
	LISTS=dv/tb/small_build.list bash dv/tb/run.sh $(BUILD)/top_small/obj/tb_top \
	  $(BUILD)/results/top_small.txt

top-small-bin:
	mkdir -p $(BUILD)/top_small $(BUILD)/results
	$(VERILATOR) $(VFLAGS) -j $(TOP_JOBS) +define+HZ_REDUCED -Mdir $(BUILD)/top_small/obj \
	  -f $(RTL_F) -f dv/tb/tb.f --top-module tb_top -o tb_top > $(BUILD)/top_small/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top_small/build.log; echo "FAIL top_small_build" > $(BUILD)/results/top_small.txt; exit 1; }

# -----------------------------------------------------------------------------
# Coverage of the last make test run
# -----------------------------------------------------------------------------
coverage:
	@test "$(COVERAGE)" = 1 || { echo "FAIL coverage: needs COVERAGE=1"; exit 1; }
	@test -d $(HZ_COV_DIR) || $(MAKE) --no-print-directory test
	ls $(HZ_COV_DIR)/*.dat > /dev/null
	verilator_coverage --write $(COV_DIR)/merged.dat $(HZ_COV_DIR)/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log
	python3 scripts/coverage.py $(COV_DIR)/merged.dat dv/cov/exclusions.txt $(COV_DIR)/report.txt

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
model:
	bash model/run.sh $(BUILD)/model

formal:
	bash formal/run.sh $(BUILD)/formal

# -----------------------------------------------------------------------------
# Synthesis and mutants
# -----------------------------------------------------------------------------
synth:
	bash syn/run_synth.sh $(BUILD)/synth

pnr:
	bash syn/run_pnr.sh $(BUILD)/pnr

mutants:
	bash dv/mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
