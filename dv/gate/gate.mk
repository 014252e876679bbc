# Gate-level checks of the netlists that make synth leaves in BUILD, one per
# unit netlist, GATE_JOBS at a time. GATE_BLOCK may name the block folder of
# another build.
GATE_BLOCK ?= $(BLOCK_WORK)
GATE_UNITS ?= $(shell cat $(GATE_BLOCK)/split/units.txt 2> /dev/null)
GATE_WORK = $(abspath $(BUILD))/gate
GATE_JOBS ?= 2
GATE_TIMEOUT ?= 3600
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate-x gate-x-units gate-test gate-test-units

# Every unit netlist starts from X in Icarus, flops and memory contents
# included, with its inputs held at zero. Every output must be known from the
# second clock edge of its reset on, and from INIT_CYCLES after the reset ends.
gate-x-units:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@test -n "$(GATE_UNITS)" || { echo "FAIL gate-x: no unit list in $(GATE_BLOCK)/split, run make synth"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@rm -f $(GATE_WORK)/*.verdict
	@printf '%s\n' $(GATE_UNITS) | xargs -P $(GATE_JOBS) -I {} bash -c 'unit={}; \
	  netlist=$(GATE_BLOCK)/results/asap7/$$unit/base/1_2_yosys.v; log=$(GATE_WORK)/$$unit.log; \
	  if [ ! -f $$netlist ]; then echo "FAIL gate-x $$unit: no netlist $$netlist" > $(GATE_WORK)/$$unit.verdict; exit 0; fi; \
	  if $(PYTHON) dv/gate/x_harness.py --qualified dv/gate/qualified.tsv $$netlist $$unit > $(GATE_WORK)/$$unit.tb.v 2> $$log && \
	     $(IVERILOG) -g2012 -o $(GATE_WORK)/$$unit.vvp $(GATE_WORK)/$$unit.tb.v $$netlist \
	       $(GATE_CELLS) $(shell grep -h "^[a-z]" $(MACRO_MODELS)) >> $$log 2>&1 && \
	     timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_WORK)/$$unit.vvp >> $$log 2>&1 && \
	     grep -q "^X CHECK PASSED" $$log; \
	  then echo "PASS gate-x $$unit: $$(grep -h " outputs checked" $$log)"; \
	  else echo "FAIL gate-x $$unit (log $$log)"; fi > $(GATE_WORK)/$$unit.verdict; \
	  rm -f $(GATE_WORK)/$$unit.vvp'
	@fail=0; for unit in $(GATE_UNITS); do cat $(GATE_WORK)/$$unit.verdict; \
	  grep -h "^X: " $(GATE_WORK)/$$unit.log | head -n 20 | sed 's/^/  /' || true; \
	  grep -q "^PASS" $(GATE_WORK)/$$unit.verdict || fail=1; \
	done; exit $$fail

# The top bench with the netlists of GATE_TEST_UNITS in place of their RTL, the
# rest of the block as RTL, built by Verilator with the PDK's cell models. Each
# unit listed must have one instance in the block, and its checkers, which bind
# into its RTL, are left out of this build. The cell models come last, because
# their timescale would otherwise carry over to the files after them.
GATE_TEST_UNITS ?= wk_sched
GATE_TESTS ?= reset_first_access smoke
GATE_TOP = $(BUILD)/gate_top
gate_top_TOP := wk_rc_tb
gate_top_SEED := 1
gate_top_TIMEOUT := 3600

gate-test-units:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@mkdir -p $(GATE_TOP)/include
	@for unit in $(GATE_TEST_UNITS); do \
	  netlist=$(GATE_BLOCK)/results/asap7/$$unit/base/1_2_yosys.v; \
	  test -f $$netlist || { echo "FAIL gate-test: no netlist $$netlist, run make synth"; exit 1; }; \
	  rtl=$$(grep -l "^module $$unit\b" $$(grep "^rtl/" rtl/wk_rc.f)); \
	  $(PYTHON) dv/gate/wrap_unit.py $$rtl $$netlist $$unit --netlist-out $(GATE_TOP)/$${unit}_gate.v \
	    > $(GATE_TOP)/$$unit.sv; \
	done
	@sed 's/.*"\(.*\)".*/\1/' dv/chk/wk_chk_binds.svh | while read -r bind; do \
	  grep -q -E "^bind ($(subst $(space),|,$(strip $(GATE_TEST_UNITS)))) " dv/chk/$$bind || echo "\`include \"$$bind\""; \
	done > $(GATE_TOP)/include/wk_chk_binds.svh
	@{ echo "+incdir+$(GATE_TOP)/include"; echo "-f $(MACRO_MODELS)"; \
	  for file in $$(grep "^rtl/" rtl/wk_rc.f); do \
	    grep -q -E "^module ($(subst $(space),|,$(strip $(GATE_TEST_UNITS))))\b" $$file || echo $$file; done; \
	  for unit in $(GATE_TEST_UNITS); do echo $(GATE_TOP)/$$unit.sv; echo $(GATE_TOP)/$${unit}_gate.v; done; \
	  grep -v -e "^-f" dv/top/top.f; printf '%s\n' $(GATE_CELLS); } > $(GATE_TOP)/top.f
	@start=$$(date +%s); \
	$(VERILATOR) $(VL_BUILD) $(call bench_opt,top) $(top_VFLAGS) --top-module wk_rc_tb -f $(GATE_TOP)/top.f \
	  -Mdir $(GATE_TOP)/obj -o ../Vwk_rc_tb > $(GATE_TOP)/build.log 2>&1 || \
	  { tail -n 40 $(GATE_TOP)/build.log; echo "FAIL gate-test: the build of the top bench stopped"; exit 1; }; \
	echo "built the top bench with $(GATE_TEST_UNITS) as netlists in $$(( $$(date +%s) - start )) s"
	@$(call RUN_TESTS,gate_top,$(GATE_TESTS))

# The block as one netlist is neither simulated from X nor run through a top
# test, for the reasons that the README known issues give, so both checks fail
# after the units have been checked.
gate-x: gate-x-units
	@echo "FAIL gate-x wk_rc: the block netlist is not simulated (see the README known issues)"; exit 1

gate-test: gate-test-units
	@echo "FAIL gate-test wk_rc: no top test runs on the block netlist (see the README known issues)"; exit 1
