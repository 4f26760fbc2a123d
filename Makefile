include tools/tools.mk

TOP         := dgn_top
RTL_LIST    := rtl/dgn.f
MACRO_LIST  := rtl/macros.f
MACRO_FILES := $(shell grep -v '^\s*\#' $(MACRO_LIST) 2>/dev/null)
JOBS        ?= $(shell nproc)
BUILD       := build

include dv/formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: all ci ci-stages formal-all lint lint-verilator lint-slang test elab mutants synth pnr gate loop-accuracy search-full clean

all: ci

# The proofs run first, on their own, because a proof that shares the
# machine with the coverage build can run past its time limit. The other
# stages then run side by side under one jobserver. Every case and mutant
# takes a job slot from it, so no stage waits on a fixed share while
# another has idle slots. The coverage build starts first, because its
# longest cases set the end of the run. -k lets every stage finish and
# report before a failure fails make ci.
ci: lint
	$(MAKE) formal-all; proofs=$$?; \
	$(MAKE) -k -j $(JOBS) ci-stages && exit $$proofs

ci-stages: coverage test mutants elab

# the proofs run side by side
formal-all:
	$(MAKE) -j $(JOBS) formal

lint: lint-verilator lint-slang

# the mutant runner passes LINT_WARNINGS=-Wno-fatal, so only an error stops a mutant's build
lint-verilator:
	verilator --lint-only -Wall $(LINT_WARNINGS) --top-module $(TOP) -Irtl \
	  rtl/lint_waivers.vlt -f $(MACRO_LIST) -f $(RTL_LIST)

lint-slang:
	slang --top $(TOP) -Irtl -Wextra -Werror \
	  -f $(MACRO_LIST) -f $(RTL_LIST)

# ONLY names tests to run instead of the whole suite
test:
	python3 dv/tests/run_suite.py --jobs $(JOBS) $(addprefix --only ,$(ONLY))

elab:
	$(DGN_ELAB) --top $(TOP) -I rtl $(addprefix --ours ,$(MACRO_FILES)) -f $(RTL_LIST)

mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)

loop-accuracy:
	python3 dv/unit/loop/accuracy.py --runs 100 --seconds 20

# target 1 on the L5 code, close to an hour with its case script
search-full:
	python3 dv/tests/run_case.py dv/tests/long/search_full.py

synth:
	$(MAKE) -f tools/synth.mk synth

# every unit is laid out and checked, then the gate-level runs, whatever
# the layout gave
pnr:
	$(MAKE) -f tools/pnr.mk pnr; layout=$$?; $(MAKE) gate && exit $$layout

gate:
	$(MAKE) -f tools/gate.mk gate

clean:
	rm -rf $(BUILD)
