BUILD := ../build/model
RUMUR ?= rumur
RUMUR_FLAGS := --pack-state off
CC := cc
CFLAGS := -O2 -mcx16
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

# MESSAGE MODEL CONFIGURATIONS
MESSAGES_RUNS := races recovery crossing failure
races_SET := STATE_ERRORS=false TAG_ERRORS=false FAILURE_LIMIT=0
recovery_SET := READ_LIMIT=1 REQUEST_LIMIT=1 FAILURE_LIMIT=0
crossing_SET := READ_LIMIT=1 FAILURE_LIMIT=0
crossing_BOUND := 30
failure_SET := READ_LIMIT=1 REQUEST_LIMIT=1
failure_BOUND := 24

# This run must fail with the given assertion
stale_answer_SET := READ_LIMIT=1 FAILURE_LIMIT=0 STALE_QUERY_ANSWER=true
stale_answer_EXPECT := QUERY answers name two owners

.PHONY: all messages pipeline
all: messages pipeline

messages: $(addprefix run-,$(MESSAGES_RUNS)) fault-stale_answer

pipeline: $(BUILD)/wf_pipeline
	$< > $(BUILD)/wf_pipeline.log || { tail -n 60 $(BUILD)/wf_pipeline.log; exit 1; }
	tail -n 3 $(BUILD)/wf_pipeline.log

$(BUILD):
	mkdir -p $@

set_constant = -e 's/^  $(word 1,$(subst =, ,$(1))): .*;/  $(word 1,$(subst =, ,$(1))): $(word 2,$(subst =, ,$(1)));/'

$(BUILD)/wf_messages_%.m: wf_messages.m | $(BUILD)
	sed $(foreach setting,$($*_SET),$(call set_constant,$(setting))) $< > $@

$(BUILD)/wf_messages_%.c: $(BUILD)/wf_messages_%.m
	$(RUMUR) $(RUMUR_FLAGS) $(if $($*_BOUND),--bound $($*_BOUND)) --output $@ $<

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

.PHONY: run-% fault-%
run-%: $(BUILD)/wf_messages_%
	@echo "wf_messages $*"
	$< > $(BUILD)/wf_messages_$*.log || { tail -n 60 $(BUILD)/wf_messages_$*.log; exit 1; }
	tail -n 3 $(BUILD)/wf_messages_$*.log

fault-%: $(BUILD)/wf_messages_%
	@echo "wf_messages $* (must fail)"
	if $< > $(BUILD)/wf_messages_$*.log; then echo "fault $* not caught"; exit 1; fi
	grep -F '$($*_EXPECT)' $(BUILD)/wf_messages_$*.log
	tail -n 3 $(BUILD)/wf_messages_$*.log

.SECONDARY:
