# ==============================================================================
# model.mk
# Build and run the protocol models
# ==============================================================================

MODEL_DIR           := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR           ?= $(or $(BUILD),build)
MODEL_BUILD_DIR     ?= $(BUILD_DIR)/model
RUMUR               ?= rumur
MODEL_CC            ?= gcc
MODEL_CFLAGS        ?= -O2 -mcx16
MODEL_LDLIBS        ?= -lpthread
MODEL_TIMEOUT       ?= 300
MODEL_LONG_TIMEOUT  ?= 900

# The checker's thread count is fixed when its C is generated. Take it from
# the cores this make may use (nproc follows taskset), not from the machine.
MODEL_THREADS       ?= $(shell nproc)

# Deadlock is checked by each model's own liveness property, so the checker's
# stuttering test is off (a finished model idles in place).
RUMUR_FLAGS         ?= --deadlock-detection off --pack-state off

MODEL_RUN           := $(MODEL_DIR)/run_model.sh
MODEL_NAMES         := l1_messages l1_messages_no_sc_exempt \
                       ordering_pipe ordering_pipe_two_thread \
                       ordering_pipe_walk ordering_pipe_mispredict

.PHONY: model model-l1-messages model-sc-deadlock model-ordering-pipe \
        model-ordering-pipe-two-thread model-ordering-pipe-walk \
        model-ordering-pipe-mispredict model-alternatives

model: model-l1-messages model-sc-deadlock model-ordering-pipe \
       model-ordering-pipe-two-thread model-ordering-pipe-walk
model: model-dc-messages model-dc-pipeline model-dc-pipeline-drains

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

# three stores and one load, for the forwarding walk
$(MODEL_BUILD_DIR)/ordering_pipe_walk.m: $(MODEL_DIR)/ordering_pipe.m
	mkdir -p $(@D)
	sed -e 's/^\(  WALK_PROGRAMS *: *\)false;/\1true;/' $< > $@
	grep -q '^  WALK_PROGRAMS *: *true;' $@

# ROB flushes at any uncommitted op; longer than the model limit, so it is
# not part of the model target
$(MODEL_BUILD_DIR)/ordering_pipe_mispredict.m: $(MODEL_DIR)/ordering_pipe.m
	mkdir -p $(@D)
	sed -e 's/^\(  MISPREDICT_FLUSH *: *\)false;/\1true;/' $< > $@
	grep -q '^  MISPREDICT_FLUSH *: *true;' $@

# ------------------------------------------------------------------------------
# Checker binaries
# ------------------------------------------------------------------------------

$(MODEL_BUILD_DIR)/%.c: $(MODEL_BUILD_DIR)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD_DIR)/%.verifier: $(MODEL_BUILD_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_LDLIBS)

# ------------------------------------------------------------------------------
# Alternative rules
# ------------------------------------------------------------------------------

# Deliberate test changes, each applied to a copy, that show the model fails
# without a rule (see the findings in doc/protocol_models.rst)
MODEL_ALT_SCRIPT    := $(MODEL_DIR)/alternative_rules.py
MODEL_ALT_L1        := stale_marks_off
MODEL_ALT_PIPE      := mark_late exempt_always no_filter no_precommit_search \
                       no_coherence row_beats_clear report_ignores_marks \
                       coherence_at_ack walk_mark_any walk_exempt_fp \
                       request_after_training
MODEL_ALT_NAMES     := $(addprefix alt_l1_,$(MODEL_ALT_L1)) \
                       $(addprefix alt_pipe_,$(MODEL_ALT_PIPE))

$(MODEL_BUILD_DIR)/alt_l1_%.m: $(MODEL_DIR)/l1_messages.m $(MODEL_ALT_SCRIPT)
	mkdir -p $(@D)
	python3 $(MODEL_ALT_SCRIPT) $* $< $@

$(MODEL_BUILD_DIR)/alt_pipe_%.m: $(MODEL_DIR)/ordering_pipe.m $(MODEL_ALT_SCRIPT)
	mkdir -p $(@D)
	python3 $(MODEL_ALT_SCRIPT) $* $< $@

.PRECIOUS: $(foreach n,$(MODEL_NAMES) $(MODEL_ALT_NAMES),$(MODEL_BUILD_DIR)/$(n).m \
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

model-ordering-pipe-walk: $(MODEL_BUILD_DIR)/ordering_pipe_walk.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/ordering_pipe_walk.log \
	  $(MODEL_TIMEOUT) pass

model-ordering-pipe-mispredict: $(MODEL_BUILD_DIR)/ordering_pipe_mispredict.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/ordering_pipe_mispredict.log \
	  $(MODEL_LONG_TIMEOUT) pass

MODEL_ALT_RUN        = sh $(MODEL_RUN) $(MODEL_BUILD_DIR)/$(1).verifier \
                       $(MODEL_BUILD_DIR)/$(1).log $(MODEL_TIMEOUT)
MODEL_WRONG_VALUE   := load returned a value other than its youngest older store

model-alternatives: $(foreach n,$(MODEL_ALT_NAMES),$(MODEL_BUILD_DIR)/$(n).verifier)
	$(call MODEL_ALT_RUN,alt_l1_stale_marks_off) asserts \
	  "drain ack for a store not in flight"
	$(call MODEL_ALT_RUN,alt_pipe_mark_late) asserts "$(MODEL_WRONG_VALUE)"
	$(call MODEL_ALT_RUN,alt_pipe_exempt_always) asserts "$(MODEL_WRONG_VALUE)"
	$(call MODEL_ALT_RUN,alt_pipe_no_filter) asserts "$(MODEL_WRONG_VALUE)"
	$(call MODEL_ALT_RUN,alt_pipe_no_precommit_search) asserts \
	  "$(MODEL_WRONG_VALUE)"
	$(call MODEL_ALT_RUN,alt_pipe_no_coherence) asserts \
	  "same-address loads returned values out of order"
	$(call MODEL_ALT_RUN,alt_pipe_row_beats_clear) violates \
	  "every op commits and every store drains"
	$(call MODEL_ALT_RUN,alt_pipe_report_ignores_marks) pass
	$(call MODEL_ALT_RUN,alt_pipe_coherence_at_ack) pass
	$(call MODEL_ALT_RUN,alt_pipe_walk_mark_any) asserts "$(MODEL_WRONG_VALUE)"
	$(call MODEL_ALT_RUN,alt_pipe_walk_exempt_fp) asserts "$(MODEL_WRONG_VALUE)"
	$(call MODEL_ALT_RUN,alt_pipe_request_after_training) asserts \
	  "load committed with a violation flagged"

# ------------------------------------------------------------------------------
# Data cache models
# ------------------------------------------------------------------------------

DC_ALT_SCRIPT       := $(MODEL_DIR)/dc_alternatives.py
DC_ALT_MSG          := no_probe_hold probe_ignores_lock probe_before_release \
                       acquire_before_release_ack match_filled_mshr
DC_ALT_PIPE         := no_locked_load_check no_lock_hit_replay no_leaving \
                       leaving_clears_in_s1 locked_load_s_first \
                       slot_in_tag_write window_reopens
DC_ALT_NAMES        := $(addprefix alt_dcmsg_,$(DC_ALT_MSG)) \
                       $(addprefix alt_dcpipe_,$(DC_ALT_PIPE))
DC_MODEL_NAMES      := dc_messages dc_pipeline dc_pipeline_drains

.PHONY: model-dc-messages model-dc-pipeline model-dc-pipeline-drains \
        model-dc-alternatives

$(MODEL_BUILD_DIR)/dc_messages.m: $(MODEL_DIR)/dc_messages.m
	mkdir -p $(@D)
	cp $< $@

$(MODEL_BUILD_DIR)/dc_pipeline.m: $(MODEL_DIR)/dc_pipeline.m
	mkdir -p $(@D)
	cp $< $@

# two threads, three drains and one load, for the refusal windows
$(MODEL_BUILD_DIR)/dc_pipeline_drains.m: $(MODEL_DIR)/dc_pipeline.m
	mkdir -p $(@D)
	sed -e 's/^\(  DRAIN_RUN *: *\)false;/\1true;/' $< > $@
	grep -q '^  DRAIN_RUN *: *true;' $@

$(MODEL_BUILD_DIR)/alt_dcmsg_%.m: $(MODEL_DIR)/dc_messages.m $(DC_ALT_SCRIPT)
	mkdir -p $(@D)
	python3 $(DC_ALT_SCRIPT) $* $< $@

$(MODEL_BUILD_DIR)/alt_dcpipe_%.m: $(MODEL_DIR)/dc_pipeline.m $(DC_ALT_SCRIPT)
	mkdir -p $(@D)
	python3 $(DC_ALT_SCRIPT) $* $< $@

.PRECIOUS: $(foreach n,$(DC_MODEL_NAMES) $(DC_ALT_NAMES),$(MODEL_BUILD_DIR)/$(n).m \
           $(MODEL_BUILD_DIR)/$(n).c $(MODEL_BUILD_DIR)/$(n).verifier)

model-dc-messages: $(MODEL_BUILD_DIR)/dc_messages.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/dc_messages.log $(MODEL_TIMEOUT) pass

model-dc-pipeline: $(MODEL_BUILD_DIR)/dc_pipeline.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/dc_pipeline.log $(MODEL_TIMEOUT) pass

model-dc-pipeline-drains: $(MODEL_BUILD_DIR)/dc_pipeline_drains.verifier
	sh $(MODEL_RUN) $< $(MODEL_BUILD_DIR)/dc_pipeline_drains.log \
	  $(MODEL_TIMEOUT) pass

# Each copy must fail with the named check (see the findings in the data
# cache protocol models document)
model-dc-alternatives: $(foreach n,$(DC_ALT_NAMES),$(MODEL_BUILD_DIR)/$(n).verifier)
	$(call MODEL_ALT_RUN,alt_dcmsg_no_probe_hold) asserts \
	  "store or locked load missed again after its fill"
	$(call MODEL_ALT_RUN,alt_dcmsg_probe_ignores_lock) asserts \
	  "probe took a locked line"
	$(call MODEL_ALT_RUN,alt_dcmsg_probe_before_release) asserts \
	  "held state differs from the directory"
	$(call MODEL_ALT_RUN,alt_dcmsg_acquire_before_release_ack) asserts \
	  "Acquire from a cache the directory lists"
	$(call MODEL_ALT_RUN,alt_dcmsg_match_filled_mshr) violates \
	  "every access finishes"
	$(call MODEL_ALT_RUN,alt_dcpipe_no_locked_load_check) pass
	$(call MODEL_ALT_RUN,alt_dcpipe_no_lock_hit_replay) asserts \
	  "lock only on a valid unique line"
	$(call MODEL_ALT_RUN,alt_dcpipe_no_leaving) asserts \
	  "two MSHRs never share a way or a line"
	$(call MODEL_ALT_RUN,alt_dcpipe_leaving_clears_in_s1) asserts \
	  "two MSHRs never share a way or a line"
	$(call MODEL_ALT_RUN,alt_dcpipe_locked_load_s_first) asserts \
	  "two MSHRs never share a way or a line"
	$(call MODEL_ALT_RUN,alt_dcpipe_slot_in_tag_write) asserts \
	  "tag row holds the tag of every valid way"
	$(call MODEL_ALT_RUN,alt_dcpipe_window_reopens) asserts \
	  "resend refused inside a window"
