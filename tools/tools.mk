# =============================================================================
# tools.mk : simulator, elaboration check and synthesis commands
# =============================================================================
#
# Included by the Makefile, which sets DUT_TOP, TB_TOP, RTL_F, RTL_SIM_F, TB_F,
# TIMESCALE, RAM_MACRO, RAM_MACRO_V, DUT_CLOCK, DUT_RESET, ELAB_DIR and NPROC.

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

# Log lines of a failed build or run, beside the exit code
SIM_BUILD_ERROR_RE := ^[^ :]+:[0-9]+: error:
SIM_RUN_ERROR_RE   := ^(ERROR|FATAL):

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
ELAB_CMD        = $(ELAB_EXE) lint --top $(DUT_TOP) --rules chip --no-latches \
                  --clock $(DUT_CLOCK) --reset $(DUT_RESET) \
                  --blackbox $(RAM_MACRO) \
                  --lists $(ELAB_DIR)/$(DUT_TOP)_ --elab $(ELAB_DIR)/$(DUT_TOP).elab \
                  -f $(RTL_F) $(RAM_MACRO_V)

# Reports that every passing check leaves; the latch list must exist and be empty
ELAB_REPORTS    = $(ELAB_DIR)/$(DUT_TOP).elab $(ELAB_DIR)/$(DUT_TOP)_seq.txt
ELAB_LATCHES    = $(ELAB_DIR)/$(DUT_TOP)_latch.txt

# Verdict: $(call ELAB_VERDICT,LOG,RC_FILE). The check must have exited 0 and
# printed its banner and no error.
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
exit $$status
endef

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# $(call SYNTH_CMD,SDC,NETLIST): macros' libraries go last, because the first
# library sets the time unit.
SYNTH_CMD       = $(SYNTH_EXE) --top $(DUT_TOP) \
                  $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
                  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
                  --threads $(NPROC) --same-polarity \
                  --sdc $(1) -o $(2) -f $(RTL_F)

# -----------------------------------------------------------------------------
# Version lines for tools/README.rst
# -----------------------------------------------------------------------------
TOOL_VERSION_CMDS := "$(SIM_EXE) --version" "$(ELAB_EXE) --version" \
                     "$(ROUTER_EXE) --version" "$(EQUIV_EXE) --version"
