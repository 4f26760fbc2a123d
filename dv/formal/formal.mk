# proofs of dv/formal, one target per proof, run from the repository root
# with `make formal` (add -j to run them side by side)

FORMAL_DIR   := dv/formal
FORMAL_BUILD := $(abspath $(or $(BUILD),build))/formal
SBY          ?= sby

# file:task for every proof and every reachability check
FORMAL_PROOFS := \
  sample_fifo:words \
  sample_fifo:flush \
  sample_fifo:pointers \
  sample_fifo:reach_flush \
  sample_fifo:reach_order \
  sample_fifo:hazard \
  out_path:prove \
  out_path:cover \
  lane:slots \
  lane:handshake \
  lane:reach_tic \
  lane:reach_hold \
  lane:phase \
  lane:reach_commit \
  sched:terms \
  sched:terms_coherent \
  sched:terms_three \
  sched:reach_skip \
  sched:reach_stop \
  lane_stop:half \
  acq_core:latest

FORMAL_TARGETS := $(addprefix formal-,$(subst :,-,$(FORMAL_PROOFS)))

.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)
	@echo "formal: all $(words $(FORMAL_TARGETS)) proofs ended as expected or as a listed known failure"

# sby exits non-zero unless the task ends as expected, so a failed,
# undecided or timed-out proof stops make here, unless known_failures.txt
# lists it with its reason, in which case it is reported as a known failure
FORMAL_KNOWN := $(FORMAL_DIR)/known_failures.txt

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@proof='$*'; file=$${proof%%-*}; task=$${proof#*-}; \
	  cd $(FORMAL_DIR) && \
	  $(SBY) -f -d $(FORMAL_BUILD)/$$file-$$task $$file.sby $$task \
	    > $(FORMAL_BUILD)/$$file-$$task.log 2>&1; \
	  status=$$?; cd $(CURDIR); \
	  result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_BUILD)/$$file-$$task.log | tail -n 1 | cut -c7-); \
	  known=$$(grep -s "^$$file:$$task " $(FORMAL_KNOWN) | cut -d' ' -f2-); \
	  if [ $$status -eq 0 ]; then verdict=ok; \
	  elif [ -n "$$known" ]; then verdict="NOT AS EXPECTED, known failure: $$known"; status=0; \
	  else verdict='NOT AS EXPECTED'; fi; \
	  echo "$$file:$$task ended $${result:-ERROR}, $$verdict (log $(FORMAL_BUILD)/$$file-$$task.log)"; \
	  exit $$status
