include tools/tools.mk

TOP            := dgn_top
SDC            := syn/dgn.sdc
SYNTH_DIR      := build/synth
CELL_TARGET    := 45000
SYNTH_THREADS  ?= $(shell nproc)
PYTHON         ?= python3

# the integrator's list, or every rtl file until it exists
RTL_LIST       := $(if $(wildcard rtl/dgn.f),rtl/dgn.f,$(SYNTH_DIR)/dgn.f)

# ASAP7 slow corner, RVT
LIB_DIR        := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS      := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS     := $(sort $(wildcard $(LIB_DIR)/fakeram7_*.lib $(LIB_DIR)/fakeregfile_*.lib))
DONT_USE       := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# the main build gives the netlist and its figures; the speed build only
# shows how deep the logic is
SYNTH_ENV = SYNTH_TOP='$(TOP)' \
            SYNTH_FILE_LIST='$(RTL_LIST)' \
            SYNTH_SDC='$(SDC)' \
            SYNTH_THREADS='$(SYNTH_THREADS)' \
            SYNTH_LIBS='$(SLOW_LIBS)' \
            SYNTH_MACRO_LIBS='$(MACRO_LIBS)' \
            SYNTH_DONT_USE='$(DONT_USE)'

.PHONY: synth synth-check

synth: synth-check
	@mkdir -p $(SYNTH_DIR)/main $(SYNTH_DIR)/speed
	@if [ "$(RTL_LIST)" = "$(SYNTH_DIR)/dgn.f" ]; then \
	  { echo '+incdir+rtl'; ls rtl/*.v; } > $(SYNTH_DIR)/dgn.f; \
	fi
	@rm -f $(SYNTH_DIR)/main/* $(SYNTH_DIR)/speed/* $(SYNTH_DIR)/summary.txt
	@date +%s > $(SYNTH_DIR)/start.txt
	$(SYNTH_ENV) SYNTH_GOAL=balanced SYNTH_OUT=$(SYNTH_DIR)/main \
	  $(DGN_SYNTH) --run-record $(SYNTH_DIR)/main/run.json tools/synth.tcl \
	  > $(SYNTH_DIR)/main/log.txt 2>&1 || { tail -20 $(SYNTH_DIR)/main/log.txt; exit 1; }
	$(SYNTH_ENV) SYNTH_GOAL=speed SYNTH_OUT=$(SYNTH_DIR)/speed \
	  $(DGN_SYNTH) --run-record $(SYNTH_DIR)/speed/run.json tools/synth.tcl \
	  > $(SYNTH_DIR)/speed/log.txt 2>&1 || { tail -20 $(SYNTH_DIR)/speed/log.txt; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start.txt) )) > $(SYNTH_DIR)/seconds.txt
	$(PYTHON) tools/synth_report.py --top $(TOP) --target $(CELL_TARGET) \
	  --clocks core_clk fe_clk --main $(SYNTH_DIR)/main --speed $(SYNTH_DIR)/speed \
	  --seconds $(SYNTH_DIR)/seconds.txt --macro-libs $(MACRO_LIBS) \
	  --summary $(SYNTH_DIR)/summary.txt

synth-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SLOW_LIBS); do \
	  test -f $$lib || { echo "synth: missing $$lib"; exit 1; }; \
	done
	@test -n "$(MACRO_LIBS)" || { echo "synth: no macro Liberty files in $(LIB_DIR)"; exit 1; }
