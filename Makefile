TOP ?= wf_home_node
BUILDS := small large
BUILD_DIR := build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1800

# FLOW TOOLS
# The include sets the default simulator, so it comes before anything that depends on SIM.
include tools/flow.mk

# SOURCES
RTL_LIST_DIR ?= rtl
RTL_INCLUDES := -Irtl
LINT_WAIVERS ?= lint/verilator_waivers.vlt
MACRO_LIST := rtl/macros.f
MACRO_FILES := $(shell sed -e 's://.*::' $(MACRO_LIST))
rtl_list = $(RTL_LIST_DIR)/wf_$(1).f

# The private L2 is a block of its own, built against either fabric build.
L2_TOP := wf_l2
l2_list = rtl/l2/wf_l2_$(1).f

# ASAP7
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(foreach group,AO INVBUF OA SEQ SIMPLE,\
  $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
MACRO_LIBS := $(foreach file,$(MACRO_FILES),$(ASAP7_LIB_DIR)/$(basename $(notdir $(file))).lib)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/wf_home_node.sdc
ASAP7_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

# TESTBENCHES
# The top-level bench is dv (tb.f, top wf_tb) and a unit bench is dv/unit/NAME
# (files.f, top tb_NAME). A bench list names the testbench sources and C model
# from the repository root, and a unit bench also names the RTL of its unit.
HOME_TEST_LISTS := $(filter-out dv/unit/l2_%,$(wildcard dv/tests.txt dv/unit/*/tests.txt))
TEST_LISTS := $(HOME_TEST_LISTS) $(wildcard dv/unit/l2_*/tests.txt dv/l2/tests.txt)
KNOWN_ISSUES := dv/known_issues.txt
SIM_DIR := $(BUILD_DIR)/sim/$(SIM)
bench_list = $(firstword $(wildcard $(1)/tb.f $(1)/files.f))
bench_top = $(if $(filter dv,$(1)),wf_tb,$(if $(filter dv/l2,$(1)),wf_l2_tb,tb_$(notdir $(1))))
bench_rtl = $(if $(filter dv,$(1)),-f $(call rtl_list,$(2)),$(if $(filter dv/l2,$(1)),-f $(call \
  l2_list,$(2)),rtl/wf_cfg_$(2)_pkg.sv rtl/wf_pkg.sv)) -f $(MACRO_LIST)
model_dir = $(SIM_DIR)/$(subst /,_,$(1))_$(2)
test_model = $(call model_dir,$($(1).bench),$($(1).build))

# COVERAGE
# A coverage run builds its own models in their own folder, and each test writes one data file.
# Its tests are short and its models large, so the model is compiled at -O1 and its run-once code
# (constructors and the registration of every coverage point) without optimization.
VERILATOR_OPT := -CFLAGS -O2
COVERAGE ?=
ifneq ($(COVERAGE),)
SIM_DIR := $(BUILD_DIR)/coverage
VERILATOR_OPT := --coverage-line --coverage-user dv/coverage.vlt \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
coverage_args = +verilator+coverage+file+$(SIM_DIR)/data/$(1).dat
endif

# SIMULATOR
# Verilator compiles every source as C++, so the C model is compiled apart.
ifeq ($(SIM),verilator)
VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
SIM_FAIL_PATTERN := ^%(Error|Fatal)

define sim_build
mkdir -p $(3)/c && rm -f $(3)/c/*.o $(3)/simv && \
grep -Ev '\.c[[:space:]]*$$' $(call bench_list,$(1)) > $(3)/bench_sv.f && \
for source in $$(grep -E '\.c[[:space:]]*$$' $(call bench_list,$(1))); do \
  gcc -O2 -I$(VERILATOR_ROOT)/include/vltstd -c $$source -o $(3)/c/$$(basename $$source .c).o || exit 1; \
done && \
verilator --binary --timing --assert -O2 -j 8 --x-assign unique --x-initial unique -Wno-fatal \
  $(VERILATOR_OPT) --top-module $(call bench_top,$(1)) -Mdir $(3) -o simv $(RTL_INCLUDES) \
  $(call bench_rtl,$(1),$(2)) -f $(3)/bench_sv.f $$(find $(CURDIR)/$(3)/c -name '*.o')
endef

define sim_run
$(3)/simv +verilator+seed+$(4) +verilator+rand+reset+2 +seed=$(4) $(5)
endef
endif

ifeq ($(filter verilator $(FLOW_SIMULATORS),$(SIM)),)
$(error SIM must be one of: verilator $(FLOW_SIMULATORS))
endif

.PHONY: all lint elab test test-results synth formal model check-tools FORCE
all: lint test elab

# LINT
LINT_TARGETS := $(BUILDS:%=lint-%)
.PHONY: $(LINT_TARGETS)
lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	verilator -Wall --lint-only --top-module $(TOP) $(RTL_INCLUDES) $(LINT_WAIVERS) \
	  -f $(call rtl_list,$*) -f $(MACRO_LIST)
	slang --top $(TOP) -Werror $(RTL_INCLUDES) -f $(call rtl_list,$*) -f $(MACRO_LIST)
	verilator -Wall --lint-only --top-module $(L2_TOP) $(RTL_INCLUDES) $(LINT_WAIVERS) \
	  -f $(call l2_list,$*) -f $(MACRO_LIST)
	slang --top $(L2_TOP) -Werror $(RTL_INCLUDES) -f $(call l2_list,$*) -f $(MACRO_LIST)

# ELABORATION
ELAB_TARGETS := $(BUILDS:%=elab-%) $(BUILDS:%=elab-l2-%)
.PHONY: $(ELAB_TARGETS)
elab: $(ELAB_TARGETS)

$(BUILDS:%=elab-%): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@$(call elab_run,$*,$(BUILD_DIR)/elab/$*.log) || \
	  { echo "elaboration check of the $* build failed, see $(BUILD_DIR)/elab/$*.log" >&2; exit 1; }

$(BUILDS:%=elab-l2-%): elab-l2-%:
	@mkdir -p $(BUILD_DIR)/elab
	@$(call elab_run,$*,$(BUILD_DIR)/elab/l2_$*.log,$(L2_TOP),$(call l2_list,$*)) || \
	  { echo "elaboration check of the L2, $* fabric, failed, see $(BUILD_DIR)/elab/l2_$*.log" >&2; exit 1; }

# SYNTHESIS
SYNTH_TARGETS := $(BUILDS:%=synth-%)
.PHONY: $(SYNTH_TARGETS)
synth: $(SYNTH_TARGETS)

$(SYNTH_TARGETS): synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	@$(call synth_run,$*,$(BUILD_DIR)/synth/$*) || \
	  { echo "synthesis of the $* build failed, see $(BUILD_DIR)/synth/$*/synth.log" >&2; exit 1; }
	@cat $(BUILD_DIR)/synth/$*/summary.rpt

# TESTS
# Each test writes one result line, so that the summary still runs when some fail.
test:
	@rm -rf $(SIM_DIR)/results
	@mkdir -p $(SIM_DIR)
	@python3 scripts/test_list.py $(KNOWN_ISSUES) $(TEST_LISTS) > $(SIM_DIR)/tests.mk
	@$(MAKE) --no-print-directory -j $(JOBS) test-results
	@mkdir -p $(SIM_DIR)/results
	@find $(SIM_DIR)/results -name '*.result' | sort | xargs -r cat | tee $(SIM_DIR)/summary.txt
	@passed=$$(grep -c '^PASS' $(SIM_DIR)/summary.txt); \
	failed=$$(grep -c '^FAIL' $(SIM_DIR)/summary.txt); \
	known=$$(grep -c '^KNOWN' $(SIM_DIR)/summary.txt); \
	[ $$known -eq 0 ] || echo "$$known known issues failed"; \
	[ $$((passed + failed + known)) -gt 0 ] || echo "no test ran" >&2; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$((passed + failed + known)) -gt 0 ]

ifneq ($(filter test-results,$(MAKECMDGOALS)),)
include $(SIM_DIR)/tests.mk
endif

test-results: $(TESTS:%=$(SIM_DIR)/results/%.result)

define model_rule
$(call model_dir,$(1),$(2))/build.done: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "building the $(1) testbench, $(2) build"
	@if ( $$(call sim_build,$(1),$(2),$$(@D)) ) > $$(@D)/build.log 2>&1; then touch $$@; \
	  else echo "testbench $(1) does not build for $(2), see $$(@D)/build.log"; fi
endef
$(foreach model,$(sort $(MODELS)),\
  $(eval $(call model_rule,$(word 1,$(subst :, ,$(model))),$(word 2,$(subst :, ,$(model))))))

.SECONDEXPANSION:
$(SIM_DIR)/results/%.result: $$(call test_model,$$*)/build.done FORCE
	@mkdir -p $(@D) $(SIM_DIR)/logs $(if $(COVERAGE),$(SIM_DIR)/data)
	@log=$(SIM_DIR)/logs/$*.log; \
	if [ -f $< ]; then \
	  timeout $(TEST_TIMEOUT) $(call sim_run,$($*.bench),$($*.build),$(call test_model,$*),$($*.seed),$($*.args) $(call coverage_args,$*)) \
	    > $$log 2>&1; \
	  status=$$?; \
	else \
	  echo "testbench does not build, see $(<D)/build.log" > $$log; status=1; \
	fi; \
	if [ $$status -eq 0 ] && ! grep -Eq '$(SIM_FAIL_PATTERN)' $$log; then result=PASS; else result=FAIL; fi; \
	note="$($*.build) seed $($*.seed)"; \
	if [ -n "$($*.known)" ]; then \
	  if [ $$result = PASS ]; then note="$$note, listed as a known issue but passes"; else result=KNOWN; fi; \
	fi; \
	[ $$result = PASS ] || note="$$note, exit $$status, see $$log"; \
	echo "$$result $* ($$note)" > $@

# LAYOUT AND SIGN-OFF
# make pnr runs outside CI, one build at a time. After synthesis every step of a build runs
# even when an earlier one fails, and so does every build, so that one run shows all of
# them, and the target fails at the end.
PNR_BUILDS ?= small large
PNR_TRAFFIC_BUILDS := small
PNR_TRAFFIC_TEST ?= top_random_bp_1
PNR_DIR := $(BUILD_DIR)/pnr
GATE_DIR := $(BUILD_DIR)/gate
EQ_DIR := $(BUILD_DIR)/eq
traffic_field = $(shell awk '$$1 == "$(PNR_TRAFFIC_TEST)" {print $$$(1)}' dv/tests.txt)
pnr_steps = layout report equivalence reset-x $(if $(filter $(1),$(PNR_TRAFFIC_BUILDS)),traffic)

# LAYOUT SIZES
# The large build is laid out with 1,024 filter sets instead of 2,048, because the whole block
# does not route. Agents, ways and trackers keep their sizes. A build laid out at reduced size
# has a synthesis of its own, in build/synth/<build>_layout.
PNR_DEFINES_large := WF_LAYOUT_SF_SETS=1024
pnr_defines = $(PNR_DEFINES_$(1))
pnr_synth_dir = $(BUILD_DIR)/synth/$(1)$(if $(call pnr_defines,$(1)),_layout)

PNR_TARGETS := $(PNR_BUILDS:%=pnr-%)
.PHONY: pnr $(PNR_TARGETS)
pnr:
	@failed=; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || failed="$$failed $$build"; \
	done; \
	[ -z "$$failed" ] || { echo "make pnr failed for:$$failed" >&2; exit 1; }

$(PNR_TARGETS): pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@failed=; \
	for step in $(call pnr_steps,$*); do \
	  echo "== $* build: $$step"; \
	  $(MAKE) --no-print-directory pnr-$$step-$* || failed="$$failed $$step"; \
	done; \
	if [ -n "$$failed" ]; then echo "$* build failed:$$failed" >&2; exit 1; fi; \
	echo "$* build passed: $(call pnr_steps,$*)"

pnr-synth-%:
	@mkdir -p $(call pnr_synth_dir,$*)
	@$(call synth_run,$*,$(call pnr_synth_dir,$*),$(call pnr_defines,$*)) || \
	  { echo "synthesis of the $* build failed, see $(call pnr_synth_dir,$*)/synth.log" >&2; exit 1; }
	@cat $(call pnr_synth_dir,$*)/summary.rpt

pnr-layout-%:
	@$(call layout_run,$*,$(PNR_DIR)/$*,$(call pnr_synth_dir,$*)) || \
	  { echo "layout of the $* build failed, see $(PNR_DIR)/$*/layout.log" >&2; exit 1; }

pnr-report-%:
	@python3 scripts/pnr_report.py $(PNR_DIR)/$*

pnr-equivalence-%:
	@$(call equivalence_run,$*,$(call layout_results,$*,$(PNR_DIR)/$*)/6_final.v,$(EQ_DIR)/$*,$(call \
	  pnr_synth_dir,$*)/stages,$(call pnr_defines,$*)) || \
	  { echo "equivalence of the routed $* netlist is not proven, see $(call equivalence_log,$(EQ_DIR)/$*)" >&2; exit 1; }

# The bench starts a netlist from x, holds the inputs idle and checks the control outputs. It
# runs on the synthesized netlist and on the routed one.
pnr-reset-x-%:
	@mkdir -p $(GATE_DIR)/$*
	@failed=; \
	for stage in synthesized routed; do \
	  if [ $$stage = synthesized ]; then netlist=$(call pnr_synth_dir,$*)/$(TOP).v; \
	  else netlist=$(call layout_results,$*,$(PNR_DIR)/$*)/6_final.v; fi; \
	  log=$(GATE_DIR)/$*/reset_x_$$stage.log; \
	  $(call netlist_sim_run,$*,$$netlist,dv/gate/reset_x.f,wf_reset_x_tb,1,,$(GATE_DIR)/$*/cache_$$stage,$(call \
	    pnr_defines,$*)) \
	    > $$log 2>&1; status=$$?; echo "$$stage: $$(tail -1 $$log)"; \
	  [ $$status -eq 0 ] && ! grep -Eq '$(SIM_FAIL_PATTERN)' $$log || failed="$$failed $$stage"; \
	done; \
	[ -z "$$failed" ] || { echo "reset from x failed on the$$failed $* netlist, see $(GATE_DIR)/$*" >&2; exit 1; }

pnr-traffic-%:
	@mkdir -p $(GATE_DIR)/$*
	@log=$(GATE_DIR)/$*/traffic.log; \
	$(call netlist_sim_run,$*,$(call pnr_synth_dir,$*)/$(TOP).v,dv/gate/traffic.f,wf_tb,$(call traffic_field,3),\
	  $(wordlist 4,99,$(shell awk '$$1 == "$(PNR_TRAFFIC_TEST)"' dv/tests.txt)),$(GATE_DIR)/$*/cache,$(call \
	  pnr_defines,$*)) \
	  > $$log 2>&1; status=$$?; tail -1 $$log; \
	[ $$status -eq 0 ] && ! grep -Eq '$(SIM_FAIL_PATTERN)' $$log || \
	  { echo "$(PNR_TRAFFIC_TEST) on the $* netlist failed, see $$log" >&2; exit 1; }

# TARGETS OF THE REQUIREMENTS
# Latency, large-build throughput and throughput with injected errors, each failing below its target.
.PHONY: perf
perf:
	@$(MAKE) --no-print-directory test TEST_LISTS=dv/perf.txt KNOWN_ISSUES=/dev/null; \
	status=$$?; \
	grep -h -E 'latency|throughput|filter bits|injections in the window' $(SIM_DIR)/logs/perf_*.log | \
	  grep -v -E '^(PASS|FAIL)'; \
	exit $$status

# COVERAGE
# The test list runs once in Verilator with line, branch and user coverage, and the merged
# figures fail below their targets, on an unreached cover point of the test plan or on a test
# that left no data. It replaces the plain Verilator run of the home node's tests in CI, and
# the L2's tests run in Verilator apart (test-l2-verilator).
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
.PHONY: coverage
coverage:
	@rm -rf $(BUILD_DIR)/coverage/data
	@mkdir -p $(BUILD_DIR)/coverage/data
	@$(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 TEST_LISTS="$(HOME_TEST_LISTS)"; \
	status=$$?; \
	python3 scripts/coverage.py --run $(BUILD_DIR)/coverage --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan doc/test_plan.rst $(if $(COVERAGE_WORST),--worst $(COVERAGE_WORST)) || status=1; \
	exit $$status

# L2 IN VERILATOR
.PHONY: test-l2-verilator
test-l2-verilator:
	@$(MAKE) --no-print-directory test SIM=verilator TEST_LISTS="$(filter-out $(HOME_TEST_LISTS),$(TEST_LISTS))"

# MUTANTS
# The faults run three at a time next to other work, and the proofs of the equivalent rows follow.
MUTANT_JOBS ?= 3
.PHONY: mutants
mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

# FORMAL PROOFS
# Every dv/formal/NAME.sby runs in build/formal/NAME, and the target fails unless each one passes.
FORMAL_JOBS ?= 4
formal:
	python3 scripts/formal.py --jobs $(FORMAL_JOBS)

# OTHER
model:
	$(MAKE) -C model all

check-tools:
	@for tool in verilator slang eqy sby $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed; it comes with the machine image" >&2; exit 1; }; \
	done
