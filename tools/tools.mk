# Team tool commands

# Simulator run of one test, filled in by the test runner
# poppy sim compiles as it runs. A cached image saved under a second of a 9 s
# top-level run, so each run compiles for itself and no run waits for another.
SIM_BUILD_CMD =
SIM_RUN_CMD = poppy sim -F {list} --top {top} --seed {seed} --threads 1 +seed={seed} {plusargs}
SIM_REJECT =

# Elaboration check
# Synthesis lint takes no Liberty, so the macros are declared as empty modules
# written from their Liberty files.
ELAB_MACROS = $(BUILD_DIR)/elab/macros.v

$(ELAB_MACROS): $(MACRO_LIBS) | check-pdk
	@mkdir -p $(@D)
	yosys -q -p 'read_liberty -lib $(MACRO_LIBS); write_verilog -blackboxes $@.tmp'
	mv $@.tmp $@

# A read that can pass the end of an array (SV-276) leaves the netlist free to
# return any value, so the log is scanned for it and the step fails on it.
ELAB_REFUSED = SV-276

# $(call elab_cmd,list,parameters,folder)
# Print the warnings and errors, keep the exit status, then scan the log.
elab_cmd = status=0; \
	rm -f $(3)/elab.log; \
	gatesyn --run-record $(3)/record.json lint --top $(TOP) --rules chip --no-latches \
	--ours $(ELAB_MACROS) -F $(1) $(2) > $(3)/elab.log 2>&1 || status=$$?; \
	grep -v -e '^generated-by' -e '^Note:' $(3)/elab.log | head -60 || true; \
	[ $$status -eq 0 ] || exit $$status; \
	python3 tools/elab_log_check.py $(3)/elab.log $(foreach code,$(ELAB_REFUSED),--refuse $(code))

# Synthesis of one module at the slow corner
# A constraint that cannot be applied is only a warning to the tool, so it is
# made an error here.
# $(call synth_cmd,top,list,parameters,folder)
synth_cmd = gatesyn --run-record $(4)/record.json --top $(1) \
	$(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(lib)) \
	$(foreach cell,$(DONT_USE_CELLS),--dont-use '$(cell)') \
	--sdc $(SYNTH_SDC) --same-polarity --threads $(NPROC) \
	--stat $(4)/cells.txt -o $(4)/netlist.v -F $(2) $(3) > $(4)/synth.log 2>&1 && \
	{ ! grep '\[SDC-002\]' $(4)/synth.log || { echo "ERROR: constraints not applied"; false; }; }

# Timing, cell count and area of the netlist
# $(call synth_report_cmd,top,folder)
synth_report_cmd = gatesyn tools/synth_report.tcl $(1) $(2) $(SDC) $(SLOW_LIBS) $(MACRO_LIBS) \
	> $(2)/report.log 2>&1 && \
	sed -n 's/^Note: \[FLOW-040\] /estimate           /p' $(2)/synth.log >> $(2)/summary.txt

# Layout of one unit
# Synthesis for layout runs as in make synth but keeps its inner stages, which
# guide the equivalence checker, and uses PNR_THREADS threads beside the
# router's runs.
# Both stay at three, or at the CPUs that make may use where it has fewer.
PNR_THREADS ?= $(shell echo $$(( $(NPROC) < 3 ? $(NPROC) : 3 )))
PNR_CORES ?= $(PNR_THREADS)
PNR_TOOL = $(shell command -v laypnr)

# $(call pnr_synth_cmd,top,list,parameters,folder)
pnr_synth_cmd = gatesyn --run-record $(4)/record.json --top $(1) \
	$(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(lib)) \
	$(foreach cell,$(DONT_USE_CELLS),--dont-use '$(cell)') \
	--sdc $(SDC) --same-polarity --threads $(PNR_THREADS) --stages $(4)/eq/stages \
	--stat $(4)/cells.txt -o $(4)/eq/netlist.v -F $(2) $(3) > $(4)/synth.log 2>&1 && \
	{ ! grep '\[SDC-002\]' $(4)/synth.log || { echo "ERROR: constraints not applied"; false; }; }

# Skew limit of laypnr's clock tree, in ps
# Its default is a tenth of the period. On the decode scheduler's die, which
# is mostly RAM macros, that left 285 ps between the macro clock pins and the
# deepest registers, and a limit of 50 ps gave a shallower tree with fewer
# buffers and less wire. CTS_ARGS replaces the flow's own options, which
# laypnr ignores (LPN-0012).
PNR_MAX_SKEW ?= 50

# Estimates that follow extraction, for the units that syn/config.mk names
# laypnr estimates wires from the platform's layer values alone unless it is
# given the extraction rules, and on the decode scheduler those values put the
# clock tree a fifth later than extraction after routing.
PNR_ESTIMATE_TCL = $(abspath tools/layout_estimates.tcl)

# The stock flow runs on laypnr from the synthesized netlist. The netlist and
# constraints are put in place by hand and named old, so that the flow does
# not synthesize again.
# $(call pnr_layout_cmd,top,folder)
pnr_results = $(abspath $(2))/flow/results/asap7/$(1)/base
pnr_layout_cmd = mkdir -p $(call pnr_results,$(1),$(2)) && \
	cp $(2)/eq/netlist.v $(call pnr_results,$(1),$(2))/1_2_yosys.v && \
	cp $(LAYOUT_CONFIG:config.mk=layout.sdc) $(call pnr_results,$(1),$(2))/1_2_yosys.sdc && \
	/usr/bin/time -f 'layout wall time %e s' -o $(2)/layout_time.txt \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) WORK_HOME=$(abspath $(2))/flow \
	DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(2))/eq/netlist.v \
	OPENROAD_EXE=$(PNR_TOOL) NUM_CORES=$(PNR_CORES) CTS_ARGS='-max_skew $(PNR_MAX_SKEW)' \
	LAYOUT_ESTIMATE_TCL=$(PNR_ESTIMATE_TCL) \
	-o $(call pnr_results,$(1),$(2))/1_2_yosys.v -o $(call pnr_results,$(1),$(2))/1_2_yosys.sdc \
	finish > $(2)/layout.log 2>&1

# Equivalence of the routed netlist with the RTL
# The checker refuses inputs in its working folder and paths through links, so
# it runs in the real unit folder with its inputs in eq/ below it. Only exit
# status 0 is a proof. Where the reference holds an unknown value (the findings
# name x, undriven, full_case or parallel_case), synthesis was free to choose
# it, so the job lets it take any value.
# $(call pnr_equiv_cmd,top,list,parameters,folder)
PNR_EQUIV_WALL ?= 3600
pnr_equiv_cmd = gatesyn ref --top $(1) $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(lib)) \
	--findings $(4)/eq/ref.findings -o $(4)/eq/ref.v -F $(2) $(3) > $(4)/ref.log 2>&1 && \
	cp $(call pnr_results,$(1),$(4))/6_final.v $(4)/eq/routed.v && \
	{ echo "input_paths:"; \
	  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
	  echo "  - ['eq/routed.v', 'eq/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  libs=$$(printf "'%s', " $(SLOW_LIBS) $(MACRO_LIBS)); echo "liberty_files: [$${libs%, }]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(4)/eq/ref.findings && \
	    echo dont_care || echo free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['eq/stages']"; \
	  echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "report_json: 'eq/report.json'"; } > $(4)/equiv.yaml && \
	cd $$(realpath $(4)) && /usr/bin/time -f 'equivalence wall time %e s' -o equiv_time.txt \
	eqcheck --config equiv.yaml > equiv.log 2>&1

# Team tools that come with the machine and cannot be installed by the CI script
TEAM_TOOLS = poppy gatesyn

.PHONY: check-tools
check-tools:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done
	@echo "check-tools: $(TEAM_TOOLS) found"

# Gate-level simulation of a netlist
# Timing is off (-nospecify), so the cells switch at zero delay. Registers and
# RAM words start unknown, as four-state simulation leaves them.
GLS_THREADS ?= 1
# $(call gls_sim_cmd,lists,top,seed,plusargs,folder)
gls_sim_cmd = poppy sim $(foreach list,$(1),-F $(list)) --top $(2) --seed $(3) -nospecify \
	--threads $(GLS_THREADS) --build-threads $(GLS_THREADS) --cache $(5)/cache +seed=$(3) $(4)

# Cell count of a netlist, read from the synthesis statistics
# $(call synth_cell_count,folder)
synth_cell_count = awk '$$NF == "cells" { print $$1; exit }' $(1)/cells.txt
