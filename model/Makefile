BUILD ?= ../build/model
THREADS ?= $(shell nproc)
CFLAGS := -O2 -mcx16 -pthread

.PHONY: all protocol dispatch
all: protocol dispatch

$(BUILD)/%.c: %.m
	mkdir -p $(BUILD)
	rumur --threads $(THREADS) --deadlock-detection $(DEADLOCK_$*) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	cc $(CFLAGS) -o $@ $<

# protocol: a clean end is a stuck state with only the "finished" self-loop
DEADLOCK_protocol := stuck
# dispatch: the clock always ticks, so a hang shows as a stutter
DEADLOCK_dispatch := stuttering

protocol dispatch: %: $(BUILD)/%
	$(BUILD)/$* > $(BUILD)/$*.log 2>&1; status=$$?; \
	  tail -6 $(BUILD)/$*.log; \
	  grep -q "No error found" $(BUILD)/$*.log && test $$status -eq 0
