# =============================================================================
# tools.mk : simulator, elaboration, synthesis and layout commands
# =============================================================================
#
# Included by the Makefile, which sets DUT_TOP, TB_TOP, RTL_F, RTL_SIM_F, TB_F,
# TIMESCALE, RAM_MACRO, RAM_MACRO_V, DUT_CLOCK, DUT_RESET, ELAB_DIR and NPROC,
# for synthesis SYNTH_LIBS, SYNTH_MACRO_LIBS, SYNTH_LEFS, SYNTH_DONT_USE and
# SYNTH_KEEP, and for layout FLOW_HOME.

# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------
SIM_EXE        ?= poppy
ELAB_EXE       ?= gatesyn
SYNTH_EXE      ?= gatesyn
ROUTER_EXE     ?= laypnr
EQUIV_EXE      ?= eqcheck

# Needed by lint, test and elab
TOOL_EXES      := $(SIM_EXE) $(ELAB_EXE)

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
SIM_FILES       = --timescale $(TIMESCALE) -f $(RTL_SIM_F) -f $(TB_F) --top $(TB_TOP)

# Compile check, run once before the list
SIM_CHECK       = $(SIM_EXE) sim --lint-only $(SIM_FILES)

# One run: $(call SIM_RUN,SEED,PLUSARGS). The random start state of the DUT is
# drawn from SEED. Each run builds its own image, because the simulator shares
# no compile between runs that use a two-state part.
SIM_RUN         = $(SIM_EXE) sim $(SIM_FILES) --seed $(1) \
                  --two-state=random --two-state-module $(DUT_TOP) $(2)

# One line of the unit test list: $(call SIM_UNIT_RUN,TOP,LIST,SEED,PLUSARGS),
# with $(call SIM_UNIT_CHECK,TOP,LIST) as its compile check. The unit starts
# from X in four states, because with the two-state part the atomics unit's
# checker failed a_quiet_in_reset at the first clock edge of its test.
SIM_UNIT_CHECK  = $(SIM_EXE) sim --lint-only --timescale $(TIMESCALE) -f $(2) --top $(1)
SIM_UNIT_RUN    = $(SIM_EXE) sim --timescale $(TIMESCALE) -f $(2) --top $(1) --seed $(3) $(4)

# Log lines of a failed build or run, beside the exit code
SIM_BUILD_ERROR_RE := ^[^ :]+:[0-9]+: error:
SIM_RUN_ERROR_RE   := ^(ERROR|FATAL):

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
ELAB_CMD        = $(ELAB_EXE) lint --top $(DUT_TOP) --rules chip --no-latches \
                  --clock $(DUT_CLOCK) --reset $(DUT_RESET) \
                  $(addprefix --blackbox ,$(RAM_MACRO)) \
                  --lists $(ELAB_DIR)/$(DUT_TOP)_ --elab $(ELAB_DIR)/$(DUT_TOP).elab \
                  -f $(RTL_F) $(RAM_MACRO_V)

# Reports that every passing check leaves. The latch list and the list of
# text that a simulator may run otherwise than the netlist (SV-222 and its
# kind) must exist and be empty.
ELAB_REPORTS    = $(ELAB_DIR)/$(DUT_TOP).elab $(ELAB_DIR)/$(DUT_TOP)_seq.txt
ELAB_LATCHES    = $(ELAB_DIR)/$(DUT_TOP)_latch.txt
ELAB_UNLIKE     = $(ELAB_DIR)/$(DUT_TOP)_unlike.txt

# Verdict: $(call ELAB_VERDICT,LOG,RC_FILE). The check must have exited 0 and
# printed its banner and no error, and both lists above must be empty.
define ELAB_VERDICT
status=0; \
if [ "$$(cat $(2))" != 0 ]; then echo "elab: the check exited $$(cat $(2))"; status=1; fi; \
if ! grep -q '^generated-by: $(ELAB_EXE) ' $(1); then echo "elab: no banner in $(1)"; status=1; fi; \
if grep -qE '^ERROR: ' $(1); then echo "elab: $(1) holds errors"; status=1; fi; \
for report in $(ELAB_REPORTS); do \
  if [ ! -s $$report ]; then echo "elab: report $$report is missing or empty"; status=1; fi; \
done; \
if [ ! -f $(ELAB_LATCHES) ]; then echo "elab: latch list $(ELAB_LATCHES) is missing"; status=1; \
elif [ -s $(ELAB_LATCHES) ]; then echo "elab: latches listed in $(ELAB_LATCHES):"; cat $(ELAB_LATCHES); status=1; fi; \
if [ ! -f $(ELAB_UNLIKE) ]; then echo "elab: list $(ELAB_UNLIKE) is missing"; status=1; \
elif [ -s $(ELAB_UNLIKE) ]; then echo "elab: simulation and netlist may differ, listed in $(ELAB_UNLIKE):"; cat $(ELAB_UNLIKE); status=1; fi; \
exit $$status
endef

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYNTH_SCRIPT    := tools/synth.tcl
SYNTH_SUMMARY   := tools/synth_summary.py

# Buffer trees stay in the netlist, so that its static timing sees them, and
# register paths get a 5% late derate as room for what layout loses.
SYNTH_FIGURES   := hand_over 0 derate 0.05

# $(call SYNTH_CMD,SDC,PATHS,DIR): synthesizes DUT_TOP into DIR with the
# units of SYNTH_KEEP kept as modules, and writes the reports and the timing
# of each path group of PATHS. Macros' libraries go last, because the first
# library sets the time unit. The inner stages go to DIR/stages, where the
# equivalence check takes them as hints.
SYNTH_CMD       = $(SYNTH_EXE) $(SYNTH_SCRIPT) top=$(DUT_TOP) flist=$(RTL_F) \
                  sdc=$(1) paths=$(2) out=$(3) threads=$(NPROC) reset=$(DUT_RESET) \
                  stages=$(3)/stages \
                  "libs=$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" "lefs=$(SYNTH_LEFS)" \
                  "dont_use=$(SYNTH_DONT_USE)" "keep=$(SYNTH_KEEP)" \
                  "figures=$(SYNTH_FIGURES)"

# $(call SYNTH_VERDICT,LOG,RC_FILE,NETLIST): the run must have exited 0 with
# its banner, no error, every constraint and report command taken, and a
# netlist.
define SYNTH_VERDICT
status=0; \
if [ "$$(cat $(2))" != 0 ]; then echo "synth: synthesis exited $$(cat $(2))"; status=1; fi; \
if ! grep -q '^generated-by: $(SYNTH_EXE) ' $(1); then echo "synth: no banner in $(1)"; status=1; fi; \
if grep -E '^ERROR: |\[(SDC|TCL)-[0-9]+\]' $(1); then echo "synth: $(1) holds the lines above"; status=1; fi; \
if [ ! -s $(3) ]; then echo "synth: netlist $(3) is missing or empty"; status=1; fi; \
exit $$status
endef

# $(call SYNTH_SUMMARY_CMD,DIR,SECONDS): figures of the reports, by unit
SYNTH_SUMMARY_CMD = python3 $(SYNTH_SUMMARY) $(1) $(DUT_TOP) $(2)

# -----------------------------------------------------------------------------
# Version lines for tools/README.rst
# -----------------------------------------------------------------------------
TOOL_VERSION_CMDS := "$(SIM_EXE) --version" "$(ELAB_EXE) --version" \
                     "$(ROUTER_EXE) --version" "$(EQUIV_EXE) --version"

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The stock OpenROAD flow runs every stage in laypnr, which takes OpenROAD's
# command line and Tcl. Synthesis is not redone by the flow: the netlist and
# the SDC are placed as its synthesis results beforehand, and -o on both keeps
# make from rebuilding them from the RTL. MAKEFLAGS is cleared, so that none
# of this Makefile's variables reach the flow's.
LAYOUT_EXES     := $(SYNTH_EXE) $(ROUTER_EXE) klayout
LAYOUT_ROUTER    = $(shell command -v $(ROUTER_EXE))

# $(call LAYOUT_CMD,WORK,CONFIG,RESULTS,CORES): the flow from the netlist in
# RESULTS/1_2_yosys.v to GDS, with WORK as its work folder
LAYOUT_CMD       = MAKEFLAGS= make -f $(FLOW_HOME)/Makefile \
                   DESIGN_CONFIG=$(abspath $(2)) WORK_HOME=$(abspath $(1)) \
                   FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(LAYOUT_ROUTER) NUM_CORES=$(4) \
                   SYNTH_NETLIST_FILES=$(abspath $(3))/1_2_yosys.v \
                   -o $(abspath $(3))/1_2_yosys.v -o $(abspath $(3))/1_2_yosys.sdc

# $(call LAYOUT_VERDICT,FLOW_LOG,RC_FILE,LOG_DIR,NETLIST): the flow must have
# exited 0 and left the routed netlist, every stage log must carry the
# router's banner, and no log may hold an error or a warning on a constraint
# (SDC-002 and its kind, or any message that names an SDC file).
define LAYOUT_VERDICT
status=0; \
if [ "$$(cat $(2))" != 0 ]; then echo "layout: the flow exited $$(cat $(2))"; tail -n 20 $(1); status=1; fi; \
for log in $(3)/2_1_floorplan.log $(3)/3_3_place_gp.log $(3)/4_1_cts.log $(3)/5_2_route.log $(3)/6_report.log; do \
  if [ ! -s $$log ]; then echo "layout: stage log $$log is missing"; status=1; \
  elif ! grep -q '^generated-by: $(ROUTER_EXE) ' $$log; then echo "layout: no banner in $$log"; status=1; fi; \
done; \
if grep -HE '^\[?ERROR|\[(WARNING|ERROR) SDC-[0-9]+\]|\[(WARNING|ERROR) [A-Z]+-[0-9]+\].*\.sdc' $(3)/*.log; then echo "layout: the logs hold the lines above"; status=1; fi; \
if [ ! -s $(4) ]; then echo "layout: routed netlist $(4) is missing or empty"; status=1; fi; \
exit $$status
endef

# -----------------------------------------------------------------------------
# Equivalence and netlist simulation
# -----------------------------------------------------------------------------
EQUIV_SCRIPT    := tools/equiv.py

# Cells without logic that layout adds, as declared by the platform's empty.v
EQUIV_IGNORED   := TAPCELL_ASAP7_75t_R FILLER_ASAP7_75t_R FILLERxp5_ASAP7_75t_R \
                   DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R \
                   DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

# $(call EQUIV_CMD,NETLIST,HINTS,DIR): proves NETLIST equal to the RTL of
# RTL_F in DIR, with the RAM macro a box compared at its pins. HINTS is the
# stage folder of the synthesis run that built the netlist.
EQUIV_CMD       = python3 $(EQUIV_SCRIPT) --dir $(3) --netlist $(1) --hints $(2) \
                  --top $(DUT_TOP) --flist $(RTL_F) --macro $(RAM_MACRO) \
                  --macro-model $(RAM_MACRO_V) --libs $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS) \
                  --clocks $(DUT_CLOCK) --ignored-cells $(EQUIV_IGNORED) \
                  --threads $(EQUIV_THREADS) --budget $(EQUIV_BUDGET_S) \
                  --exe $(EQUIV_EXE) --ref-exe $(SYNTH_EXE)

# Cell models of the platform. empty.v declares the tap, fill and decap cells.
GATE_CELL_DIR    = $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v

# $(call GATESIM_RUN,NETLIST,SEED,PLUSARGS): one test on a netlist in four
# states from X, with the timing paths and checks of the cell models off
GATESIM_RUN      = $(SIM_EXE) sim --timescale $(TIMESCALE) -nospecify \
                   $(1) $(GATE_CELL_MODELS) $(RAM_MODEL) -f $(GATESIM_TB_F) \
                   --top $(TB_TOP) --seed $(2) $(3)
