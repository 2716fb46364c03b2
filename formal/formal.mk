# Formal proofs of the update core

BUILD ?= build
SBY ?= sby
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TASKS ?= order order_pairs swap progress storage cover
FORMAL_JOBS ?= 6

.PHONY: formal

# Run the tasks of formal/tcms_core.sby in parallel, then report each one. A failed, undecided,
# timed-out or missing task fails the target.
formal:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: running $(FORMAL_TASKS), log in $(FORMAL_DIR)/sby.log"
	@start=$$(date +%s); \
	(cd formal && TMPDIR=/tmp $(SBY) -f -j $(FORMAL_JOBS) --prefix $(abspath $(FORMAL_DIR))/tcms_core \
	  tcms_core.sby $(FORMAL_TASKS)) > $(FORMAL_DIR)/sby.log 2>&1; \
	echo "formal: finished in $$(( $$(date +%s) - start )) s"; \
	status=0; \
	for task in $(FORMAL_TASKS); do \
	  file=$(FORMAL_DIR)/tcms_core_$$task/status; \
	  result=$$(cut -d ' ' -f 1 $$file 2>/dev/null); \
	  time=$$(grep -h "Elapsed clock time" $(FORMAL_DIR)/tcms_core_$$task/logfile.txt 2>/dev/null \
	          | sed 's/.*(\([0-9]*\)).*/\1/'); \
	  if [ "$$result" = PASS ]; then \
	    echo "formal $$task: PASS in $${time:-?} s"; \
	  else \
	    echo "formal $$task: FAILED ($${result:-no status}), see $(FORMAL_DIR)/tcms_core_$$task"; \
	    grep -hE "Assert failed|Unreached|summary" $(FORMAL_DIR)/tcms_core_$$task/logfile.txt 2>/dev/null; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
