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
# The whole-top and sequencer Verilator builds pass ten minutes on a loaded machine.
# On two CPUs the two top-level builds share them with each other and with
# lint and elab, so each can take about 2,000 s.
TEST_TIMEOUT ?= 1800
TEST_BUILD_TIMEOUT ?= 3600

# Random top-level tests at full length, outside CI
FULL_TEST_LIST ?= dv/tests_full.list
FULL_TEST_TIMEOUT ?= 7200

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
# Synthesis keeps a setup margin, and its report times the full period
SYNTH_SDC = syn/synth.sdc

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
# The benches of VERILATOR_QUICK_TOPS compile at -O0, because each of their
# runs takes a second or two. Their 22 builds then took 961 CPU seconds
# instead of 2,013 and their 59 runs 60 CPU seconds in all, while the other
# unit builds took 595 instead of 597 (make test of the unit tests, on a
# loaded machine, with two of the 22 partly from ccache). The register bench
# ran in 0.7 s instead of 0.15 s. A bench whose runs take more than a tenth
# of its build stays at -O1. The Verilator library stays at -O1 for every
# bench, so that ccache compiles it once.
# Each test run writes its own coverage file, which make coverage merges.
# Once linked, a build keeps only its executable: the precompiled headers and
# objects take about 200 MB a build, and ccache keeps the objects for the next.
# The classes of VERILATOR_O0_CLASSES compile at -O0, without the precompiled
# header, which is built at -O1. A coroutine of ndb_top_misc_tests took 316
# CPU seconds at -O1 and 40 at -O0, in one compile that held up the rest of a
# top-level build (about 850 CPU seconds over all cores), and its tests took
# about the same time at -O0. The random soft test slowed by a quarter with
# every test class at -O0, so the other classes stay at -O1.
VERILATOR_COVERAGE = --coverage-line --coverage-user
VERILATOR_QUICK_TOPS = tb_code_table tb_regs tb_escalation tb_seq tb_ingress tb_dec_sched \
	tb_out_writer tb_rebuild tb_dec_core_smoke tb_checker tb_ndb_crc tb_ndb_ram tb_ndb_fifo \
	tb_ndb_arb tb_job_tracker tb_crc_model tb_est_log2
VERILATOR_OPT_FAST = $$(case " $(VERILATOR_QUICK_TOPS) " in *" {top} "*) echo -O0;; *) echo -O1;; esac)
VERILATOR_O0_CLASSES = ndb_top_misc_tests
VERILATOR_O0_OBJECTS = $(foreach class,$(VERILATOR_O0_CLASSES),$(foreach part,0 1 2 3, \
	%$(class)__Vclpkg__$(part).o))
VERILATOR_MODEL_CMD = verilator --cc --exe --main --timing --assert -Wno-fatal \
	$(VERILATOR_COVERAGE) --x-assign unique --x-initial unique $(abspath $(WAIVERS)) \
	-F {list} --top-module {top} --Mdir {build_dir}/obj
VERILATOR_COMPILE_CMD = make -C {build_dir}/obj -f V{top}.mk \
	OPT_FAST=$(VERILATOR_OPT_FAST) OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	--eval="$(VERILATOR_O0_OBJECTS): private override OPT_FAST = -O0" \
	--eval="$(VERILATOR_O0_OBJECTS): private override VK_PCH_I_FAST =" \
	$(VERILATOR_SHARED_PCH)
# Copy the precompiled header of the fast paths for the slow paths when both
# compile at -O0, because the compiler would write the same header twice. The
# rule must not become make's default goal, so the choice is restarted after it.
VERILATOR_SHARED_PCH = --eval="\$$(if \$$(filter \$$(OPT_SLOW),\$$(OPT_FAST)),\$$(eval \
	V{top}__pch.h.slow.gch: V{top}__pch.h.fast.gch ; cp \$$\$$< \$$\$$@)\$$(eval .DEFAULT_GOAL :=))"
VERILATOR_BUILD_CMD = $(VERILATOR_MODEL_CMD) && $(VERILATOR_COMPILE_CMD) && \
	find {build_dir}/obj -type f ! -name V{top} -delete
VERILATOR_RUN_CMD = {build_dir}/obj/V{top} +seed={seed} +verilator+seed+$$(( {seed} + 1 )) \
	+verilator+rand+reset+2 +verilator+coverage+file+{dir}/coverage.dat {plusargs}
VERILATOR_REJECT = ^%Warning-(?!MULTIDRIVEN)[A-Z0-9_]+: \S*/rtl/

# Share compiled Verilator objects between tests through ccache, where present
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_MAXSIZE ?= 2G

.PHONY: help lint test test-release test-full coverage elab synth gls pnr mutants mutants-eqy formal ber-reference \
	accuracy accuracy-quick accuracy-floor accuracy-crosscheck accuracy-study soft-gain check-pdk

help:
	@echo "Targets:"
	@echo "  lint    Verilator -Wall and slang on each build, and the code table check"
	@echo "  test    every test of $(TEST_LIST) in Verilator, and those marked sim in the"
	@echo "          simulator too. TESTS=\"a b\" runs a subset, JOBS=n runs n at a time,"
	@echo "          TEST_TIMEOUT=s limits each run (default $(TEST_TIMEOUT) s) and"
	@echo "          TEST_BUILD_TIMEOUT=s each build (default $(TEST_BUILD_TIMEOUT) s). After the"
	@echo "          seed in the list: sim, only=sim, release=sim, timeout=s, known_issue, and"
	@echo "          plusargs"
	@echo "  test-release  the simulator runs of the tests marked release=sim (the top-level"
	@echo "          tests of each feature), outside CI; TESTS and JOBS as for test"
	@echo "  test-full  the random top-level tests of $(FULL_TEST_LIST) at full length in"
	@echo "          Verilator, on their listed seeds and three more, outside CI; TESTS and"
	@echo "          JOBS as for test, FULL_TEST_TIMEOUT=s (default $(FULL_TEST_TIMEOUT) s)"
	@echo "  coverage  line and branch coverage of the shipped RTL in each build, from the"
	@echo "          Verilator runs of the last make test, at least 90% each, and every"
	@echo "          cover point hit; exclusions in $(COVERAGE_EXCLUSIONS)"
	@echo "  elab    synthesis lint of each build: no latch, loop, undriven or multiply"
	@echo "          driven net"
	@echo "  synth   synthesis of UNIT (default $(TOP)) from FILES (default $(LIST_large))"
	@echo "          at the slow corner, report in $(BUILD_DIR)/synth/UNIT"
	@echo "  gls     synthesis of the small build's top, then the netlist in the simulator from"
	@echo "          an unknown state without timing: the reset check (GLS_RESET_CYCLES) and"
	@echo "          the top tests GLS_TESTS (default $(GLS_TESTS)), logs in $(BUILD_DIR)/gls"
	@echo "  pnr     synthesis, layout and equivalence of UNIT, or of every unit of PNR_UNITS"
	@echo "          when UNIT is the top, reports in $(BUILD_DIR)/pnr/UNIT"
	@echo "  mutants one-line RTL faults of the units in CI, each on a copy against its test;"
	@echo "          MUTANTS=\"--id n --unit u\" picks others"
	@echo "  mutants-eqy  the equivalence proofs of the rows said to be equivalent"
	@echo "  formal  the proofs of formal/ (PROOFS=\"a b\" runs a subset), each unbounded or to"
	@echo "          its stated depth; an undecided proof or one past FORMAL_TIMEOUT s fails"
	@echo "  ber-reference  the read windows of 3-level and 4-level reads, and for the 4 KiB"
	@echo "          and the 2 KiB code the raw error rate at which the floating-point decoder"
	@echo "          corrects all 500 codewords of 3-level reads (several minutes)"
	@echo "  accuracy  the decoder core in Verilator on the 500 codewords at the reference"
	@echo "          rate with 3-level and 4-level input in both check-node modes, against the"
	@echo "          accuracy targets, in JOBS processes (a codeword that fails takes about"
	@echo "          2 CPU-seconds)"
	@echo "  accuracy-quick  the same on the first 50 codewords, against the 98% target only"
	@echo "  accuracy-floor  the decoder core in Verilator on 1,000 codewords of seed 5 at"
	@echo "          0.0120 and 0.0100 with 3-level and 4-level input in both modes; fails"
	@echo "          unless the corrected mode corrects every codeword"
	@echo "  soft-gain  the largest raw error rate with 95% of the 500 codewords corrected, for"
	@echo "          hard, 3-level and 4-level input, against the soft-gain targets; each"
	@echo "          bisection step decodes up to 500 codewords. GAIN_INPUTS limits the inputs"
	@echo "          and then fails, since a ratio or a comparison is not known"
	@echo "  neighbor-gain  the coupled channel model's self-test, then the largest raw error"
	@echo "          rate with 95% of the 500 codewords corrected on the coupled channel, with"
	@echo "          the plain 3-level table and with the neighbor table, against the"
	@echo "          neighbor-gain target; each bisection step decodes up to 500 codewords"
	@echo "  accuracy-crosscheck  the decoder core in Verilator against the fixed-point model"
	@echo "          on 50 codewords of seed 4 at four points (3-level input at 0.0156 and"
	@echo "          0.0140, 4-level input at 0.0156, hard input at 0.0040) in both modes,"
	@echo "          every word's result compared (ARITHMETIC=study, the default, or"
	@echo "          before-study without the 4-level point)"
	@echo "  accuracy-study  the fixed-point finalists of the accuracy study on 50 codewords"
	@echo "          of each training seed at the reference rate with 3-level and 4-level"
	@echo "          input, the floor check of the corrected finalists on 500 of each seed"
	@echo "          at 0.0120 and 0.0100, and the choice (STUDY_SWEEP=yes first prunes every"
	@echo "          candidate again)"
	@echo "  help    this list"
	@echo "Builds: $(BUILDS). Tool commands are in tools/tools.mk."

# Lint
LINT_TARGETS = $(addprefix lint-,$(BUILDS))
.PHONY: $(LINT_TARGETS) lint-sva lint-code-table lint-regs-header

lint: $(LINT_TARGETS) lint-sva lint-code-table lint-regs-header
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
	@echo "lint: code table against its generator"
	python3 $(CODE_TABLE_GEN) --check

lint-regs-header:
	@echo "lint: register header against the interface specification"
	python3 sw/check_regs_header.py

# Tests
RUN_TESTS = python3 dv/run_tests.py --jobs $(JOBS) --tests "$(TESTS)" --default verilator \
	--build-timeout $(TEST_BUILD_TIMEOUT) \
	--sim sim '$(SIM_BUILD_CMD)' '$(SIM_RUN_CMD)' '$(SIM_REJECT)' \
	--sim verilator '$(VERILATOR_BUILD_CMD)' '$(VERILATOR_RUN_CMD)' '$(VERILATOR_REJECT)'

test:
	@echo "test: $(TEST_LIST), logs in $(BUILD_DIR)/tests"
	@$(RUN_TESTS) --list $(TEST_LIST) --out $(BUILD_DIR)/tests --timeout $(TEST_TIMEOUT)

# Simulator runs of the top-level tests, outside CI
# These runs are marked release=sim in the list. They took about 1,100 CPU
# seconds of a CI run pinned to two CPUs, which did not then fit its time.
test-release:
	@echo "test-release: simulator runs marked release in $(TEST_LIST), logs in $(BUILD_DIR)/tests-release"
	@$(RUN_TESTS) --release --list $(TEST_LIST) --out $(BUILD_DIR)/tests-release --timeout $(TEST_TIMEOUT)

# Full-length runs build without coverage, because make coverage reads make test's runs alone
test-full: VERILATOR_COVERAGE =
test-full:
	@echo "test-full: $(FULL_TEST_LIST), logs in $(BUILD_DIR)/tests-full"
	@$(RUN_TESTS) --list $(FULL_TEST_LIST) --out $(BUILD_DIR)/tests-full --timeout $(FULL_TEST_TIMEOUT)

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

# Gate-level simulation of the small build
# The netlist comes from the same synthesis as make synth, and is simulated
# with the cell models and the RAM macro models, without timing, from an
# unknown state. The top is renamed so that dv/gls/ndb_top.sv can stand in
# for the RTL top under its own name.
GLS_DIR = $(BUILD_DIR)/gls
GLS_SYNTH_DIR = $(GLS_DIR)/synth
GLS_NETLIST = $(GLS_DIR)/netlist.v
GLS_NETLIST_LIST = $(GLS_DIR)/netlist.f
GLS_PARAMS_LIST = $(GLS_DIR)/params.f
GLS_TESTS ?= hard_one
GLS_SEED ?= 2
GLS_RESET_CYCLES ?= 1 8
GLS_TIMEOUT ?= 3600
GLS_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f') $(SDC) $(SYNTH_SDC)
GLS_RESET_TARGETS = $(addprefix gls-reset-,$(GLS_RESET_CYCLES))
GLS_TOP_TARGETS = $(addprefix gls-top-,$(GLS_TESTS))

.PHONY: gls-netlist gls-top gls-reset $(GLS_RESET_TARGETS) $(GLS_TOP_TARGETS)

gls: gls-reset gls-top
	@echo "gls: passed"

gls-netlist: $(GLS_NETLIST_LIST) $(GLS_PARAMS_LIST)

$(GLS_NETLIST): $(GLS_SOURCES) | check-pdk
	@rm -rf $(GLS_SYNTH_DIR)
	@mkdir -p $(GLS_SYNTH_DIR)
	@echo "gls: synthesis of $(TOP) from $(LIST_small), log in $(GLS_SYNTH_DIR)/synth.log"
	@start=$$(date +%s); \
	$(call synth_cmd,$(TOP),$(LIST_small),$(PARAMS_small),$(GLS_SYNTH_DIR)) || \
		{ tail -20 $(GLS_SYNTH_DIR)/synth.log; exit 1; }; \
	echo "gls: synthesis took $$(( $$(date +%s) - start )) s"
	@cells=$$($(call synth_cell_count,$(GLS_SYNTH_DIR))); \
	[ -n "$$cells" ] || { echo "ERROR: no cell count in $(GLS_SYNTH_DIR)"; exit 1; }; \
	echo "gls: $$cells cells"
	@sed 's/^\(module[[:space:]]\+\)$(TOP)\([[:space:]]*(\)/\1$(TOP)_netlist\2/' \
		$(GLS_SYNTH_DIR)/netlist.v > $@.tmp
	@[ "$$(grep -c '^module[[:space:]]\+$(TOP)_netlist[[:space:]]*(' $@.tmp)" = 1 ] || \
		{ echo "ERROR: no single module $(TOP) in $(GLS_SYNTH_DIR)/netlist.v"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@
	@echo "gls: netlist in $@"

$(GLS_NETLIST_LIST): $(GLS_NETLIST)
	@[ -n "$(GLS_CELL_MODELS)" ] && ls $(GLS_CELL_MODELS) > /dev/null || \
		{ echo "ERROR: cell models not found in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	@{ echo $(abspath $(GLS_NETLIST)); \
	  for model in $(GLS_CELL_MODELS); do echo $$model; done; \
	  echo -F $(abspath rtl/ndb_sim_macros.f); } > $@

# The top test takes the small build's parameters as the RTL run does
$(GLS_PARAMS_LIST): $(LIST_small)
	@mkdir -p $(@D)
	@grep -e '^-G' $< > $@ || { echo "ERROR: no parameters in $<"; exit 1; }

gls-reset: $(GLS_RESET_TARGETS)

$(GLS_RESET_TARGETS): gls-reset-%: $(GLS_NETLIST_LIST)
	@mkdir -p $(GLS_DIR)/reset_$*
	@echo "gls: reset check, reset held $* cycles, log in $(GLS_DIR)/reset_$*/run.log"
	@$(call gls_run,dv/gls/reset.f $(GLS_NETLIST_LIST),tb_gls_reset,$(GLS_SEED),+reset_cycles=$*,$(GLS_DIR)/reset_$*)

gls-top: $(GLS_TOP_TARGETS)

$(GLS_TOP_TARGETS): gls-top-%: $(GLS_NETLIST_LIST) $(GLS_PARAMS_LIST)
	@mkdir -p $(GLS_DIR)/top_$*
	@echo "gls: top test $*, seed $(GLS_SEED), log in $(GLS_DIR)/top_$*/run.log"
	@$(call gls_run,dv/gls/top_small.f $(GLS_PARAMS_LIST) $(GLS_NETLIST_LIST),tb_top,$(GLS_SEED),+test=$*,$(GLS_DIR)/top_$*)

# Run one netlist simulation, time it and require its pass line
# $(call gls_run,lists,top,seed,plusargs,folder)
gls_run = start=$$(date +%s); status=0; \
	timeout $(GLS_TIMEOUT) $(call gls_sim_cmd,$(1),$(2),$(3),$(4),$(5)) > $(5)/run.log 2>&1 || status=$$?; \
	echo "gls: $(2) ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	[ $$status -ne 124 ] || echo "ERROR: stopped after $(GLS_TIMEOUT) s"; \
	[ $$status -eq 0 ] && grep -q '^TEST PASSED' $(5)/run.log || \
		{ tail -30 $(5)/run.log; echo "ERROR: $(2) failed, log in $(5)/run.log"; exit 1; }; \
	grep -h -e '^TEST PASSED' $(5)/run.log

# Layout of one unit at a time
# The whole build is far too large to place at once, so every unit is laid
# out on its own from syn/config.mk and syn/layout.sdc. The estimator is laid
# out by its parts, and the decoder core whole. The core's parts can still be
# laid out one by one with UNIT.
PNR_UNITS ?= ndb_ingress ndb_llr_mapper ndb_dec_sched ndb_sequencer \
	ndb_est_stats ndb_est_count ndb_est_llr \
	ndb_checker ndb_rebuild ndb_out_writer ndb_regs ndb_escalation \
	ndb_dec_core
PNR_DIR = $(BUILD_DIR)/pnr/$(UNIT)
LAYOUT_CONFIG = syn/config.mk
LAYOUT_CHECK = python3 syn/check_layout.py

ifeq ($(UNIT),$(TOP))
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit || status=1; \
	done; \
	exit $${status:-0}
else
pnr: | check-pdk
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/eq
	@echo "pnr: synthesis of $(UNIT), log in $(PNR_DIR)/synth.log"
	@$(call pnr_synth_cmd,$(UNIT),$(FILES),$(SYNTH_PARAMS),$(PNR_DIR)) || \
		{ tail -20 $(PNR_DIR)/synth.log; exit 1; }
	@echo "pnr: layout of $(UNIT), log in $(PNR_DIR)/layout.log"
	@$(call pnr_layout_cmd,$(UNIT),$(PNR_DIR)) || \
		{ tail -30 $(PNR_DIR)/layout.log; exit 1; }
	@echo "pnr: checking the layout reports"
	@$(LAYOUT_CHECK) --design $(UNIT) --flow $(PNR_DIR)/flow --out $(PNR_DIR)/layout_summary.txt
	@echo "pnr: equivalence of the routed netlist, log in $(PNR_DIR)/equiv.log"
	@$(call pnr_equiv_cmd,$(UNIT),$(FILES),$(SYNTH_PARAMS),$(PNR_DIR)) || \
		{ tail -30 $(PNR_DIR)/equiv.log; exit 1; }
	@echo "pnr: $(UNIT) passed"
endif

# Mutants
# Modules are kept apart in the C++ (-fno-inline), so that a one-line fault
# usually changes the C++ of its own module only. Each unmutated build keeps
# its objects until its rows are done. A row's model is written to a scratch
# folder, and only its files whose contents differ are copied over a copy of
# the unmutated build, so make recompiles those alone and keeps the
# precompiled header unless a module header changed. The 17 sequencer rows
# took 980 CPU seconds instead of 1,331, and the 22 register and escalation
# rows 358 instead of 485, or 250 with the shared precompiled header, with
# every verdict unchanged (make mutants on a loaded machine). A fault that
# leaves a signal unread removes it from its module header, so every object
# compiles again, and such rows still take most of the time.
# The model is compiled at the level of make test, -O0 for the benches of
# VERILATOR_QUICK_TOPS and -O1 for the others. At -O0 the mapper, estimator
# and decoder core tests ran 7 to 15 times slower than at -O1 (llr_mapper 70
# CPU seconds), so the 27 rows of those units and their 5 unmutated builds
# took 847 CPU seconds at -O1 instead of 1,025 at -O0, with every verdict
# unchanged (make mutants MUTANTS="--unit mapper --unit estimator --unit
# core", JOBS=3, on a shared machine).
MUTANTS ?= --ci
MUTANT_MODEL_CMD = $(subst --top-module,-fno-inline --top-module,$(VERILATOR_MODEL_CMD))
# Mutant builds leave coverage out, because no figure is taken from them
mutants: VERILATOR_COVERAGE =
mutants:
	@python3 scripts/mutants/run.py $(MUTANTS) --out $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  --model-cmd '$(MUTANT_MODEL_CMD)' --compile-cmd '$(VERILATOR_COMPILE_CMD)' \
	  --run-cmd '$(VERILATOR_RUN_CMD)'

# Equivalence proofs of the rows said to be equivalent, from seconds to minutes each
mutants-eqy:
	@python3 scripts/mutants/run.py --eqy $(MUTANTS) --out $(BUILD_DIR)/mutants --jobs $(JOBS) \
	  --model-cmd '' --compile-cmd '' --run-cmd ''

# Formal proofs
formal:
	@python3 formal/run_proofs.py --out $(BUILD_DIR)/formal --timeout $(FORMAL_TIMEOUT) \
	  --jobs $(JOBS) $(PROOFS)

# Floating-point yardstick for the accuracy targets
ber-reference:
	@python3 dv/models/ldpc_numpy.py --windows
	@python3 dv/models/ldpc_numpy.py --find-ber --jobs $(JOBS)
	@python3 dv/models/ldpc_numpy.py --find-ber --code 2k --jobs $(JOBS)

# Decoder core accuracy in Verilator, words and build in $(BUILD_DIR)/acc
# GAIN_INPUTS limits soft-gain to some inputs, which leaves a ratio or comparison unknown
GAIN_INPUTS ?= hard 3-level 4-level
ACC_RUN = python3 dv/acc/run_acc.py --build-dir $(BUILD_DIR)/acc --jobs $(JOBS) \
	--build-cmd '$(VERILATOR_BUILD_CMD)'

# The accuracy runs count no coverage
accuracy accuracy-quick accuracy-floor soft-gain: VERILATOR_COVERAGE =

accuracy:
	@$(ACC_RUN) accuracy

accuracy-quick:
	@$(ACC_RUN) accuracy-quick

accuracy-floor:
	@$(ACC_RUN) accuracy-floor

soft-gain:
	@$(ACC_RUN) soft-gain --inputs $(GAIN_INPUTS)

.PHONY: neighbor-gain
neighbor-gain: VERILATOR_COVERAGE =
neighbor-gain:
	@python3 dv/models/coupled_channel.py --selftest
	@$(ACC_RUN) neighbor-gain

# Decoder core against the fixed-point model on codewords of seed 4
# ARITHMETIC=before-study checks a core built before the accuracy study
ARITHMETIC ?= study
accuracy-crosscheck:
	@python3 dv/acc/crosscheck_model.py --build-dir $(BUILD_DIR)/acc --jobs $(JOBS) \
		--build-cmd '$(VERILATOR_BUILD_CMD)' --arithmetic $(ARITHMETIC)

# Fixed-point candidates compared on the training seeds 2 and 3
# STUDY_SWEEP=yes prunes every candidate again before the final comparison
STUDY_SWEEP ?= no
accuracy-study:
	@python3 dv/models/ldpc_fixed.py --selftest
	@python3 dv/models/accuracy_study.py --out $(BUILD_DIR)/study --jobs $(JOBS) \
		$(if $(filter yes,$(STUDY_SWEEP)),--sweep)
