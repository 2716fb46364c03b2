# Murphi models of the update pipeline and the epoch handshake

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16 -pthread
LIMIT ?= 300

PIPELINES := pipeline_1way pipeline_2way pipeline_swap
MODELS := $(PIPELINES) epoch

.PHONY: all clean
all: $(MODELS:%=$(BUILD)/%.pass)

# Prefix the pipeline body with its configuration
$(BUILD)/%.m: %.m pipeline.m | $(BUILD)
	cat $< pipeline.m > $@

$(BUILD)/epoch.m: epoch.m | $(BUILD)
	cp $< $@

$(BUILD)/pipeline_%.c: $(BUILD)/pipeline_%.m
	$(RUMUR) --quiet --deadlock-detection off $< --output $@

$(BUILD)/epoch.c: $(BUILD)/epoch.m
	$(RUMUR) --quiet --deadlock-detection stuck $< --output $@

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) $< -o $@

# Run with a wall-clock limit and keep the summary
$(BUILD)/%.pass: $(BUILD)/%.bin
	@echo "model $*: running"
	@start=$$(date +%s); \
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	if [ $$rc -eq 124 ]; then echo "model $*: FAIL, past $(LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "model $*: FAIL, see $(BUILD)/$*.log"; exit 1; fi; \
	states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(BUILD)/$*.log); \
	echo "model $*: pass, $$states, $$((end - start)) s" | tee $@

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
