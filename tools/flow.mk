# DEFAULT SIMULATOR
SIM ?= poppy

# ELABORATION CHECK
# Each macro model is read as trusted text and kept as a black box.
ELAB_BOXES = $(foreach file,$(MACRO_FILES),--ours $(file) --blackbox $(basename $(notdir $(file))))
ELAB_FINDINGS := ^ERROR|\[LINT-0|\[SV-226\]|\[SV-233\]

# $(1) build, $(2) log
define elab_run
gatesyn lint --top $(TOP) --rules chip --no-latches $(ELAB_BOXES) $(RTL_INCLUDES) \
  -f $(call rtl_list,$(1)) > $(2) 2>&1; \
status=$$?; cat $(2); \
test $$status -eq 0 && ! grep -Eq '$(ELAB_FINDINGS)' $(2)
endef

# SYNTHESIS
# A clock relaxed by synthesis (FLOW-042) makes every slack in the reports meaningless.
SYNTH_FINDINGS := ^ERROR|FLOW-042

# $(1) build, $(2) output folder
define synth_run
SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" DONT_USE="$(DONT_USE)" \
  gatesyn tools/synth.tcl $(TOP) $(call rtl_list,$(1)) $(SDC) $(2) > $(2)/synth.log 2>&1; \
status=$$?; grep -E '^(ERROR|Warning|Note: \[FLOW-04)' $(2)/synth.log; \
grep -h 'FLOW-040' $(2)/synth.log >> $(2)/summary.rpt; \
test $$status -eq 0 && ! grep -Eq '$(SYNTH_FINDINGS)' $(2)/synth.log
endef

# SIMULATOR
FLOW_SIMULATORS := poppy

ifeq ($(SIM),poppy)
SIM_FAIL_PATTERN := ^(ERROR|FATAL)

# $(1) bench, $(2) build, $(3) model folder
define sim_build
poppy elab $(RTL_INCLUDES) $(call bench_rtl,$(1),$(2)) -f $(call bench_list,$(1)) \
  --top $(call bench_top,$(1))
endef

# $(1) bench, $(2) build, $(3) model folder, $(4) seed, $(5) plusargs
define sim_run
poppy sim $(RTL_INCLUDES) $(call bench_rtl,$(1),$(2)) -f $(call bench_list,$(1)) \
  --top $(call bench_top,$(1)) --seed $(4) --cache $(3)/cache +seed=$(4) $(5)
endef
endif

# TOOL CHECK
FLOW_TOOLS := gatesyn poppy
