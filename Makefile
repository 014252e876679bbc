SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)

# shipped builds, each linted on its own, with our own models of the memory macros
SHIPPED := rtl/wk_rc.f
MACRO_MODELS := rtl/prim_sim_macros.f

# lint waivers, each with its reason (none at present)
LINT_WAIVE :=

VL_COMMON := --timing --assert -Wall $(LINT_WAIVE) -Wno-fatal --x-assign unique --x-initial unique
# c++ optimization of the bench builds; -O0 builds several times faster and simulates slower.
# A bench may set its own in <bench>_OPT, which VL_OPT given on the command line overrides.
VL_OPT ?= -O1
bench_opt = $(if $(and $($(1)_OPT),$(filter-out command line,$(origin VL_OPT))),$($(1)_OPT),-CFLAGS $(VL_OPT))
# coverage instrumentation, set only by make coverage in a build folder of its own
VL_COVER ?=
VL_BUILD := --binary -j $(JOBS) $(VL_COMMON) --build-jobs $(JOBS) -O2 $(VL_COVER)

BENCHES :=
-include $(sort $(wildcard dv/*/bench.mk))
-include $(sort $(wildcard dv/*/model.mk))
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/gate/gate.mk

.PHONY: all lint test test-full elab synth synth-block synth-glue synth-unit synth-units pnr pnr-unit pnr-units model clean $(addprefix test-,$(BENCHES)) \
  $(addsuffix -full,$(addprefix test-,$(BENCHES)))

all: lint test elab

lint:
	@for f in $(SHIPPED); do \
	  top=$$(basename $$f .f); \
	  echo "lint verilator $$f"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVE) --top-module $$top -f $(MACRO_MODELS) -f $$f; \
	  echo "lint slang $$f"; \
	  $(SLANG) --top $$top -f $(MACRO_MODELS) -f $$f --error-limit 20; \
	done

elab:
	mkdir -p $(BUILD)/elab
	ELAB_DIR=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	$(PYTHON) syn/elab_check.py $(BUILD)/elab

# The whole block, or one unit alone with SYNTH_TOP and its parameters as name
# and value pairs (for example SYNTH_TOP=wk_voq SYNTH_PARAMS="INPUT 8").
SYNTH_TOP ?= wk_rc
SYNTH_PARAMS ?=
SYNTH_CORES ?= 2
SYNTH_PATHS ?= 20000
empty :=
space := $(empty) $(empty)
SYNTH_NAME = $(subst $(space),_,$(strip $(SYNTH_TOP) $(SYNTH_PARAMS)))
SYNTH_WORK = $(abspath $(BUILD))/syn
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7/$(SYNTH_NAME)/base
ORFS = MAKEFLAGS= TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  DESIGN_NAME=$(SYNTH_TOP) DESIGN_NICKNAME=$(SYNTH_NAME) VERILOG_TOP_PARAMS="$(SYNTH_PARAMS)" \
  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES)
STA_LIBS = $$($(ORFS) -s print-LIB_FILES | sed 's/^LIB_FILES: //')

ifeq ($(SYNTH_TOP),wk_rc)
synth: synth-block
else
synth: synth-unit
endif

synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	$(ORFS) synth
	WK_LIBS="$(STA_LIBS)" WK_NETLIST=$(SYNTH_WORK)/results/asap7/$(SYNTH_NAME)/base/1_2_yosys.v \
	  WK_SDC=$(CURDIR)/syn/constraint.sdc WK_REPORTS=$(SYNTH_REPORTS) WK_PATHS=$(SYNTH_PATHS) \
	  DESIGN_NAME=$(SYNTH_TOP) sta -no_splash -exit syn/sta.tcl > $(SYNTH_REPORTS)/sta.log
	$(PYTHON) syn/paths.py $(SYNTH_REPORTS) | tee $(SYNTH_REPORTS)/summary.txt

# every distinct unit alone, one after another, as top, parameter and value
# joined by commas. Paths between units are not timed this way.
comma := ,
SYNTH_UNITS ?= wk_root_port,PORT,0 wk_voq,INPUT,0 wk_voq,INPUT,8 wk_sched wk_xbar \
  wk_reasm,OUTPUT,0 wk_reasm,OUTPUT,8 wk_reasm_quota wk_host_bridge wk_cpl_tracker \
  wk_contain,NUM_DISCARD_SRC,43 wk_cfg wk_scrub,NUM_RAMS,73,NUM_UPSET_SRC,17

synth-units:
	$(foreach unit,$(SYNTH_UNITS),$(MAKE) synth-unit SYNTH_TOP=$(firstword $(subst $(comma), ,$(unit))) \
	  SYNTH_PARAMS="$(wordlist 2,9,$(subst $(comma), ,$(unit)))" &&) true

# The whole block is read once and cut at its units. Each unit is synthesized
# flat by the OpenROAD flow, SYNTH_JOBS at a time, then the glue with the units
# as black boxes, and one timing run links them all.
SYNTH_BLOCK_UNITS ?= wk_root_port wk_voq wk_sched wk_xbar wk_reasm wk_reasm_quota \
  wk_host_bridge wk_cpl_tracker wk_contain wk_cfg wk_scrub
SYNTH_JOBS ?= 2
BLOCK_WORK = $(SYNTH_WORK)/block
BLOCK_SPLIT = $(BLOCK_WORK)/split
BLOCK_RESULTS = $(BLOCK_WORK)/results/asap7
BLOCK_REPORTS = $(BLOCK_WORK)/reports/asap7/wk_rc/base
ORFS_BLOCK = MAKEFLAGS= TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(BLOCK_WORK) NUM_CORES=$(SYNTH_CORES) SYNTH_HDL_FRONTEND= SYNTH_CANONICALIZE_TCL=

# The root port is mapped flat, because its submodules share the port's
# configuration and containment interfaces, and with the hierarchy kept every
# modport output that one of them leaves unassigned becomes a second driver.
SYNTH_FLAT ?= wk_root_port_0

BLOCK_SOURCES = $(shell grep -h '^[a-z]' rtl/wk_rc.f $(MACRO_MODELS)) syn/split.tcl \
  syn/canonicalize.tcl syn/undefined_buffers.py

$(BLOCK_SPLIT)/units.txt: $(BLOCK_SOURCES)
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	mkdir -p $(BLOCK_SPLIT)
	SPLIT_DIR=$(BLOCK_SPLIT) SPLIT_UNITS="$(SYNTH_BLOCK_UNITS)" \
	  SPLIT_MACROS="$$($(ORFS) -s print-WK_MACROS | sed 's/^WK_MACROS: //')" \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BLOCK_SPLIT)/yosys.log -c syn/split.tcl

synth-block-%:
	$(ORFS_BLOCK) DESIGN_NAME=$* VERILOG_FILES=$(BLOCK_SPLIT)/$*.v \
	  SYNTH_HIERARCHICAL=$(if $(filter $*,$(SYNTH_FLAT)),0,1) $(BLOCK_RESULTS)/$*/base/1_2_yosys.v

synth-glue: $(BLOCK_SPLIT)/units.txt
	$(ORFS_BLOCK) DESIGN_NAME=wk_rc VERILOG_FILES=$(BLOCK_SPLIT)/wk_rc.v SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES="$$(tr "\n" " " < $(BLOCK_SPLIT)/units.txt)" $(BLOCK_RESULTS)/wk_rc/base/1_2_yosys.v

# Linking all eight root-port copies of the port, input and output netlists
# takes OpenSTA past 11 GB, so by default only copies 0 and 1 are linked and
# the others become black boxes. Every path of a copy is timed on copy 0, and
# copy 1 keeps the paths between two root ports.
SYNTH_STA_COPIES ?= 0 1
STA_UNLINKED = $(subst $(space),|,$(filter-out $(SYNTH_STA_COPIES),1 2 3 4 5 6 7))

synth-block: $(BLOCK_SPLIT)/units.txt
	xargs -P $(SYNTH_JOBS) -I {} $(MAKE) --no-print-directory synth-block-{} < $(BLOCK_SPLIT)/units.txt
	$(MAKE) --no-print-directory synth-glue
	mkdir -p $(BLOCK_REPORTS)
	sed -E '$(if $(STA_UNLINKED),s/^(\s*)wk_(voq|reasm|root_port)_0 (\\g_(input|output|port)\[($(STA_UNLINKED))\]\.)/\1wk_\2_unlinked \3/)' \
	  $(BLOCK_RESULTS)/wk_rc/base/1_2_yosys.v > $(BLOCK_REPORTS)/wk_rc_linked.v
	WK_LIBS="$(STA_LIBS)" WK_NETLIST="$(BLOCK_REPORTS)/wk_rc_linked.v \
	  $$(sed 's|.*|$(BLOCK_RESULTS)/&/base/1_2_yosys.v|' $(BLOCK_SPLIT)/units.txt)" \
	  WK_SDC=$(CURDIR)/syn/constraint.sdc WK_REPORTS=$(BLOCK_REPORTS) WK_PATHS=$(SYNTH_PATHS) \
	  DESIGN_NAME=wk_rc sta -no_splash -exit syn/sta.tcl > $(BLOCK_REPORTS)/sta.log
	$(PYTHON) syn/paths.py $(BLOCK_REPORTS) $(BLOCK_WORK)/reports/asap7 | tee $(BLOCK_REPORTS)/summary.txt

# Layout by the OpenROAD flow from the same config and constraints, to every
# net routed, with the slack of both corners and the router's violations
# reported. The block is far past the requirements' 40,000 cells, so it is laid
# out unit by unit, every unit at full size: plain make pnr lays out each unit
# of PNR_UNITS (top, parameter and value joined by commas), PNR_JOBS at a time,
# goes on past a failing unit so that every unit is laid out, prints one
# verdict line per unit and fails if any unit failed. PNR_TOP (with
# PNR_PARAMS) lays out that one unit alone. A unit named in PNR_FLAT is
# synthesized flat, as make synth maps it.
PNR_UNITS ?= wk_host_bridge wk_voq,INPUT,0 wk_voq,INPUT,8 wk_root_port,PORT,0 wk_sched \
  wk_reasm,OUTPUT,8 wk_reasm,OUTPUT,0 wk_contain,NUM_DISCARD_SRC,43 wk_cpl_tracker wk_cfg \
  wk_scrub,NUM_RAMS,73,NUM_UPSET_SRC,17 wk_xbar wk_reasm_quota
PNR_FLAT ?= wk_root_port
PNR_TOP ?=
PNR_PARAMS ?=
PNR_CORES ?= $(shell nproc)
PNR_JOBS ?= 1
PNR_NAME = $(subst $(space),_,$(strip $(PNR_TOP) $(PNR_PARAMS)))
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base
ORFS_PNR = MAKEFLAGS= TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  DESIGN_NAME=$(PNR_TOP) DESIGN_NICKNAME=$(PNR_NAME) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) POST_FINAL_REPORT_TCL=$(CURDIR)/syn/pnr_check.tcl \
  $(if $(filter $(PNR_TOP),$(PNR_FLAT)),SYNTH_HIERARCHICAL=0)

# plain make pnr also runs the gate-level checks of make synth's netlists,
# after the layouts, so that they do not compete for memory
ifeq ($(PNR_TOP),)
pnr:
	@fail=0; \
	$(MAKE) --no-print-directory pnr-units || fail=1; \
	$(MAKE) --no-print-directory gate-x || fail=1; \
	$(MAKE) --no-print-directory gate-test || fail=1; \
	exit $$fail
else
pnr: pnr-unit
endif

# one unit: fails on negative setup or hold slack in either corner, an unrouted
# net or a router violation, and on a report that lacks any of them. The final
# report runs again each time, because it writes the slack and routing check.
pnr-unit:
	@test -n "$(PNR_TOP)" || { echo "pnr: PNR_TOP must name a unit"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	rm -f $(PNR_REPORTS)/6_pnr_check.txt $(PNR_WORK)/logs/asap7/$(PNR_NAME)/base/6_report.log
	$(ORFS_PNR) finish
	grep -h -A3 -E "report_(tns|wns|worst_slack)" $(PNR_REPORTS)/6_finish.rpt
	$(PYTHON) syn/pnr_check.py $(PNR_REPORTS)

# every unit, each with its own log; a unit that stops anywhere in the flow fails
pnr-units:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	mkdir -p $(PNR_WORK)/units
	rm -f $(PNR_WORK)/units/*.verdict
	printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I {} bash -c 'unit="{}"; set -- $${unit//,/ }; \
	  top=$$1; shift; log=$(PNR_WORK)/units/$${unit//,/_}.log; \
	  if $(MAKE) --no-print-directory pnr-unit PNR_TOP=$$top PNR_PARAMS="$$*" > $$log 2>&1; \
	  then echo "PASS pnr $$unit"; else echo "FAIL pnr $$unit (log $$log)"; fi \
	  > $(PNR_WORK)/units/$${unit//,/_}.verdict'
	fail=0; for unit in $(PNR_UNITS); do name=$$(echo $$unit | tr , _); \
	  if [ -f $(PNR_WORK)/units/$$name.verdict ]; then cat $(PNR_WORK)/units/$$name.verdict; \
	  else echo "FAIL pnr $$unit: no verdict"; fi; \
	  grep -h '^pnr: ' $(PNR_WORK)/units/$$name.log 2> /dev/null | sed 's/^/  /' || true; \
	  grep -q '^PASS' $(PNR_WORK)/units/$$name.verdict 2> /dev/null || fail=1; \
	done; exit $$fail

# the top bench's build and tests are the longest chain, so make -j starts them first
TEST_FIRST ?= top
test: $(addprefix test-,$(filter $(TEST_FIRST),$(BENCHES)) $(filter-out $(TEST_FIRST),$(BENCHES)))
	@echo "all benches passed: $(BENCHES)"

# a bench may name a shorter list for ci in <bench>_CI_TESTS; test-full runs every test of every bench
test-full: $(addsuffix -full,$(addprefix test-,$(BENCHES)))

# every named test of one bench, up to JOBS at a time, reported in the listed order. A failing
# test that <bench>_KNOWN_MISS lists does not fail the run while dv/known_miss.py finds exactly
# its listed lines in the log, and a listed test that passes fails the run, because the list and
# the README known issues are then out of date. A test that prints its cycle count is also
# reported in cycles per second of its own cpu time, which a loaded machine changes less than
# the wall time. Tests in <bench>_LONG_TESTS take <bench>_LONG_TIMEOUT as their time limit.
define RUN_TESTS
$(shell mkdir -p $(BUILD)/$(1))$(file >$(BUILD)/$(1)/known_miss.txt,$($(1)_KNOWN_MISS))TIMEFORMAT=%U; running=0; for t in $(2); do \
  { log=$(BUILD)/$(1)/$$t.log; start=$$(date +%s); limit="$(or $($(1)_TIMEOUT),300)"; \
    case " $($(1)_LONG_TESTS) " in *" $$t "*) limit="$(or $($(1)_LONG_TIMEOUT),$(or $($(1)_TIMEOUT),300))";; esac; \
    if { time timeout $$limit $(BUILD)/$(1)/V$($(1)_TOP) +test=$$t \
         +verilator+rand+reset+2 +verilator+seed+$(or $($(1)_SEED),1) $($(1)_PLUSARGS) \
         $(if $(VL_COVER),+verilator+coverage+file+$(BUILD)/$(1)/$$t.cover.dat) > $$log 2>&1; } \
         2> $(BUILD)/$(1)/$$t.cpu; then status=0; else status=$$?; fi; \
    if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$log; then verdict=PASS; else verdict=FAIL; fi; \
    echo "$$verdict $$status $$(( $$(date +%s) - start )) $$(tail -n 1 $(BUILD)/$(1)/$$t.cpu)" > $(BUILD)/$(1)/$$t.verdict; \
    rm -f $(BUILD)/$(1)/$$t.cpu; } & \
  running=$$((running + 1)); \
  if [ $$running -ge $(JOBS) ]; then wait -n || true; running=$$((running - 1)); fi; \
done; wait; \
fail=0; for t in $(2); do \
  log=$(BUILD)/$(1)/$$t.log; verdict=FAIL; status=-1; seconds=0; cpu=0; report=; \
  if [ -f $(BUILD)/$(1)/$$t.verdict ]; then read verdict status seconds cpu < $(BUILD)/$(1)/$$t.verdict; fi; \
  if grep -q "^$$t: " $(BUILD)/$(1)/known_miss.txt; then listed=yes; else listed=no; fi; \
  rm -f $(BUILD)/$(1)/$$t.verdict; \
  cycles=$$(sed -n 's/^\([0-9][0-9]*\) cycles, .*/\1/p' $$log 2> /dev/null | tail -n 1); \
  rate=$$(awk -v cycles="$$cycles" -v cpu="$${cpu:-0}" \
    'BEGIN { if (cycles != "" && cpu > 0) printf ", %d cycles, %.0f cycles/s of cpu time", cycles, cycles / cpu }'); \
  if [ $$verdict = PASS ] && [ $$listed = no ]; then echo "PASS $(1) $$t in $$seconds s$$rate"; \
  elif [ $$verdict = PASS ]; then \
    echo "FAIL $(1) $$t passed and is still listed in $(1)_KNOWN_MISS and the README known issues"; fail=1; \
  elif [ $$listed = yes ] && report=$$($(PYTHON) dv/known_miss.py --list $(BUILD)/$(1)/known_miss.txt \
         --test $$t --log $$log --status $$status 2>&1); then \
    echo "KNOWN FAIL $(1) $$t with exactly the lines listed in $(1)_KNOWN_MISS (log $$log)"; echo "$$report"; \
  else echo "FAIL $(1) $$t after $$seconds s (log $$log)"; \
    if [ -n "$$report" ]; then echo "$$report"; else tail -n 15 $$log; fi; fail=1; fi; \
done; exit $$fail
endef

# one verilator build per bench, then every test of the bench
define BENCH_RULES
$(BUILD)/$(1)/V$$($(1)_TOP): $$(shell cat $$($(1)_F) 2>/dev/null | grep -v '^[-+]' | sed 's/#.*//') $$($(1)_F) \
    $$(wildcard dv/$(1)/*.svh) $$(wildcard dv/chk/*.svh) $$(wildcard dv/model/*.svh) \
    $$(shell grep -h '^rtl/' rtl/wk_rc.f)
	mkdir -p $(BUILD)/$(1)
	@start=$$$$(date +%s); \
	$(VERILATOR) $(VL_BUILD) $$(call bench_opt,$(1)) $$($(1)_VFLAGS) --top-module $$($(1)_TOP) -f $$($(1)_F) \
	  -Mdir $(BUILD)/$(1)/obj -o ../V$$($(1)_TOP) > $(BUILD)/$(1)/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }; \
	echo "built $(1) in $$$$(( $$$$(date +%s) - start )) s"

test-$(1): $(BUILD)/$(1)/V$$($(1)_TOP)
	@$$(call RUN_TESTS,$(1),$$(or $$($(1)_CI_TESTS),$$($(1)_TESTS)))

test-$(1)-full: $(BUILD)/$(1)/V$$($(1)_TOP)
	@$$(call RUN_TESTS,$(1),$$($(1)_TESTS))
endef
$(foreach b,$(BENCHES),$(eval $(call BENCH_RULES,$(b))))

clean:
	rm -rf $(BUILD)
