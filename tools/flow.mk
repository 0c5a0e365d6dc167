# DEFAULT SIMULATOR
SIM ?= poppy

# ELABORATION CHECK
# Each macro model is read as trusted text and kept as a black box.
ELAB_BOXES = $(foreach file,$(MACRO_FILES),--ours $(file) --blackbox $(basename $(notdir $(file))))
ELAB_FINDINGS := ^ERROR|\[LINT-0|\[SV-226\]|\[SV-233\]

# $(1) build, $(2) log, $(3) top and $(4) file list when not the home node's
define elab_run
gatesyn lint --top $(or $(3),$(TOP)) --rules chip --no-latches $(ELAB_BOXES) $(RTL_INCLUDES) \
  -f $(or $(4),$(call rtl_list,$(1))) > $(2) 2>&1; \
status=$$?; cat $(2); \
test $$status -eq 0 && ! grep -Eq '$(ELAB_FINDINGS)' $(2)
endef

# SYNTHESIS
# A clock relaxed by synthesis (FLOW-042) makes every slack in the reports meaningless.
SYNTH_FINDINGS := ^ERROR|FLOW-042

# $(1) build, $(2) output folder, $(3) defines (NAME=VALUE), if any
define synth_run
SYNTH_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" DONT_USE="$(DONT_USE)" SYNTH_DEFINES="$(3)" \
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
FLOW_TOOLS := gatesyn poppy laypnr eqcheck

# LAYOUT
# The stock flow copies the synthesis netlist and SDC in its synth step, and the second
# call marks both copies old (-o) so that no later step runs synthesis again. The stock
# scripts do not read PNR_ALIGN_VIRTUAL_CLOCKS, so a floorplan hook has the virtual clock of
# the port delays follow the insertion delay of the tree from there on. The large build also
# repairs its routed design on extracted parasitics (route_repair.tcl).
LAYOUT_EXE := $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_ROUTE_REPAIR_BUILDS := large
layout_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(CURDIR)/tools/align_clocks.tcl \
  $(if $(filter $(1),$(PNR_ROUTE_REPAIR_BUILDS)),POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/route_repair.tcl) \
  PNR_BUILD=$(1) WORK_HOME=$(CURDIR)/$(2) PNR_SYNTH_DIR=$(CURDIR)/$(3)
layout_results = $(CURDIR)/$(2)/results/asap7/$(TOP)_$(1)/base

# $(1) build, $(2) output folder, $(3) synthesis folder
define layout_run
rm -rf $(2) && mkdir -p $(2) && \
$(call layout_flow,$(1),$(2),$(3)) synth > $(2)/layout.log 2>&1 && \
$(call layout_flow,$(1),$(2),$(3)) -o $(call layout_results,$(1),$(2))/1_2_yosys.v \
  -o $(call layout_results,$(1),$(2))/1_2_yosys.sdc finish >> $(2)/layout.log 2>&1; \
status=$$?; grep -E '^\[?(ERROR|Error)' $(2)/layout.log | head -20; test $$status -eq 0
endef

# EQUIVALENCE
# The reference keeps the macros as black boxes. The job names their Liberty files, so that
# the stages of synthesis, which instantiate them, guide the search. The reference holds x
# for selections that no case arm covers and for reads past the row of a one-row RAM wrapper
# (findings.txt of gatesyn ref), so an x of the reference may take any value (golden_x:
# dont_care). The reference keeps the reset synchronizer as one two-bit register, which
# leaves each flip-flop of the netlist's synchronizer without a partner of its own under
# the rule on pulses at clocks and clears, so that rule is off (control_rule: off) and such
# pulses go unchecked. Exit 0 alone is a pass.
EQ_BUDGET_S ?= 5400
EQ_THREADS ?= 4
comma := ,
empty :=
space := $(empty) $(empty)
eq_libs = $(subst $(space),$(comma)$(space),$(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),'$(lib)'))

# Log of an equivalence run in folder $(1)
equivalence_log = $(1)/eqcheck.out

# $(1) build, $(2) netlist, $(3) work folder, $(4) stages folder of synthesis, $(5) defines, if any
define equivalence_run
rm -rf $(3) && mkdir -p $(3)/in && \
gatesyn ref --top $(TOP) $(foreach file,$(MACRO_FILES),--blackbox $(basename $(notdir $(file)))) \
  $(RTL_INCLUDES) $(foreach define,$(5),-D $(define)) -o $(3)/in/ref.v --findings $(3)/findings.txt \
  -f $(call rtl_list,$(1)) -f $(MACRO_LIST) > $(3)/ref.log 2>&1 && \
cp $(2) $(3)/in/net.v && \
printf '%s\n' \
  'input_paths:' \
  "  - ['in/ref.v']" \
  "  - ['in/net.v']" \
  "verilog_design1_top: '$(TOP)'" \
  "verilog_design2_top: '$(TOP)'" \
  "liberty_files: [$(eq_libs)]" \
  'mode: replace' \
  'golden_x: dont_care' \
  'control_rule: off' \
  'coarse_cells: true' \
  "clock: ['clk_i']" \
  "hints: ['$(CURDIR)/$(4)']" \
  'budget_wall_s: $(EQ_BUDGET_S)' \
  'threads: $(EQ_THREADS)' \
  'report_json: report.json' \
  'log_file: eqcheck.log' > $(3)/job.yaml && \
(cd $(3) && eqcheck --config job.yaml > eqcheck.out 2>&1); \
status=$$?; grep -E 'Verdict' $(3)/eqcheck.out | tail -1; test $$status -eq 0
endef

# NETLIST SIMULATION
# Cell models run without their specify blocks, so the netlist runs in zero delay from x.
# $(1) build, $(2) netlist, $(3) bench list, $(4) top, $(5) seed, $(6) plusargs, $(7) cache folder,
# $(8) defines, if any
define netlist_sim_run
poppy sim -nospecify $(foreach define,$(8),+define+$(define)) $(ASAP7_CELL_MODELS) -f $(MACRO_LIST) \
  rtl/wf_cfg_$(1)_pkg.sv rtl/wf_pkg.sv \
  $(2) -f $(3) --top $(4) --seed $(5) --cache $(7) +seed=$(5) $(6)
endef
