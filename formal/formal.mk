# Formal proofs of the update core

BUILD ?= build
SBY ?= sby
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TASKS ?= order order_pairs swap progress storage cover
FORMAL_DEEP_TASKS ?= order_pairs_deep swap_deep cover_deep
FORMAL_JOBS ?= 3
# Whole-run limit in seconds. Every task also has its own timeout in formal/tcms_core.sby, and
# this one only catches a hang outside the solvers.
FORMAL_LIMIT ?= 3600

.PHONY: formal formal-deep

# Run the given tasks of formal/tcms_core.sby in parallel, then report each one. A failed,
# undecided, timed-out or missing task fails. With FORMAL_COUNTS=FILE the passed and failed
# task counts are also written to FILE.
define FORMAL_RUN
mkdir -p $(FORMAL_DIR); \
log=$(FORMAL_DIR)/sby-$(2).log; \
echo "formal: running $(1) on $(FORMAL_JOBS) jobs, log in $$log"; \
start=$$(date +%s); \
for task in $(1); do rm -rf $(FORMAL_DIR)/tcms_core_$$task; done; \
(cd formal && TMPDIR=/tmp timeout --kill-after=30 $(FORMAL_LIMIT) $(SBY) -f -j $(FORMAL_JOBS) \
  --prefix $(abspath $(FORMAL_DIR))/tcms_core tcms_core.sby $(1)) > $$log 2>&1; \
echo "formal: finished in $$(( $$(date +%s) - start )) s"; \
passed=0; failed=0; \
for task in $(1); do \
  dir=$(FORMAL_DIR)/tcms_core_$$task; \
  result=$$(cut -d ' ' -f 1 $$dir/status 2>/dev/null); \
  time=$$(grep -h "Elapsed clock time" $$dir/logfile.txt 2>/dev/null | sed 's/.*(\([0-9]*\)).*/\1/'); \
  if [ "$$result" = PASS ]; then \
    echo "formal $$task: PASS in $${time:-?} s"; passed=$$((passed + 1)); \
  else \
    echo "formal $$task: FAILED ($${result:-no status}), see $$dir"; \
    grep -hE "Assert failed|Unreached|timeout|summary" $$dir/logfile.txt 2>/dev/null; \
    failed=$$((failed + 1)); \
  fi; \
done; \
if [ -n "$(FORMAL_COUNTS)" ]; then echo "$$passed $$failed" > "$(FORMAL_COUNTS)"; fi; \
echo "formal: $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

formal:
	@$(call FORMAL_RUN,$(FORMAL_TASKS),ci)

# Deeper runs that take too long for ci
formal-deep:
	@$(call FORMAL_RUN,$(FORMAL_DEEP_TASKS),deep)
