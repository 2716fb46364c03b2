# Formal proofs of the update core and of the stateful stage

BUILD ?= build
SBY ?= sby
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TASKS ?= order order_pairs swap progress storage cover
FORMAL_DEEP_TASKS ?= order_pairs_deep swap_deep cover_deep
# Stage tasks of formal/salu/tcms_salu.sby. The tasks of formal/salu/tcms_salu_props.sby are
# those tagged ci on its [tasks] lines, unless SALU_PROPS_TASKS names them.
SALU_FORMAL_TASKS ?= order refusal alu_fit cover
SALU_FORMAL_DEEP_TASKS ?= lemmas_deep order_deep pairs_deep three_deep
SALU_PROPS_SBY := formal/salu/tcms_salu_props.sby
SALU_PROPS_TASKS ?=
FORMAL_JOBS ?= 3
# Whole-run limit in seconds, shared by the sby runs one after another. Every task also has its
# own timeout in its sby file, and this one only catches a hang outside the solvers.
FORMAL_LIMIT ?= 3600

.PHONY: formal formal-deep

# Run tasks $(3) of sby file $(1)/$(2).sby on FORMAL_JOBS jobs, with the time left of
# FORMAL_LIMIT since run_start, then report each task and add it to passed and failed. A failed,
# undecided, timed-out or missing task fails.
define FORMAL_RUN
log=$(FORMAL_DIR)/sby-$(4).log; \
left=$$(( $(FORMAL_LIMIT) - ($$(date +%s) - run_start) )); \
if [ $$left -lt 1 ]; then left=1; fi; \
echo "formal: running $(2) tasks $(3) on $(FORMAL_JOBS) jobs, log in $$log"; \
start=$$(date +%s); \
for task in $(3); do rm -rf $(FORMAL_DIR)/$(2)_$$task; done; \
(cd $(1) && TMPDIR=/tmp timeout --kill-after=30 $$left $(SBY) -f -j $(FORMAL_JOBS) \
  --prefix $(abspath $(FORMAL_DIR))/$(2) $(2).sby $(3)) > $$log 2>&1; \
echo "formal: $(2) finished in $$(( $$(date +%s) - start )) s"; \
for task in $(3); do \
  dir=$(FORMAL_DIR)/$(2)_$$task; \
  result=$$(cut -d ' ' -f 1 $$dir/status 2>/dev/null); \
  time=$$(grep -h "Elapsed clock time" $$dir/logfile.txt 2>/dev/null | sed 's/.*(\([0-9]*\)).*/\1/'); \
  if [ "$$result" = PASS ]; then \
    echo "formal $(2) $$task: PASS in $${time:-?} s"; passed=$$((passed + 1)); \
  else \
    echo "formal $(2) $$task: FAILED ($${result:-no status}), see $$dir"; \
    grep -hE "Assert failed|Unreached|timeout|summary" $$dir/logfile.txt 2>/dev/null; \
    failed=$$((failed + 1)); \
  fi; \
done
endef

# Tasks of the props file tagged ci, or SALU_PROPS_TASKS. A missing file, or one with no such
# task, counts as one failed task.
define FORMAL_PROPS_RUN
if [ ! -f $(SALU_PROPS_SBY) ]; then \
  echo "formal: $(SALU_PROPS_SBY) is missing"; failed=$$((failed + 1)); \
else \
  props_tasks="$(SALU_PROPS_TASKS)"; \
  if [ -z "$$props_tasks" ]; then \
    props_tasks=$$(awk '/^\[/ { section = $$0; next } \
      section == "[tasks]" && NF > 1 { for (i = 2; i <= NF; i++) if ($$i == "$(1)") print $$1 }' \
      $(SALU_PROPS_SBY) | tr '\n' ' '); \
  fi; \
  if [ -z "$$props_tasks" ]; then \
    echo "formal: $(SALU_PROPS_SBY) has no task tagged $(1)"; failed=$$((failed + 1)); \
  else \
    $(call FORMAL_RUN,formal/salu,tcms_salu_props,$$props_tasks,salu-props-$(1)); \
  fi; \
fi
endef

# Close a run with its counts. With FORMAL_COUNTS=FILE the passed and failed task counts are
# also written to FILE.
define FORMAL_CLOSE
if [ -n "$(FORMAL_COUNTS)" ]; then echo "$$passed $$failed" > "$(FORMAL_COUNTS)"; fi; \
echo "formal: $$passed passed, $$failed failed in $$(( $$(date +%s) - run_start )) s"; \
[ $$failed -eq 0 ]
endef

formal:
	@mkdir -p $(FORMAL_DIR); run_start=$$(date +%s); passed=0; failed=0; \
	$(if $(strip $(FORMAL_TASKS)),$(call FORMAL_RUN,formal,tcms_core,$(FORMAL_TASKS),ci);) \
	$(if $(strip $(SALU_FORMAL_TASKS)),$(call FORMAL_RUN,formal/salu,tcms_salu,$(SALU_FORMAL_TASKS),salu-ci);) \
	$(call FORMAL_PROPS_RUN,ci); \
	$(call FORMAL_CLOSE)

# Deeper runs that take too long for ci
formal-deep:
	@mkdir -p $(FORMAL_DIR); run_start=$$(date +%s); passed=0; failed=0; \
	$(if $(strip $(FORMAL_DEEP_TASKS)),$(call FORMAL_RUN,formal,tcms_core,$(FORMAL_DEEP_TASKS),deep);) \
	$(if $(strip $(SALU_FORMAL_DEEP_TASKS)),$(call FORMAL_RUN,formal/salu,tcms_salu,$(SALU_FORMAL_DEEP_TASKS),salu-deep);) \
	$(call FORMAL_CLOSE)
