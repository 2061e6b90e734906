# =============================================================================
# Makefile : lint, tests, elaboration check, models and mutants
# =============================================================================
#
# Every rule runs from the repository root and writes under build/.

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:
MAKEFLAGS     += --no-builtin-rules --no-print-directory

# -----------------------------------------------------------------------------
# Design and file lists
# -----------------------------------------------------------------------------
DUT_TOP       := nas_lsu
TB_TOP        := tb
DUT_CLOCK     := clk
DUT_RESET     := rst_n
RTL_F         := rtl/nas_lsu.f
RTL_SIM_F     := rtl/nas_lsu_sim.f
TB_F          := dv/tb.f
TEST_LIST     := dv/tests.txt
TIMESCALE     := 1ns/1ps

# Predictor RAM macro and the team's own model of it
RAM_MACRO     := fakeram7_2048x39
RAM_MODEL     := rtl/sim/$(RAM_MACRO).v

# The L1 data cache runs each target with its own lists, by a second make
# call that overrides the names above (BOTH_BLOCKS below). The PDK declares the smaller tag
# macro with a black-box attribute that the elaboration check refuses, so the
# check reads the team's model of it instead, as a black box.
DC_MACROS     := fakeram7_64x256 fakeram7_256x256
DC_VARS        = DUT_TOP=nas_dc TB_TOP=tb_dc \
                 RTL_F=rtl/nas_dc.f RTL_SIM_F=rtl/nas_dc_sim.f TB_F=dv/dc/tb_dc.f \
                 TEST_LIST=dv/dc/tests.txt UNIT_LIST=dv/dc/unit/units.txt \
                 TEST_DIR=build/test_dc LINT_DIR=build/lint_dc ELAB_DIR=build/elab_dc \
                 VLT_WAIVERS=rtl/lint_dc.vlt \
                 "RAM_MACRO=$(DC_MACROS)" \
                 "RAM_MODEL=$(addprefix rtl/sim/,$(addsuffix .v,$(DC_MACROS)))" \
                 "RAM_MACRO_V=rtl/sim/fakeram7_64x256.v \
                  $(PLATFORM_DIR)/verilog/fakeram7_256x256.v"

# ASAP7 platform of the stock OpenROAD flow
FLOW_HOME     ?= /opt/orfs/flow
PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR       := $(PLATFORM_DIR)/lib/NLDM
RAM_MACRO_V   := $(PLATFORM_DIR)/verilog/$(RAM_MACRO).v
SYNTH_LIBS    := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
                   AO_RVT_SS_nldm_211120.lib.gz \
                   INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(RAM_MACRO)))
SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Build folders and limits
# -----------------------------------------------------------------------------
BUILD         := build
LINT_DIR      := $(BUILD)/lint
TEST_DIR      := $(BUILD)/test
ELAB_DIR      := $(BUILD)/elab
MUTANT_DIR    := $(BUILD)/mutants
NPROC         := $(shell nproc)

# Wall-clock limit of one test run in seconds. The longest runs, the
# windowed fairness tests in the Verilator builds, take about 120 s on two
# quiet cores, so the limit leaves room for a slower or busier machine.
RUN_TIMEOUT   ?= 600

# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------
include tools/tools.mk

VERILATOR     ?= verilator
SLANG         ?= slang
VLT_WAIVERS   := rtl/lint.vlt
SLANG_WAIVERS := rtl/lint_slang.f

REQUIRED_EXES := $(TOOL_EXES) $(VERILATOR) $(SLANG) \
                 verilator_coverage lcov make g++ perl python3 awk grep sed timeout nproc tar

.PHONY: all lint test unit elab coverage mutants clean check-tools versions test-runs \
        lint-block test-block elab-block lint-dc test-dc elab-dc

all: lint test elab

# $(call BOTH_BLOCKS,TARGET,CACHE_VARS): TARGET-block for the LSU, then for
# the cache with DC_VARS and CACHE_VARS; fails when either fails
define BOTH_BLOCKS
@status=0; \
$(MAKE) $(1)-block || status=1; \
$(MAKE) $(1)-block $(DC_VARS) $(2) || status=1; \
exit $$status
endef

check-tools:
	@missing=0; \
	for exe in $(REQUIRED_EXES); do \
	  if ! command -v $$exe > /dev/null 2>&1; then echo "missing tool: $$exe"; missing=1; fi; \
	done; \
	exit $$missing

versions:
	@for cmd in $(TOOL_VERSION_CMDS) "$(VERILATOR) --version" "$(SLANG) --version"; do \
	  echo "$$cmd: $$($$cmd 2>&1 | head -n 1)"; \
	done

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# The synthesizable list is read with the RAM model as a library, so only the
# modules that the design instantiates are checked.
VLT_LINT      := $(VERILATOR) --lint-only -Wall $(VLT_WAIVERS)
SLANG_LINT    := $(SLANG) --quiet -Werror -f $(SLANG_WAIVERS)

LINT_CMDS := \
  "verilator-rtl|$(VLT_LINT) --Mdir $(LINT_DIR)/rtl --top-module $(DUT_TOP) -f $(RTL_F) $(addprefix -v ,$(RAM_MODEL))" \
  "verilator-tb|$(VLT_LINT) --Mdir $(LINT_DIR)/tb --timing --timescale $(TIMESCALE) --top-module $(TB_TOP) -f $(RTL_SIM_F) -f $(TB_F)" \
  "slang-rtl|$(SLANG_LINT) --top $(DUT_TOP) -f $(RTL_F) $(addprefix -v ,$(RAM_MODEL))" \
  "slang-tb|$(SLANG_LINT) --timescale $(TIMESCALE) --top $(TB_TOP) -f $(RTL_SIM_F) -f $(TB_F)"

lint: check-tools
	$(call BOTH_BLOCKS,lint)

# the cache alone
lint-dc: check-tools
	@$(MAKE) lint-block $(DC_VARS)

lint-block:
	@rm -rf $(LINT_DIR); mkdir -p $(LINT_DIR)
	@failed=0; passed=0; \
	for entry in $(LINT_CMDS); do \
	  name=$${entry%%|*}; cmd=$${entry#*|}; \
	  echo "$$cmd"; \
	  if $$cmd > $(LINT_DIR)/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); echo "PASS  lint $$name"; \
	  else \
	    failed=$$((failed + 1)); cat $(LINT_DIR)/$$name.log; echo "FAIL  lint $$name"; \
	  fi; \
	done; \
	echo "lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Every line of the test list runs in the simulator and in Verilator. Verilator
# builds the testbench once. The simulator builds one image a run, because its
# random start state cannot share a compile (see tools/README.rst).
VL_DIR        := $(TEST_DIR)/verilator
VL_BIN        := $(VL_DIR)/obj/tb_sim

# The generated C++ is compiled at -O0, because on two jobs the testbench
# built in about 70 s, against 170 s at -O1 and 235 s at the default -Os.
VL_CXX_OPT    ?= -O0
VL_BUILD      := $(VERILATOR) --binary --timing --assert \
                 --x-initial unique --x-assign unique \
                 --timescale $(TIMESCALE) $(VLT_WAIVERS) \
                 --top-module $(TB_TOP) -f $(RTL_SIM_F) -f $(TB_F) \
                 --Mdir $(VL_DIR)/obj -o tb_sim --build-jobs $(NPROC) \
                 -MAKEFLAGS "OPT_FAST=$(VL_CXX_OPT) OPT_SLOW=$(VL_CXX_OPT) OPT_GLOBAL=$(VL_CXX_OPT)"
VL_RUN_ERROR_RE := ^%Error

# Verilator runs on behind $$finish to the next wait, so a TEST PASSED line
# printed after it does not count
VL_RUN_END_RE   := Verilog [$$]finish

# Run identifiers are NAME.SEED, written by the list check below
-include $(TEST_DIR)/runs.mk
SIM_VERDICTS  := $(addprefix $(TEST_DIR)/sim/,$(addsuffix .verdict,$(RUN_IDS)))
VL_VERDICTS   := $(addprefix $(VL_DIR)/,$(addsuffix .verdict,$(RUN_IDS)))

# $(call JUDGE_RUN,COMMAND,ERROR_RE,END_RE): runs one line of the list with a
# wall-clock limit and writes "PASS|FAIL SECONDS [REASON]" to the target. A
# TEST PASSED line counts only before the first line that matches END_RE.
define JUDGE_RUN
@id=$*; name=$${id%.*}; seed=$${id##*.}; log=$(@:.verdict=.log); \
start=$$(date +%s); rc=0; \
timeout -k 10 $(RUN_TIMEOUT) $(1) > $$log 2>&1 < /dev/null || rc=$$?; \
seconds=$$(( $$(date +%s) - start )); \
if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict="FAIL $$seconds wall-clock time-out of $(RUN_TIMEOUT) s"; \
elif [ $$rc -ne 0 ]; then verdict="FAIL $$seconds exit code $$rc"; \
elif grep -q 'TEST FAILED' $$log; then verdict="FAIL $$seconds TEST FAILED line"; \
elif grep -Eq '$(2)' $$log; then verdict="FAIL $$seconds error message"; \
elif ! awk -v end_re='$(3)' '/^TEST PASSED( |$$)/ && !ended { found = 1 } \
  end_re != "" && $$0 ~ end_re { ended = 1 } END { exit !found }' $$log; then \
  verdict="FAIL $$seconds no TEST PASSED line before the end of the run"; \
else verdict="PASS $$seconds"; fi; \
echo "$$verdict" > $@
endef

# -----------------------------------------------------------------------------
# Unit smoke tests
# -----------------------------------------------------------------------------
# Each line of the unit list names a testbench top, its file list, a test and
# a seed. Every line runs in the simulator, in parallel.
UNIT_LIST     := dv/unit/units.txt
UNIT_DIR      := $(TEST_DIR)/unit

unit: check-tools
	@rm -rf $(UNIT_DIR); mkdir -p $(UNIT_DIR)
	@[ -f $(UNIT_LIST) ] || { echo "unit: $(UNIT_LIST) is missing"; exit 1; }
	@grep -Ev '^[[:space:]]*(#|$$)' $(UNIT_LIST) > $(UNIT_DIR)/runs.txt
	@[ -s $(UNIT_DIR)/runs.txt ] || { echo "unit: $(UNIT_LIST) lists no run"; exit 1; }
	@while read -r top list test seed; do \
	  log=$(UNIT_DIR)/$$top.$$test.$$seed.log; \
	  echo "rc=0; timeout -k 10 $(RUN_TIMEOUT) $(call SIM_UNIT_RUN,$$top,$$list,$$seed,+test=$$test +seed=$$seed) > $$log 2>&1 < /dev/null || rc=\$$?; echo \$$rc > $$log.rc"; \
	done < $(UNIT_DIR)/runs.txt > $(UNIT_DIR)/commands.sh
	@xargs -P $(NPROC) -I CMD bash -c CMD < $(UNIT_DIR)/commands.sh
	@passed=0; failed=0; \
	while read -r top list test seed; do \
	  log=$(UNIT_DIR)/$$top.$$test.$$seed.log; rc=$$(cat $$log.rc 2> /dev/null || echo missing); \
	  if [ "$$rc" != 0 ]; then status="FAIL exit code $$rc"; \
	  elif grep -q 'TEST FAILED' $$log; then status="FAIL TEST FAILED line"; \
	  elif grep -Eq '$(SIM_RUN_ERROR_RE)' $$log; then status="FAIL error message"; \
	  elif ! grep -q '^TEST PASSED' $$log; then status="FAIL no TEST PASSED line"; \
	  else status=PASS; fi; \
	  printf '%-4s  unit       %-32s  seed %-10s  %s\n' "$${status%% *}" "$$top.$$test" "$$seed" "$${status#PASS}"; \
	  if [ "$$status" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done < $(UNIT_DIR)/runs.txt; \
	echo "unit: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------
test: check-tools
	$(call BOTH_BLOCKS,test)

# the cache alone
test-dc: check-tools
	@$(MAKE) test-block $(DC_VARS)

test-block: unit
	@rm -rf $(TEST_DIR)/sim $(TEST_DIR)/sim.check $(VL_DIR)/*.verdict $(VL_DIR)/*.log
	@mkdir -p $(TEST_DIR)/sim $(VL_DIR)
	@[ -f $(TEST_LIST) ] || { echo "test: $(TEST_LIST) is missing"; exit 1; }
	@awk 'BEGIN { status = 0 } \
	  /^[[:space:]]*(#|$$)/ { next } \
	  $$0 !~ /^[A-Za-z0-9_]+[[:space:]]+[0-9]+([[:space:]]+known)?[[:space:]]*$$/ { \
	    printf "test: %s:%d: unparsed line: %s\n", FILENAME, NR, $$0 > "/dev/stderr"; status = 1; next } \
	  seen[$$1 "." $$2]++ { \
	    printf "test: %s:%d: %s seed %s is listed twice\n", FILENAME, NR, $$1, $$2 > "/dev/stderr"; status = 1; next } \
	  { print $$1, $$2, ($$3 == "known" ? "known" : "-") } \
	  END { exit status }' $(TEST_LIST) > $(TEST_DIR)/runs.txt
	@[ -s $(TEST_DIR)/runs.txt ] || { echo "test: $(TEST_LIST) lists no run"; exit 1; }
	@awk '{ ids = ids " " $$1 "." $$2 } END { print "RUN_IDS :=" ids }' \
	  $(TEST_DIR)/runs.txt > $(TEST_DIR)/runs.mk
	@echo "test: $$(wc -l < $(TEST_DIR)/runs.txt) runs in each simulator, $(NPROC) jobs"
	@$(MAKE) -k -j$(NPROC) test-runs || true
	@passed=0; failed=0; known=0; \
	while read -r name seed mark; do \
	  for sim in sim verilator; do \
	    if [ $$sim = sim ]; then verdict_file=$(TEST_DIR)/sim/$$name.$$seed.verdict; \
	    else verdict_file=$(VL_DIR)/$$name.$$seed.verdict; fi; \
	    if [ -s $$verdict_file ]; then read -r status seconds reason < $$verdict_file; \
	    else status=FAIL; seconds=-; reason="not run (build failed)"; fi; \
	    note=""; [ $$mark = known ] && note=" (known issue)"; \
	    printf '%-4s  %-9s  %-32s  seed %-10s  %4s s  %s%s\n' \
	      "$$status" "$$sim" "$$name" "$$seed" "$$seconds" "$${reason:-}" "$$note"; \
	    if [ $$status = PASS ]; then passed=$$((passed + 1)); \
	    elif [ $$mark = known ]; then known=$$((known + 1)); \
	    else failed=$$((failed + 1)); fi; \
	  done; \
	done < $(TEST_DIR)/runs.txt; \
	echo "known issues failing: $$known"; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-runs: $(SIM_VERDICTS) $(VL_VERDICTS)

$(TEST_DIR)/sim.check:
	@echo "$(SIM_CHECK)"
	@if $(SIM_CHECK) > $(TEST_DIR)/sim.check.log 2>&1; then touch $@; \
	else cat $(TEST_DIR)/sim.check.log; echo "test: the simulator build failed"; exit 1; fi

$(VL_BIN): FORCE
	@echo '$(VL_BUILD)'
	@if $(VL_BUILD) > $(VL_DIR)/build.log 2>&1; then tail -n 3 $(VL_DIR)/build.log; \
	else cat $(VL_DIR)/build.log; rm -f $@; echo "test: the Verilator build failed"; exit 1; fi

$(TEST_DIR)/sim/%.verdict: $(TEST_DIR)/sim.check
	$(call JUDGE_RUN,$(call SIM_RUN,$$seed,+test=$$name +seed=$$seed),$(SIM_RUN_ERROR_RE),)

# Verilator takes a seed of 0 as a request for a fresh one, so it gets SEED + 1
$(VL_DIR)/%.verdict: $(VL_BIN)
	$(call JUDGE_RUN,$(VL_BIN) +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$((seed + 1)),$(VL_RUN_ERROR_RE),$(VL_RUN_END_RE))

FORCE:

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Every line of the test list runs once more in a Verilator build with line and
# branch coverage, pass or fail, because the test target judges the runs. The
# RAM model under rtl/sim is excluded, since it stands in for the macro and is
# not shipped. Runs marked known are not counted, because a failing run stops
# before it writes its coverage file. Any other run that leaves none fails the
# target.
#
# The cover properties of the bound cover checkers are read from the same
# files. Every point of the test plan's cover-point table must be hit, unless
# the plan lists it as unreachable with its reason, and the hits of each go to
# points.txt. Lines, branches and points are all reported before the verdict.
COV_DIR       := $(BUILD)/coverage
COV_BIN       := $(COV_DIR)/obj/tb_cov
COV_MIN       := 90
COV_PLAN      := dv/README.rst
COV_POINTS    := python3 dv/cover_points.py
LCOV          := lcov --rc branch_coverage=1 --quiet
COV_BUILD     := $(subst --Mdir $(VL_DIR)/obj -o tb_sim,--Mdir $(COV_DIR)/obj -o tb_cov,$(VL_BUILD)) \
                 --coverage-line --coverage-user

DC_COV_VARS    = COV_DIR=$(BUILD)/coverage_dc COV_PLAN=dv/dc/README.rst

.PHONY: coverage coverage-block coverage-dc
coverage: check-tools
	$(call BOTH_BLOCKS,coverage,$(DC_COV_VARS))

# the cache alone
coverage-dc: check-tools
	@$(MAKE) coverage-block $(DC_VARS) $(DC_COV_VARS)

coverage-block:
	@rm -rf $(COV_DIR); mkdir -p $(COV_DIR)/runs
	@echo '$(COV_BUILD)'
	@if ! $(COV_BUILD) > $(COV_DIR)/build.log 2>&1; then \
	  cat $(COV_DIR)/build.log; echo "coverage: the Verilator build failed"; exit 1; fi
	@grep -Ev '^[[:space:]]*(#|$$)' $(TEST_LIST) | awk '$$3 != "known" { print $$1, $$2 }' > $(COV_DIR)/runs.txt
	@grep -Ev '^[[:space:]]*(#|$$)' $(TEST_LIST) | awk '$$3 == "known" { print "coverage: not counted, known issue:", $$1, "seed", $$2 }'
	@while read -r name seed; do \
	  echo "timeout -k 10 $(RUN_TIMEOUT) $(COV_BIN) +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$((seed + 1)) +verilator+coverage+file+$(COV_DIR)/runs/$$name.$$seed.dat > $(COV_DIR)/runs/$$name.$$seed.log 2>&1 < /dev/null"; \
	done < $(COV_DIR)/runs.txt > $(COV_DIR)/commands.sh
	@xargs -P $(NPROC) -I CMD bash -c 'CMD || true' < $(COV_DIR)/commands.sh
	@missing=0; while read -r name seed; do \
	  [ -s $(COV_DIR)/runs/$$name.$$seed.dat ] || { echo "coverage: $$name seed $$seed left no coverage file"; missing=1; }; \
	done < $(COV_DIR)/runs.txt; [ $$missing -eq 0 ]
	@verilator_coverage --write-info $(COV_DIR)/all.info $(COV_DIR)/runs/*.dat
	@$(LCOV) --extract $(COV_DIR)/all.info '*rtl/*' -o $(COV_DIR)/rtl_all.info
	@$(LCOV) --remove $(COV_DIR)/rtl_all.info '*rtl/sim/*' -o $(COV_DIR)/rtl.info
	@lcov --rc branch_coverage=1 --summary $(COV_DIR)/rtl.info > $(COV_DIR)/summary.txt 2>&1
	@status=0; \
	awk -v min=$(COV_MIN) ' \
	  /^ *lines\.*:/    { sub(/%/, "", $$2); lines = $$2; seen++ } \
	  /^ *branches\.*:/ { sub(/%/, "", $$2); branches = $$2; seen++ } \
	  END { if (seen != 2) { print "coverage: summary not parsed"; exit 1 } \
	        ok = (lines + 0 >= min && branches + 0 >= min); \
	        printf "coverage: RTL lines %s %%, branches %s %% (target %s %% each)\n", lines, branches, min; \
	        exit !ok }' $(COV_DIR)/summary.txt || status=1; \
	$(COV_POINTS) --plan $(COV_PLAN) --table $(COV_DIR)/points.txt \
	  $$(awk -v dir=$(COV_DIR)/runs '{ print dir "/" $$1 "." $$2 ".dat" }' $(COV_DIR)/runs.txt) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab: check-tools
	$(call BOTH_BLOCKS,elab)

# the cache alone
elab-dc: check-tools
	@$(MAKE) elab-block $(DC_VARS)

elab-block:
	@rm -rf $(ELAB_DIR); mkdir -p $(ELAB_DIR)
	@echo "$(ELAB_CMD)"
	@rc=0; $(ELAB_CMD) > $(ELAB_DIR)/elab.log 2>&1 || rc=$$?; echo $$rc > $(ELAB_DIR)/elab.rc
	@cat $(ELAB_DIR)/elab.log
	@if ( $(call ELAB_VERDICT,$(ELAB_DIR)/elab.log,$(ELAB_DIR)/elab.rc) ); \
	then echo "elab: 1 passed, 0 failed"; else echo "elab: 0 passed, 1 failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The full-size design at the slow corner, with the units kept as modules so
# that cells, area and path ends are given per unit. Negative slack does not
# fail the target; a failed run, a missing report or an unparsed figure does.
# The L1 data cache is synthesized by a second make call with its own lists,
# constraints, path groups and units, into its own folder.
SYNTH_DIR     := $(BUILD)/synth
SYNTH_SDC     := syn/nas_lsu.sdc
SYNTH_PATHS   := syn/nas_lsu_paths.tcl
SYNTH_LEFS    := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
                 $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                 $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(RAM_MACRO)))
SYNTH_KEEP    := nas_rst_sync nas_alloc nas_pred nas_csr nas_lsm nas_lq \
                 nas_ldpipe nas_sq nas_amo

DC_SYNTH_KEEP := nas_rst_sync nas_dc_tag nas_dc_data nas_dc_ldpipe nas_dc_stpipe \
                 nas_dc_mshr nas_dc_probe nas_dc_wb
DC_SYNTH_VARS  = SYNTH_DIR=$(BUILD)/synth_dc SYNTH_SDC=syn/nas_dc.sdc \
                 SYNTH_PATHS=syn/nas_dc_paths.tcl "SYNTH_KEEP=$(DC_SYNTH_KEEP)"

.PHONY: synth synth-dc synth-block
synth: check-tools
	$(call BOTH_BLOCKS,synth,$(DC_SYNTH_VARS))

# the cache alone
synth-dc: check-tools
	@$(MAKE) synth-block $(DC_VARS) $(DC_SYNTH_VARS)

synth-block:
	@rm -rf $(SYNTH_DIR); mkdir -p $(SYNTH_DIR)
	@echo '$(call SYNTH_CMD,$(SYNTH_SDC),$(SYNTH_PATHS),$(SYNTH_DIR))'
	@start=$$(date +%s); rc=0; \
	$(call SYNTH_CMD,$(SYNTH_SDC),$(SYNTH_PATHS),$(SYNTH_DIR)) > $(SYNTH_DIR)/synth.log 2>&1 || rc=$$?; \
	echo $$rc > $(SYNTH_DIR)/synth.rc; echo $$(( $$(date +%s) - start )) > $(SYNTH_DIR)/seconds.txt
	@if ! ( $(call SYNTH_VERDICT,$(SYNTH_DIR)/synth.log,$(SYNTH_DIR)/synth.rc,$(SYNTH_DIR)/$(DUT_TOP).v) ); \
	then tail -n 20 $(SYNTH_DIR)/synth.log; echo "synth: 0 passed, 1 failed"; exit 1; fi
	@if $(call SYNTH_SUMMARY_CMD,$(SYNTH_DIR),$$(cat $(SYNTH_DIR)/seconds.txt)) > $(SYNTH_DIR)/summary.txt; \
	then cat $(SYNTH_DIR)/summary.txt; echo "synth: 1 passed, 0 failed"; \
	else rm -f $(SYNTH_DIR)/summary.txt; echo "synth: 0 passed, 1 failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Synthesis as above, then the router under the stock OpenROAD flow with
# syn/config.mk, at both corners, to a routed and filled design. The target
# fails on a failed stage, a missing report or an unparsed figure, and on an
# unrouted net, a router DRC violation or negative slack at either corner.
# PNR_NETLIST is the routed netlist, for the equivalence check and the
# netlist simulation.
PNR_DIR       := $(BUILD)/pnr
PNR_CONFIG    := syn/config.mk
PNR_REPORT    := syn/pnr_report.py
PNR_CORES     ?= 4
PNR_SYNTH_DIR := $(PNR_DIR)/synth
PNR_STAGES    := asap7/$(DUT_TOP)/base
PNR_RESULTS   := $(PNR_DIR)/results/$(PNR_STAGES)
PNR_REPORTS   := $(PNR_DIR)/reports/$(PNR_STAGES)
PNR_LOGS      := $(PNR_DIR)/logs/$(PNR_STAGES)
PNR_NETLIST   := $(PNR_RESULTS)/6_final.v

.PHONY: layout pnr

# The release step: layout, then the routed netlist against the RTL in the
# equivalence checker, then one test on the synthesized netlist from X.
pnr: layout
	@$(MAKE) equiv-routed
	@$(MAKE) gatesim NETLIST=$(PNR_SYNTH_DIR)/$(DUT_TOP).v

layout: NPROC := $(PNR_CORES)
layout: check-tools
	@missing=0; for exe in $(LAYOUT_EXES); do \
	  command -v $$exe > /dev/null 2>&1 || { echo "missing tool: $$exe"; missing=1; }; \
	done; [ $$missing -eq 0 ]
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_SYNTH_DIR) $(PNR_RESULTS)
	@echo '$(call SYNTH_CMD,$(SYNTH_SDC),$(SYNTH_PATHS),$(PNR_SYNTH_DIR))'
	@start=$$(date +%s); rc=0; \
	$(call SYNTH_CMD,$(SYNTH_SDC),$(SYNTH_PATHS),$(PNR_SYNTH_DIR)) > $(PNR_SYNTH_DIR)/synth.log 2>&1 || rc=$$?; \
	echo $$rc > $(PNR_SYNTH_DIR)/synth.rc; echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/synth_seconds.txt
	@if ! ( $(call SYNTH_VERDICT,$(PNR_SYNTH_DIR)/synth.log,$(PNR_SYNTH_DIR)/synth.rc,$(PNR_SYNTH_DIR)/$(DUT_TOP).v) ); \
	then tail -n 20 $(PNR_SYNTH_DIR)/synth.log; echo "layout: 0 passed, 1 failed"; exit 1; fi
	@cp $(PNR_SYNTH_DIR)/$(DUT_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo '$(call LAYOUT_CMD,$(PNR_DIR),$(PNR_CONFIG),$(PNR_RESULTS),$(PNR_CORES))'
	@start=$$(date +%s); rc=0; \
	$(call LAYOUT_CMD,$(PNR_DIR),$(PNR_CONFIG),$(PNR_RESULTS),$(PNR_CORES)) > $(PNR_DIR)/flow.log 2>&1 || rc=$$?; \
	echo $$rc > $(PNR_DIR)/flow.rc; echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/flow_seconds.txt
	@if ! ( $(call LAYOUT_VERDICT,$(PNR_DIR)/flow.log,$(PNR_DIR)/flow.rc,$(PNR_LOGS),$(PNR_NETLIST)) ); \
	then echo "layout: 0 passed, 1 failed"; exit 1; fi
	@if python3 $(PNR_REPORT) --logs $(PNR_LOGS) --reports $(PNR_REPORTS) \
	  --synth-seconds $$(cat $(PNR_DIR)/synth_seconds.txt) > $(PNR_DIR)/summary.txt; \
	then cat $(PNR_DIR)/summary.txt; echo "layout: 1 passed, 0 failed"; \
	else cat $(PNR_DIR)/summary.txt; echo "layout: 0 passed, 1 failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------
# model/model.mk defines the model target and its rules
MODEL_MK := model/model.mk
ifneq ($(shell grep -s '^model *:' $(MODEL_MK)),)
include $(MODEL_MK)
else
.PHONY: model
model:
	@echo "model: $(MODEL_MK) is missing or has no model rule"; exit 1
endif

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Each mutant is applied to a copy of the sources under build/mutants and run
# against its own test: a line of the unit test list in the simulator, or a
# line of the top-level list. Only a failing testbench counts as a kill. The
# results go to build/mutants/results.rst, or to the file that MUTANT_RESULTS
# names (dv/mutants/results.rst is the recorded copy).
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.tsv
MUTANT_RESULTS ?= $(MUTANT_DIR)/results.rst

# Wall-clock limit of one mutant's build and run in seconds; the unit tests
# take under 10 s each
MUTANT_TIMEOUT ?= 120
YOSYS          ?= yosys

MUTANT_ENV = MUTANT_DIR=$(MUTANT_DIR) MUTANT_JOBS=$(NPROC) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	MUTANT_DESIGN_TOP=$(DUT_TOP) MUTANT_RTL_SIM_F=$(RTL_SIM_F) MUTANT_TB_F=$(TB_F) \
	MUTANT_TEST_LIST=$(TEST_LIST) MUTANT_UNIT_LIST=$(UNIT_LIST) \
	MUTANT_SIM_CHECK='$(SIM_CHECK)' \
	MUTANT_SIM_RUN='$(call SIM_RUN,@SEED@,+test=@TEST@ +seed=@SEED@)' \
	MUTANT_UNIT_CHECK='$(call SIM_UNIT_CHECK,@TOP@,@LIST@)' \
	MUTANT_UNIT_RUN='$(call SIM_UNIT_RUN,@TOP@,@LIST@,@SEED@,+test=@TEST@ +seed=@SEED@)' \
	MUTANT_BUILD_ERROR_RE='$(SIM_BUILD_ERROR_RE)' \
	MUTANT_RUN_ERROR_RE='$(SIM_RUN_ERROR_RE)' MUTANT_YOSYS=$(YOSYS)

.PHONY: mutants-prove

# The cache's mutants have their own table, waivers and folder, and run
# against the cache's test lists.
DC_MUTANT_VARS = MUTANT_TABLE=dv/mutants/dc_mutants.tsv MUTANT_WAIVERS=dv/mutants/dc_waivers.tsv \
                 MUTANT_DIR=$(BUILD)/mutants_dc

.PHONY: mutants-block mutants-dc
mutants: check-tools
	$(call BOTH_BLOCKS,mutants,$(DC_MUTANT_VARS))

# the cache alone
mutants-dc: check-tools
	@$(MAKE) mutants-block $(DC_VARS) $(DC_MUTANT_VARS)

mutants-block:
	@$(MUTANT_ENV) python3 dv/mutants/run.py --waivers $(MUTANT_WAIVERS) --results $(MUTANT_RESULTS) $(MUTANT_TABLE)

# Equivalence of one survivor: make mutants-prove MUTANT=ID compares the
# unit with and without the mutant, registers matched by name. A whole unit
# can take many minutes, so this stays out of make mutants.
mutants-prove:
	@[ -n "$(MUTANT)" ] || { echo "mutants-prove: give MUTANT=ID"; exit 1; }
	@command -v $(YOSYS) > /dev/null || { echo "missing tool: $(YOSYS)"; exit 1; }
	@$(MUTANT_ENV) python3 dv/mutants/run.py --prove $(MUTANT) $(MUTANT_TABLE)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Each name below is a SymbiYosys file of dv/formal, run from the repository
# root, FORMAL_JOBS at a time. A proof passes only when SymbiYosys exits 0 and
# its status file reads PASS, so a failed, undecided or timed-out proof fails
# the target. Every file also carries its own time limit, below this one.
FORMAL_DIR     := $(BUILD)/formal
FORMAL_PROOFS  := nas_lsm nas_lsm_age nas_lsm_cover nas_lq_order nas_lq_order_cover \
                  nas_sq_filter nas_own_match nas_alloc_tree nas_alloc_lists nas_alloc_room
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 660
SBY            ?= sby
FORMAL_EXES    := $(SBY) $(YOSYS) yosys-abc yosys-smtbmc yices-smt2 bitwuzla timeout xargs

.PHONY: formal

# abc can hang when TERM is unset and TMPDIR is long, so every run gets
# TMPDIR=/tmp.
formal:
	@missing=0; \
	for exe in $(FORMAL_EXES); do \
	  if ! command -v $$exe > /dev/null 2>&1; then echo "missing tool: $$exe"; missing=1; fi; \
	done; \
	if [ $$missing -ne 0 ]; then echo "formal: 0 passed, 1 failed"; exit 1; fi
	@rm -rf $(FORMAL_DIR); mkdir -p $(FORMAL_DIR)
	@for proof in $(FORMAL_PROOFS); do \
	  if [ ! -f dv/formal/$$proof.sby ]; then echo "formal: dv/formal/$$proof.sby is missing" >&2; exit 1; fi; \
	  echo "start=\$$(date +%s); rc=0; TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$$proof dv/formal/$$proof.sby > $(FORMAL_DIR)/$$proof.log 2>&1 < /dev/null || rc=\$$?; echo \$$rc \$$(( \$$(date +%s) - start )) > $(FORMAL_DIR)/$$proof.rc"; \
	done > $(FORMAL_DIR)/commands.sh
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time"
	@start=$$(date +%s); xargs -P $(FORMAL_JOBS) -I CMD bash -c CMD < $(FORMAL_DIR)/commands.sh; \
	echo $$(( $$(date +%s) - start )) > $(FORMAL_DIR)/seconds.txt
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  rc=missing; seconds=-; status=missing; \
	  if [ -s $(FORMAL_DIR)/$$proof.rc ]; then read -r rc seconds < $(FORMAL_DIR)/$$proof.rc; fi; \
	  if [ -s $(FORMAL_DIR)/$$proof/status ]; then read -r status _ < $(FORMAL_DIR)/$$proof/status; fi; \
	  verdict=FAIL; reason=""; \
	  if [ "$$rc" = 124 ] || [ "$$rc" = 137 ]; then reason="wall-clock time-out of $(FORMAL_TIMEOUT) s"; \
	  elif [ "$$rc" != 0 ]; then reason="exit code $$rc, status $$status"; \
	  elif [ "$$status" != PASS ]; then reason="status $$status"; \
	  else verdict=PASS; fi; \
	  printf '%-4s  formal     %-32s  %4s s  %s\n' "$$verdict" "$$proof" "$$seconds" "$$reason"; \
	  if [ "$$verdict" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); grep -E 'failed assertion|ERROR|unreached' $(FORMAL_DIR)/$$proof.log | head -n 10 || true; fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed in $$(cat $(FORMAL_DIR)/seconds.txt) s"; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Netlist checks
# -----------------------------------------------------------------------------
# make equiv proves a netlist equal to the RTL in the equivalence checker,
# with the predictor RAM macros compared at their pins. NETLIST is the netlist
# of make synth unless given, and NETLIST_HINTS the inner stages of the
# synthesis run that built it. make equiv-routed proves the routed netlist of
# make layout, with the stages of the synthesis inside that target.
NETLIST         ?= $(SYNTH_DIR)/$(DUT_TOP).v
NETLIST_HINTS   ?= $(SYNTH_DIR)/stages
EQUIV_DIR       ?= $(BUILD)/equiv
EQUIV_THREADS   ?= 4
EQUIV_BUDGET_S  ?= 3600

# make gatesim runs one top-level test on the synthesized netlist in the
# simulator, with the PDK's cell models and four states from X, and the bound
# checkers left out because they name RTL nets. +reset_x_check fails the test
# when a valid, ready or room output is unknown after reset.
GATESIM_DIR     := $(BUILD)/gatesim
GATESIM_TB_F    := dv/tb_netlist.f
GATESIM_TEST    ?= rand_mix
GATESIM_SEED    ?= 1
GATESIM_TIMEOUT ?= 1800

.PHONY: equiv equiv-routed gatesim

equiv: check-tools
	@echo '$(call EQUIV_CMD,$(NETLIST),$(NETLIST_HINTS),$(EQUIV_DIR))'
	@if $(call EQUIV_CMD,$(NETLIST),$(NETLIST_HINTS),$(EQUIV_DIR)); \
	then echo "equiv: 1 passed, 0 failed"; else echo "equiv: 0 passed, 1 failed"; exit 1; fi

equiv-routed:
	@if [ -z "$(PNR_NETLIST)" ] || [ -z "$(PNR_SYNTH_DIR)" ]; then \
	  echo "equiv-routed: PNR_NETLIST or PNR_SYNTH_DIR is not set"; echo "equiv: 0 passed, 1 failed"; exit 1; fi
	@$(MAKE) equiv NETLIST=$(PNR_NETLIST) NETLIST_HINTS=$(PNR_SYNTH_DIR)/stages \
	  EQUIV_DIR=$(BUILD)/equiv_routed

gatesim: check-tools
	@rm -rf $(GATESIM_DIR); mkdir -p $(GATESIM_DIR)
	@status=0; \
	for file in $(NETLIST) $(GATE_CELL_MODELS) $(RAM_MODEL) $(GATESIM_TB_F); do \
	  if [ ! -s $$file ]; then echo "gatesim: $$file is missing or empty"; status=1; fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "gatesim: 0 passed, 1 failed"; exit 1; fi
	@echo '$(call GATESIM_RUN,$(NETLIST),$(GATESIM_SEED),+test=$(GATESIM_TEST) +seed=$(GATESIM_SEED) +reset_x_check)'
	@log=$(GATESIM_DIR)/$(GATESIM_TEST).$(GATESIM_SEED).log; start=$$(date +%s); rc=0; \
	timeout -k 10 $(GATESIM_TIMEOUT) $(call GATESIM_RUN,$(NETLIST),$(GATESIM_SEED),+test=$(GATESIM_TEST) +seed=$(GATESIM_SEED) +reset_x_check) \
	  > $$log 2>&1 < /dev/null || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict="FAIL wall-clock time-out of $(GATESIM_TIMEOUT) s"; \
	elif [ $$rc -ne 0 ]; then verdict="FAIL exit code $$rc"; \
	elif grep -q 'TEST FAILED' $$log; then verdict="FAIL TEST FAILED line"; \
	elif grep -Eq '$(SIM_RUN_ERROR_RE)' $$log; then verdict="FAIL error message"; \
	elif ! grep -q '^TEST PASSED' $$log; then verdict="FAIL no TEST PASSED line"; \
	elif ! grep -q '^RESET X CHECK: ' $$log; then verdict="FAIL no line of the reset X check"; \
	else verdict=PASS; fi; \
	grep -E '^(RESET X CHECK|TEST FAILED)' $$log || true; \
	printf '%-4s  netlist    %-32s  seed %-10s  %4s s  %s\n' \
	  "$${verdict%% *}" "$(GATESIM_TEST)" "$(GATESIM_SEED)" "$$seconds" "$${verdict#PASS}"; \
	if [ "$$verdict" = PASS ]; then echo "gatesim: 1 passed, 0 failed"; \
	else tail -n 20 $$log; echo "gatesim: 0 passed, 1 failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Clean
# -----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)
