BUILD := ../build/model
RUMUR ?= rumur
THREADS ?= 0
RUMUR_FLAGS := --pack-state off --threads $(THREADS)
CC := cc
CFLAGS := -O2 -mcx16
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

# MESSAGE MODEL CONFIGURATIONS
MESSAGES_RUNS := races recovery lost_ways crossing failure
races_SET := WAY_COUNT=1 STATE_ERRORS=false TAG_ERRORS=false PARITY_ERRORS=false FAILURE_LIMIT=0
recovery_SET := WAY_COUNT=1 READ_LIMIT=1 REQUEST_LIMIT=1 FAILURE_LIMIT=0
recovery_COVERS := lost count
lost_ways_SET := STATE_ERRORS=false DAMAGE_LIMIT=2 READ_LIMIT=1 REQUEST_LIMIT=1 FAILURE_LIMIT=0
lost_ways_COVERS := lost pair
crossing_SET := WAY_COUNT=1 READ_LIMIT=1 FAILURE_LIMIT=0
crossing_BOUND := 28
failure_SET := WAY_COUNT=1 READ_LIMIT=1 REQUEST_LIMIT=1
failure_BOUND := 22
failure_COVERS := failed

# These runs must fail with the given message
MESSAGES_FAULTS := stale_answer lost_parity failed_clear
stale_answer_SET := WAY_COUNT=1 READ_LIMIT=1 FAILURE_LIMIT=0 STALE_QUERY_ANSWER=true
stale_answer_EXPECT := QUERY answers name two owners|WB_GO to an agent without the line
lost_parity_SET := $(lost_ways_SET) LOST_OUTSIDE_PARITY=true
lost_parity_EXPECT := every holder is covered
failed_clear_SET := WAY_COUNT=1 READ_LIMIT=1 REQUEST_LIMIT=1 STATE_ERRORS=false SOFTWARE_CLEAR=true
failed_clear_EXPECT := memory is current unless a dirty copy exists

# PIPELINE MODEL CONFIGURATIONS
PIPELINE_RUNS := clean errors stuck
clean_SET :=
errors_SET := READS=4 ERRORS=1
errors_COVERS := lost scrub
stuck_SET := DAMAGED_START=true LINES=5 GENERAL=3 READS=3 PUTXS=0
stuck_COVERS := scrub post

# These runs must fail with the given message
PIPELINE_FAULTS := context_held recovery_wake
context_held_SET := $(stuck_SET) CONTEXT_HELD=true
context_held_EXPECT := deadlock
recovery_wake_SET := $(stuck_SET) NO_RECOVERY_WAKE=true
recovery_wake_EXPECT := deadlock

.PHONY: all messages pipeline
all: messages pipeline

messages: $(addprefix run-,$(MESSAGES_RUNS)) $(addprefix fault-,$(MESSAGES_FAULTS))

pipeline: $(addprefix pipeline-run-,$(PIPELINE_RUNS)) $(addprefix pipeline-fault-,$(PIPELINE_FAULTS))

$(BUILD):
	@command -v $(RUMUR) > /dev/null || { echo "$(RUMUR) is not installed (Debian package rumur)" >&2; exit 1; }
	mkdir -p $@

empty :=
space := $(empty) $(empty)
keep_covers = $(if $($*_COVERS),-e '/^ *cover "/{/cover "\($(subst $(space),\|,$($*_COVERS))\):/!d;}',-e '/^ *cover "/d')

set_constant = -e 's/^  $(word 1,$(subst =, ,$(1))): .*;/  $(word 1,$(subst =, ,$(1))): $(word 2,$(subst =, ,$(1)));/'

$(BUILD)/wf_messages_%.m: wf_messages.m Makefile | $(BUILD)
	sed $(foreach setting,$($*_SET),$(call set_constant,$(setting))) $(keep_covers) $< > $@

$(BUILD)/wf_pipeline_%.m: wf_pipeline.m Makefile | $(BUILD)
	sed $(foreach setting,$($*_SET),$(call set_constant,$(setting))) $(keep_covers) $< > $@

$(BUILD)/wf_messages_%.c: $(BUILD)/wf_messages_%.m
	$(RUMUR) $(RUMUR_FLAGS) $(if $($*_BOUND),--bound $($*_BOUND)) --output $@ $<

$(BUILD)/wf_pipeline_%.c: $(BUILD)/wf_pipeline_%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

.PHONY: run-% fault-% pipeline-run-% pipeline-fault-%
run-%: $(BUILD)/wf_messages_%
	@echo "wf_messages $*"
	$< > $(BUILD)/wf_messages_$*.log || { tail -n 60 $(BUILD)/wf_messages_$*.log; exit 1; }
	tail -n 3 $(BUILD)/wf_messages_$*.log

fault-%: $(BUILD)/wf_messages_%
	@echo "wf_messages $* (must fail)"
	if $< > $(BUILD)/wf_messages_$*.log; then echo "fault $* not caught"; exit 1; fi
	grep -E '$($*_EXPECT)' $(BUILD)/wf_messages_$*.log
	tail -n 3 $(BUILD)/wf_messages_$*.log

pipeline-run-%: $(BUILD)/wf_pipeline_%
	@echo "wf_pipeline $*"
	$< > $(BUILD)/wf_pipeline_$*.log || { tail -n 60 $(BUILD)/wf_pipeline_$*.log; exit 1; }
	tail -n 3 $(BUILD)/wf_pipeline_$*.log

pipeline-fault-%: $(BUILD)/wf_pipeline_%
	@echo "wf_pipeline $* (must fail)"
	if $< > $(BUILD)/wf_pipeline_$*.log; then echo "fault $* not caught"; exit 1; fi
	grep -F '$($*_EXPECT)' $(BUILD)/wf_pipeline_$*.log
	tail -n 3 $(BUILD)/wf_pipeline_$*.log

.SECONDARY:
