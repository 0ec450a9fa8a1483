# Nouadhibou-LDPC make targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD_DIR ?= build
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(NPROC)

# Builds and their file lists
# PARAMS_<build> adds top-level parameters on the command line (-GNAME=VALUE)
# for a tool that does not take them from the list.
BUILDS = large small
TOP = ndb_top
LIST_large ?= rtl/ndb_large.f
LIST_small ?= rtl/ndb_small.f
PARAMS_large ?=
PARAMS_small ?=
SVA_LIST ?= rtl/ndb_sva.f
WAIVERS = rtl/lint_waivers.vlt
CODE_TABLE_GEN = rtl/pkg/gen_code_table.py

# Tests
TEST_LIST ?= dv/tests.list
TESTS ?=
# The whole-top and sequencer Verilator builds pass ten minutes on a loaded machine
TEST_TIMEOUT ?= 1800

# Coverage of the Verilator runs of the last make test
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt

# Formal proofs, each limited to FORMAL_TIMEOUT seconds
PROOFS ?=
FORMAL_TIMEOUT ?= 1800

# Synthesis of one module
UNIT ?= $(TOP)
FILES ?= $(LIST_large)
SYNTH_PARAMS ?= $(if $(filter $(FILES),$(LIST_large)),$(PARAMS_large),$(if $(filter $(FILES),$(LIST_small)),$(PARAMS_small)))
SDC = syn/ndb.sdc

include syn/asap7.mk
include tools/tools.mk

# Verilator test build and run, filled in by the test runner
# Warnings are not fatal here because testbench code may raise them. Any
# warning on a design file still fails the run, and the lint target holds the
# design to -Wall. MULTIDRIVEN is let pass because a testbench force on a
# design register is reported at the register.
# The C++ is compiled by a make of its own, which takes its jobs from the
# runner's job server, at -O1 and its slow paths at -O0, because that built the
# unit tests in about two thirds of the time of the default -Os and ran them no
# slower.
VERILATOR_BUILD_CMD = verilator --cc --exe --main --timing --assert -Wno-fatal \
	--coverage-line --coverage-user --x-assign unique --x-initial unique $(abspath $(WAIVERS)) \
	-F {list} --top-module {top} --Mdir {build_dir}/obj && \
	make -C {build_dir}/obj -f V{top}.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_RUN_CMD = {build_dir}/obj/V{top} +seed={seed} +verilator+seed+$$(( {seed} + 1 )) \
	+verilator+rand+reset+2 +verilator+coverage+file+{dir}/coverage.dat {plusargs}
VERILATOR_REJECT = ^%Warning-(?!MULTIDRIVEN)[A-Z0-9_]+: \S*/rtl/

# Share compiled Verilator objects between tests through ccache, where present
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

.PHONY: help lint test coverage elab synth mutants formal ber-reference accuracy accuracy-quick \
	soft-gain check-pdk

help:
	@echo "Targets:"
	@echo "  lint    Verilator -Wall and slang on each build, and the code table check"
	@echo "  test    every test of $(TEST_LIST) in Verilator, and those marked sim in the"
	@echo "          simulator too. TESTS=\"a b\" runs a subset, JOBS=n runs n at a time,"
	@echo "          TEST_TIMEOUT=s limits each build and run (default $(TEST_TIMEOUT) s). After the"
	@echo "          seed in the list: sim, only=sim, timeout=s, known_issue, and plusargs"
	@echo "  coverage  line and branch coverage of the shipped RTL in each build, from the"
	@echo "          Verilator runs of the last make test, at least 90% each, and every"
	@echo "          cover point hit; exclusions in $(COVERAGE_EXCLUSIONS)"
	@echo "  elab    synthesis lint of each build: no latch, loop, undriven or multiply"
	@echo "          driven net"
	@echo "  synth   synthesis of UNIT (default $(TOP)) from FILES (default $(LIST_large))"
	@echo "          at the slow corner, report in $(BUILD_DIR)/synth/UNIT"
	@echo "  mutants one-line RTL faults of the units in CI, each on a copy against its test"
	@echo "  formal  the proofs of formal/ (PROOFS=\"a b\" runs a subset), each unbounded or to"
	@echo "          its stated depth; an undecided proof or one past FORMAL_TIMEOUT s fails"
	@echo "  ber-reference  the read windows, and the raw error rate at which the"
	@echo "          floating-point decoder corrects all 500 codewords of 3-level reads"
	@echo "          (several minutes)"
	@echo "  accuracy  the decoder core in Verilator on the 500 codewords at the reference"
	@echo "          rate in both check-node modes, against the accuracy targets, in JOBS"
	@echo "          processes (a codeword that fails takes about 2 CPU-seconds)"
	@echo "  accuracy-quick  the same on the first 50 codewords, against the 98% target only"
	@echo "  soft-gain  the largest raw error rate with 95% of the 500 codewords corrected, for"
	@echo "          hard and for 3-level input, against the soft-gain target; each bisection"
	@echo "          step decodes up to 500 codewords. GAIN_INPUTS=hard or 3-level measures"
	@echo "          one input only and then fails, since no ratio is known"
	@echo "  help    this list"
	@echo "Builds: $(BUILDS). Tool commands are in tools/tools.mk."

# Lint
LINT_TARGETS = $(addprefix lint-,$(BUILDS))
.PHONY: $(LINT_TARGETS) lint-sva lint-code-table

lint: $(LINT_TARGETS) lint-sva lint-code-table
	@echo "lint: passed"

$(LINT_TARGETS): lint-%:
	@mkdir -p $(BUILD_DIR)/lint/$*
	@echo "lint: Verilator on the $* build"
	verilator --lint-only -Wall --Mdir $(BUILD_DIR)/lint/$* $(WAIVERS) -F $(LIST_$*) \
		$(PARAMS_$*) --top-module $(TOP)
	@echo "lint: slang on the $* build"
	slang --quiet -Werror --top $(TOP) -F $(LIST_$*) $(PARAMS_$*)

# Parse the assertion checkers with the large build
lint-sva:
	@if [ -f $(SVA_LIST) ]; then \
		echo "lint: slang on the large build with $(SVA_LIST)"; \
		slang --quiet -Werror --top $(TOP) -F $(LIST_large) $(PARAMS_large) -F $(SVA_LIST); \
	else \
		echo "lint: $(SVA_LIST) not present, assertion checkers not parsed"; \
	fi

lint-code-table:
	@if [ -f $(CODE_TABLE_GEN) ]; then \
		echo "lint: code table against its generator"; \
		python3 $(CODE_TABLE_GEN) --check; \
	fi

# Tests
test:
	@echo "test: $(TEST_LIST), logs in $(BUILD_DIR)/tests"
	@python3 dv/run_tests.py --list $(TEST_LIST) --out $(BUILD_DIR)/tests --jobs $(JOBS) \
		--timeout $(TEST_TIMEOUT) --tests "$(TESTS)" --default verilator \
		--sim sim '$(SIM_BUILD_CMD)' '$(SIM_RUN_CMD)' '$(SIM_REJECT)' \
		--sim verilator '$(VERILATOR_BUILD_CMD)' '$(VERILATOR_RUN_CMD)' '$(VERILATOR_REJECT)'

# Coverage
coverage:
	@echo "coverage: Verilator runs in $(BUILD_DIR)/tests, merged in $(BUILD_DIR)/coverage"
	@python3 dv/coverage.py --list $(TEST_LIST) --runs $(BUILD_DIR)/tests --out $(BUILD_DIR)/coverage \
		--exclusions $(COVERAGE_EXCLUSIONS) \
		$(foreach build,$(BUILDS),--build $(build)=$(LIST_$(build)))

# Synthesis lint
ELAB_TARGETS = $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)
	@echo "elab: passed"

$(ELAB_TARGETS): elab-%: $(ELAB_MACROS)
	@mkdir -p $(BUILD_DIR)/elab/$*
	@echo "elab: $* build, log in $(BUILD_DIR)/elab/$*/elab.log"
	@$(call elab_cmd,$(LIST_$*),$(PARAMS_$*),$(BUILD_DIR)/elab/$*)

# Synthesis
SYNTH_DIR = $(BUILD_DIR)/synth/$(UNIT)

synth: | check-pdk
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(UNIT) from $(FILES), log in $(SYNTH_DIR)/synth.log"
	@$(call synth_cmd,$(UNIT),$(FILES),$(SYNTH_PARAMS),$(SYNTH_DIR)) || \
		{ tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@echo "synth: timing the netlist"
	@$(call synth_report_cmd,$(UNIT),$(SYNTH_DIR)) || \
		{ tail -20 $(SYNTH_DIR)/report.log; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

check-pdk:
	@[ -d "$(ASAP7_LIB_DIR)" ] || \
		{ echo "ERROR: ASAP7 libraries not found in '$(ASAP7_LIB_DIR)' (set FLOW_HOME or ASAP7_DIR)"; exit 1; }
	@[ -n "$(MACRO_LIBS)" ] || { echo "ERROR: no RAM macro Liberty in $(ASAP7_LIB_DIR)"; exit 1; }

# Mutants
mutants:
	@echo "mutants: rows in CI from dv/mutants.csv, work in $(BUILD_DIR)/mutants"
	@python3 scripts/mutants/run.py --ci --build-dir $(BUILD_DIR) --jobs $(JOBS)

# Formal proofs
formal:
	@echo "formal: proofs of formal/, work in $(BUILD_DIR)/formal"
	@python3 formal/run_proofs.py --out $(BUILD_DIR)/formal --timeout $(FORMAL_TIMEOUT) $(PROOFS)

# Floating-point yardstick for the accuracy targets
ber-reference:
	@python3 dv/models/ldpc_numpy.py --windows
	@python3 dv/models/ldpc_numpy.py --find-ber --jobs $(JOBS)

# Decoder core accuracy in Verilator, words and build in $(BUILD_DIR)/acc
# GAIN_INPUTS limits soft-gain to one input, which measures no ratio
GAIN_INPUTS ?= hard 3-level
ACC_RUN = python3 dv/acc/run_acc.py --build-dir $(BUILD_DIR)/acc --jobs $(JOBS) \
	--build-cmd '$(VERILATOR_BUILD_CMD)'

accuracy:
	@$(ACC_RUN) accuracy

accuracy-quick:
	@$(ACC_RUN) accuracy-quick

soft-gain:
	@$(ACC_RUN) soft-gain --inputs $(GAIN_INPUTS)
