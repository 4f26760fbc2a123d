include tools/tools.mk

PNR_UNITS     ?= dgn_lane dgn_sample_front dgn_host_port dgn_loop_proc dgn_chan_seq dgn_acq_engine
PNR_DIR       := $(abspath build/pnr)
PNR_CONFIG    := $(abspath syn/layout/config.mk)
PNR_SDC       := syn/layout/unit.sdc
PNR_CORES     ?= 4
PNR_EQ_WALL   ?= 3000
PNR_ROUTER    ?= /usr/local/bin/laypnr
PNR_EQ        ?= eqcheck
PYTHON        ?= python3
RTL_LIST      := rtl/dgn.f

LIB_DIR       := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS     := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS    := $(sort $(wildcard $(LIB_DIR)/fakeram7_*.lib $(LIB_DIR)/fakeregfile_*.lib))
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
RTL_SOURCES    = $(shell grep -v '^\s*[+\#-]' $(RTL_LIST))

# The units run on the core clock alone, but for the sample front. With two
# clocks the check of pulses on clocks and clears is off.
eq_clocks      = $(if $(filter dgn_sample_front,$(1)),fe_clk core_clk,clk)
comma         := ,
comma_list     = $(subst $(eval) ,$(comma) ,$(foreach word,$(1),'$(word)'))

# the flow's own folders for one unit
flow_results   = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
flow_reports   = $(PNR_DIR)/$(1)/flow/reports/asap7/$(1)/base
flow_logs      = $(PNR_DIR)/$(1)/flow/logs/asap7/$(1)/base
FLOW_MAKE      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) \
                 WORK_HOME=$(PNR_DIR)/$(1)/flow \
                 SYNTH_NETLIST_FILES=$(PNR_DIR)/$(1)/synth/$(1).v \
                 OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES)

.PHONY: pnr
.PHONY: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS))
.PHONY: $(addprefix pnr-flow-,$(PNR_UNITS)) $(addprefix pnr-eq-,$(PNR_UNITS))
.PHONY: $(addprefix pnr-report-,$(PNR_UNITS))

# every unit is laid out, also after one that misses; the table decides
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory -f tools/pnr.mk pnr-$$unit; done; true
	$(PYTHON) syn/layout/check.py --table $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/summary.txt)

# each stage goes on after a failed one, so that the figures of a unit
# that misses are still written; the report check decides
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	-$(MAKE) --no-print-directory -f tools/pnr.mk pnr-synth-$*
	-$(MAKE) --no-print-directory -f tools/pnr.mk pnr-flow-$*
	-$(MAKE) --no-print-directory -f tools/pnr.mk pnr-eq-$*
	$(MAKE) --no-print-directory -f tools/pnr.mk pnr-report-$*

$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/synth && mkdir -p $(PNR_DIR)/$*/synth
	SYNTH_TOP='$*' SYNTH_FILE_LIST='$(RTL_LIST)' SYNTH_SDC='$(PNR_SDC)' \
	  SYNTH_THREADS='$(PNR_CORES)' SYNTH_LIBS='$(SLOW_LIBS)' \
	  SYNTH_MACRO_LIBS='$(MACRO_LIBS)' SYNTH_DONT_USE='$(DONT_USE)' \
	  SYNTH_GOAL=balanced SYNTH_OUT=$(PNR_DIR)/$*/synth SYNTH_STAGES=$(PNR_DIR)/$*/synth/stages \
	  $(DGN_SYNTH) --run-record $(PNR_DIR)/$*/synth/run.json tools/synth.tcl \
	  > $(PNR_DIR)/$*/synth/log.txt 2>&1 || { tail -20 $(PNR_DIR)/$*/synth/log.txt; exit 1; }
	@! grep -n '^ERROR\|\[SDC-002\]' $(PNR_DIR)/$*/synth/log.txt

# The first call only copies the netlist in. The second one is told that the
# netlist and its constraints are up to date, or it would redo them.
$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%:
	@rm -rf $(PNR_DIR)/$*/flow && mkdir -p $(PNR_DIR)/$*/flow
	$(call FLOW_MAKE,$*) synth > $(PNR_DIR)/$*/flow/make.txt 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/flow/make.txt; exit 1; }
	$(call FLOW_MAKE,$*) -o $(call flow_results,$*)/1_2_yosys.v \
	  -o $(call flow_results,$*)/1_2_yosys.sdc finish >> $(PNR_DIR)/$*/flow/make.txt 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/flow/make.txt; exit 1; }

# The check refuses inputs in its working folder, so they lie one folder below.
$(addprefix pnr-eq-,$(PNR_UNITS)): pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	$(DGN_SYNTH) ref --top $* $(addprefix --lib ,$(MACRO_LIBS)) \
	  -o $(PNR_DIR)/$*/eq/in/ref.v --findings $(PNR_DIR)/$*/eq/in/findings.txt \
	  -I rtl $(RTL_SOURCES) > $(PNR_DIR)/$*/eq/ref_log.txt 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/eq/ref_log.txt; exit 1; }
	cp $(call flow_results,$*)/6_final.v $(PNR_DIR)/$*/eq/in/routed.v
	cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$*'"; \
	  echo "verilog_design2_top: '$*'"; \
	  echo "liberty_files: [$(call comma_list,$(SLOW_LIBS) $(MACRO_LIBS))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(call comma_list,$(call eq_clocks,$*))]"; \
	  $(if $(word 2,$(call eq_clocks,$*)),echo "control_rule: off";) \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: report.json"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	} > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && $(PNR_EQ) --config job.yaml > log.txt 2>&1; \
	  echo $$? > status.txt; tail -1 log.txt

$(addprefix pnr-report-,$(PNR_UNITS)): pnr-report-%:
	$(PYTHON) syn/layout/check.py --unit $* \
	  --reports $(call flow_reports,$*) --logs $(call flow_logs,$*) \
	  --equivalence $(PNR_DIR)/$*/eq/status.txt \
	  --summary $(PNR_DIR)/$*/summary.txt
