# line and branch coverage of the block on a Verilator build of the testbench

COVERAGE_DIR    ?= build/coverage
COVERAGE_JOBS   ?= $(or $(JOBS),$(shell nproc))
COVERAGE_GOAL   ?= 90
COVERAGE_BINARY := $(COVERAGE_DIR)/obj/Vdgn_tb

# the testbench's own warnings are not fatal; lint of the RTL is make lint's job
COVERAGE_FLAGS := --binary --timing --assert \
  --coverage-line --coverage-user \
  --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style

# Loops over a lane row are unrolled so that their indices fold to constants,
# and the model is compiled at -O2, which runs the cases two to three times
# faster for the same build time. Every delay of the testbench is nonzero.
COVERAGE_FLAGS += --unroll-count 1024 --no-sched-zero-delay
COVERAGE_FLAGS += -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"

.PHONY: coverage coverage-build coverage-report

coverage: coverage-build
	@status=0; \
	python3 dv/coverage/run.py --binary $(COVERAGE_BINARY) --out $(COVERAGE_DIR) \
	  --jobs $(COVERAGE_JOBS) || status=1; \
	python3 dv/coverage/report.py --out $(COVERAGE_DIR) --goal $(COVERAGE_GOAL) || status=1; \
	exit $$status

# verilator skips unchanged sources and make rebuilds only what changed
coverage-build:
	@mkdir -p $(COVERAGE_DIR)/obj
	@echo "coverage build: $(COVERAGE_DIR)/build.log"
	@verilator $(COVERAGE_FLAGS) -f dv/tb/tb.f --top-module dgn_tb \
	  -Mdir $(COVERAGE_DIR)/obj -j $(COVERAGE_JOBS) > $(COVERAGE_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(COVERAGE_DIR)/build.log; exit 1; }

coverage-report:
	python3 dv/coverage/report.py --out $(COVERAGE_DIR) --goal $(COVERAGE_GOAL)
