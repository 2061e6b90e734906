# ==============================================================================
# model.mk
# Build and run the protocol models
# ==============================================================================

MODEL_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR       ?= /work/build
MODEL_BUILD_DIR ?= $(BUILD_DIR)/model
RUMUR           ?= rumur
MODEL_CC        ?= gcc
MODEL_CFLAGS    ?= -O2 -mcx16
MODEL_LDLIBS    ?= -lpthread
MODEL_TIMEOUT   ?= 300

# Deadlock is checked by each model's own liveness property, so the checker's
# stuttering test is off (a finished model idles in place).
RUMUR_FLAGS     ?= --deadlock-detection off --pack-state off

MODEL_RUN       := $(MODEL_DIR)/run_model.sh
MODEL_NAMES     := l1_messages l1_messages_no_sc_exempt \
                   ordering_pipe ordering_pipe_two_thread

.PHONY: model model-l1-messages model-sc-deadlock model-ordering-pipe \
        model-ordering-pipe-two-thread

model: model-l1-messages model-sc-deadlock model-ordering-pipe \
       model-ordering-pipe-two-thread

# ------------------------------------------------------------------------------
# Model sources, one per run
# ------------------------------------------------------------------------------

$(MODEL_BUILD_DIR)/l1_messages.m: $(MODEL_DIR)/l1_messages.m
	mkdir -p $(@D)
	cp $< $@

# SC drains without the refuse-until-resent exemption
$(MODEL_BUILD_DIR)/l1_messages_no_sc_exempt.m: $(MODEL_DIR)/l1_messages.m
	mkdir -p $(@D)
	sed -e 's/^\(  SC_EXEMPT *: *\)true;/\1false;/' $< > $@
	grep -q '^  SC_EXEMPT *: *false;' $@

$(MODEL_BUILD_DIR)/ordering_pipe.m: $(MODEL_DIR)/ordering_pipe.m
	mkdir -p $(@D)
	cp $< $@

$(MODEL_BUILD_DIR)/ordering_pipe_two_thread.m: $(MODEL_DIR)/ordering_pipe.m
	mkdir -p $(@D)
	sed -e 's/^\(  THREADS *: *\)1;/\12;/' $< > $@
	grep -q '^  THREADS *: *2;' $@

# ------------------------------------------------------------------------------
# Checker binaries
# ------------------------------------------------------------------------------

$(MODEL_BUILD_DIR)/%.c: $(MODEL_BUILD_DIR)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD_DIR)/%.verifier: $(MODEL_BUILD_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_LDLIBS)

.PRECIOUS: $(foreach n,$(MODEL_NAMES),$(MODEL_BUILD_DIR)/$(n).m \
           $(MODEL_BUILD_DIR)/$(n).c $(MODEL_BUILD_DIR)/$(n).verifier)

# ------------------------------------------------------------------------------
# Runs
# ------------------------------------------------------------------------------

model-l1-messages: $(MODEL_BUILD_DIR)/l1_messages.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/l1_messages.log $(MODEL_TIMEOUT) pass

model-sc-deadlock: $(MODEL_BUILD_DIR)/l1_messages_no_sc_exempt.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/l1_messages_no_sc_exempt.log \
	  $(MODEL_TIMEOUT) violates "every load and store finishes"

model-ordering-pipe: $(MODEL_BUILD_DIR)/ordering_pipe.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/ordering_pipe.log $(MODEL_TIMEOUT) pass

model-ordering-pipe-two-thread: $(MODEL_BUILD_DIR)/ordering_pipe_two_thread.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/ordering_pipe_two_thread.log \
	  $(MODEL_TIMEOUT) pass
