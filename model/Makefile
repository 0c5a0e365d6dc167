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

# L2 MESSAGE MODEL CONFIGURATIONS
L2_MESSAGES_RUNS := races poison timeout
l2m_races_SET := OP_LIMIT=5
l2m_races_COVERS := fill putx upg fwd wait
l2m_poison_SET := GEN_COUNT=2 POISON_LIMIT=1 QUERY_LIMIT=0
l2m_poison_COVERS := pair
l2m_timeout_SET := GEN_COUNT=2 TIMEOUT_LIMIT=1 QUERY_LIMIT=0
l2m_timeout_COVERS := late failed

# These runs must fail with one of the given messages
L2_MESSAGES_FAULTS := wb_nodata upg_kept ack_first victim_gap held_pair
l2m_wb_nodata_SET := WB_NODATA=true
l2m_wb_nodata_EXPECT := memory holds the last store|stale
l2m_upg_kept_SET := UPG_KEPT=true
l2m_upg_kept_EXPECT := every copy holds the last store|no request or held pair
l2m_ack_first_SET := ACK_FIRST=true
l2m_ack_first_EXPECT := left behind by two fills
l2m_victim_gap_SET := VICTIM_GAP=true
l2m_victim_gap_EXPECT := one request per line|memory holds the last store|stale|WB_STALE to an entry that holds dirty data
l2m_held_pair_SET := POISON_LIMIT=1 QUERY_LIMIT=0 HOLD_EXPIRY=false
l2m_held_pair_EXPECT := deadlock

# L2 PIPELINE MODEL CONFIGURATIONS
L2_PIPELINE_RUNS := clean deep ways
l2p_clean_SET :=
l2p_clean_COVERS := meet evict walk snoop park fwd putx
l2p_deep_SET := CORE_OPS=4
l2p_deep_COVERS := meet evict walk snoop park fwd putx
l2p_ways_SET := WAYS=2 LINES=3 BINV_LIMIT=0
l2p_ways_COVERS := ways meet walk park

# These runs must fail with one of the given messages
L2_PIPELINE_FAULTS := wb_bypass victim_order mshr_bypass way_bypass walk_wake reserved_way early_fill stale_early
l2p_wb_bypass_SET := NO_WB_BYPASS=true
l2p_wb_bypass_EXPECT := memory is stale|one request per line|WB_STALE to an entry that holds its line
l2p_victim_order_SET := VICTIM_FIRST=true
l2p_victim_order_EXPECT := victim copy misses a store
l2p_mshr_bypass_SET := NO_MSHR_BYPASS=true
l2p_mshr_bypass_EXPECT := for a UPG that kept its line
l2p_way_bypass_SET := NO_WAY_BYPASS=true
l2p_way_bypass_EXPECT := a way is reserved by one MSHR
l2p_walk_wake_SET := WALK_WAKE_ONLY=true
l2p_walk_wake_EXPECT := deadlock
l2p_reserved_way_SET := RESERVED_INVALID=true
l2p_reserved_way_EXPECT := a way is reserved by one MSHR
l2p_early_fill_SET := EARLY_FILL_DONE=true
l2p_early_fill_EXPECT := fill installs a stale line|stale fill buffer|fill buffer was freed
l2p_stale_early_SET := STALE_EARLY=true
l2p_stale_early_EXPECT := victim copy into a freed writeback entry

.PHONY: all messages pipeline l2-messages l2-pipeline
all: messages pipeline l2-messages l2-pipeline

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

keep_covers_of = $(if $(1),-e '/^ *cover "/{/cover "\($(subst $(space),\|,$(1))\):/!d;}',-e '/^ *cover "/d')

$(BUILD)/wf_l2_messages_%.m: wf_l2_messages.m Makefile | $(BUILD)
	sed $(foreach setting,$(l2m_$*_SET),$(call set_constant,$(setting))) $(call keep_covers_of,$(l2m_$*_COVERS)) $< > $@

$(BUILD)/wf_l2_pipeline_%.m: wf_l2_pipeline.m Makefile | $(BUILD)
	sed $(foreach setting,$(l2p_$*_SET),$(call set_constant,$(setting))) $(call keep_covers_of,$(l2p_$*_COVERS)) $< > $@

$(BUILD)/wf_messages_%.c: $(BUILD)/wf_messages_%.m
	$(RUMUR) $(RUMUR_FLAGS) $(if $($*_BOUND),--bound $($*_BOUND)) --output $@ $<

$(BUILD)/wf_pipeline_%.c: $(BUILD)/wf_pipeline_%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/wf_l2_messages_%.c: $(BUILD)/wf_l2_messages_%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/wf_l2_pipeline_%.c: $(BUILD)/wf_l2_pipeline_%.m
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

l2-messages: $(addprefix l2-messages-run-,$(L2_MESSAGES_RUNS)) $(addprefix l2-messages-fault-,$(L2_MESSAGES_FAULTS))

.PHONY: l2-messages-run-% l2-messages-fault-%
l2-messages-run-%: $(BUILD)/wf_l2_messages_%
	@echo "wf_l2_messages $*"
	$< > $(BUILD)/wf_l2_messages_$*.log || { tail -n 60 $(BUILD)/wf_l2_messages_$*.log; exit 1; }
	tail -n 3 $(BUILD)/wf_l2_messages_$*.log

l2-messages-fault-%: $(BUILD)/wf_l2_messages_%
	@echo "wf_l2_messages $* (must fail)"
	if $< > $(BUILD)/wf_l2_messages_$*.log; then echo "fault $* not caught"; exit 1; fi
	grep -E '$(l2m_$*_EXPECT)' $(BUILD)/wf_l2_messages_$*.log
	tail -n 3 $(BUILD)/wf_l2_messages_$*.log

l2-pipeline: $(addprefix l2-pipeline-run-,$(L2_PIPELINE_RUNS)) $(addprefix l2-pipeline-fault-,$(L2_PIPELINE_FAULTS))

.PHONY: l2-pipeline-run-% l2-pipeline-fault-%
l2-pipeline-run-%: $(BUILD)/wf_l2_pipeline_%
	@echo "wf_l2_pipeline $*"
	$< > $(BUILD)/wf_l2_pipeline_$*.log || { tail -n 60 $(BUILD)/wf_l2_pipeline_$*.log; exit 1; }
	tail -n 3 $(BUILD)/wf_l2_pipeline_$*.log

l2-pipeline-fault-%: $(BUILD)/wf_l2_pipeline_%
	@echo "wf_l2_pipeline $* (must fail)"
	if $< > $(BUILD)/wf_l2_pipeline_$*.log; then echo "fault $* not caught"; exit 1; fi
	grep -E '$(l2p_$*_EXPECT)' $(BUILD)/wf_l2_pipeline_$*.log
	tail -n 3 $(BUILD)/wf_l2_pipeline_$*.log

.SECONDARY:
