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
	--sdc $(SDC) --same-polarity --threads $(NPROC) \
	--stat $(4)/cells.txt -o $(4)/netlist.v -F $(2) $(3) > $(4)/synth.log 2>&1 && \
	{ ! grep '\[SDC-002\]' $(4)/synth.log || { echo "ERROR: constraints not applied"; false; }; }

# Timing, cell count and area of the netlist
# $(call synth_report_cmd,top,folder)
synth_report_cmd = gatesyn tools/synth_report.tcl $(1) $(2) $(SDC) $(SLOW_LIBS) $(MACRO_LIBS) \
	> $(2)/report.log 2>&1 && \
	sed -n 's/^Note: \[FLOW-040\] /estimate           /p' $(2)/synth.log >> $(2)/summary.txt

# Team tools that come with the machine and cannot be installed by the CI script
TEAM_TOOLS = poppy gatesyn

.PHONY: check-tools
check-tools:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "ERROR: $$tool is not on PATH"; exit 1; }; \
	done
	@echo "check-tools: $(TEAM_TOOLS) found"
