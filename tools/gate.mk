include tools/tools.mk

GATE_DIR      := build/gate
GATE_NETLIST  := build/synth/main/dgn_top.v
GATE_CASE     ?= search_auto_handoff
GATE_SIM      ?= poppy sim -nospecify --timescale 1ps/1ps
CELL_MODELS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
RTL_FILES     := $(shell grep -v '^\s*[+\#-]' rtl/dgn.f) rtl/dgn_defs.vh
PYTHON        ?= python3

.PHONY: gate gate-files gate-reset gate-case

gate: gate-reset gate-case

# make synth fails on its cell target, but still writes the netlist, which
# is all that is needed here
$(GATE_NETLIST): $(RTL_FILES)
	-$(MAKE) -f tools/synth.mk synth SYNTH_THREADS=4
	@test $(GATE_NETLIST) -nt rtl/dgn.f || { echo "gate: make synth wrote no new netlist"; exit 1; }
	@touch $(GATE_NETLIST)

gate-files: $(GATE_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo "+incdir+rtl"; echo "-f rtl/macros.f"; echo "$(GATE_NETLIST)"; \
	  for model in $(CELL_MODELS); do echo $$model; done; } > $(GATE_DIR)/design.f
	@{ echo "dv/tb/dgn_tb_pkg.sv"; echo "-f $(GATE_DIR)/design.f"; echo "dv/tb/dgn_tb.sv"; } \
	  > $(GATE_DIR)/case.f
	@{ echo "-f $(GATE_DIR)/design.f"; echo "dv/tb/dgn_gate_reset_tb.sv"; } > $(GATE_DIR)/reset.f

# every register starts unknown, as the four-state run does without a
# random start
gate-reset: gate-files
	$(GATE_SIM) -f $(GATE_DIR)/reset.f --top dgn_gate_reset_tb > $(GATE_DIR)/reset.txt 2>&1; \
	  status=$$?; tail -3 $(GATE_DIR)/reset.txt; \
	  test $$status -eq 0 && grep -q '^dgn_gate_reset_tb summary: PASS' $(GATE_DIR)/reset.txt

gate-case: gate-files
	DGN_SIM='$(GATE_SIM)' DGN_SIM_RANDOM_INIT='' \
	  $(PYTHON) dv/tests/run_case.py $(GATE_CASE) --file-list $(GATE_DIR)/case.f \
	  --out $(GATE_DIR)/$(GATE_CASE)
