RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
BUILD ?= build

ifeq ($(shell command -v $(RUMUR)),)
$(error $(RUMUR) not found, install the Debian package rumur)
endif

MODELS := slc_msgs slc_pipe

# Variants with one fix removed, and the failure the checker must report.
# One thread keeps the search breadth-first, so the trace is a shortest one.
VARIANTS := slc_msgs-O2 slc_pipe-O1 slc_pipe-O2 slc_pipe-O3 slc_pipe-L2
EXPECT_O1 := read and write or two writes to one line at memory
EXPECT_O2 := latest write held by the owning copy
EXPECT_O3 := op committed ahead of an older op to the same line
EXPECT_L2 := replay queue overflow

.PHONY: all models variants clean $(MODELS) $(VARIANTS)

all: models variants

models: $(MODELS)

variants: $(VARIANTS)

$(BUILD):
	mkdir -p $@

$(BUILD)/%: %.m | $(BUILD)
	$(RUMUR) --output $@.c $<
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

$(MODELS): %: $(BUILD)/%
	@start=$$(date +%s); \
	./$(BUILD)/$* > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	states=$$(grep -A2 'State Space Explored' $(BUILD)/$*.log | awk '/states/ {print $$1}'); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "$*: $$states states, $$((end - start)) s, no error found"; \
	else \
	  grep -A3 'error trace for the error' $(BUILD)/$*.log; \
	  echo "$*: FAILED (rc $$rc, $$states states), see $(BUILD)/$*.log"; exit 1; \
	fi

$(VARIANTS): | $(BUILD)
	@model=$(firstword $(subst -, ,$@)); fix=$(lastword $(subst -, ,$@)); \
	case $$fix in \
	  O1) expect='$(EXPECT_O1)';; O2) expect='$(EXPECT_O2)';; \
	  O3) expect='$(EXPECT_O3)';; L2) expect='$(EXPECT_L2)';; esac; \
	sed "s/^  FIX_$$fix: true;/  FIX_$$fix: false;/" $$model.m > $(BUILD)/$@.m; \
	grep -q "^  FIX_$$fix: false;" $(BUILD)/$@.m || { echo "$@: no switch FIX_$$fix"; exit 1; }; \
	$(RUMUR) --threads 1 --output $(BUILD)/$@.c $(BUILD)/$@.m || exit 1; \
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread || exit 1; \
	./$(BUILD)/$@ > $(BUILD)/$@.log 2>&1; rc=$$?; \
	states=$$(grep -A2 'State Space Explored' $(BUILD)/$@.log | awk '/states/ {print $$1}'); \
	if [ $$rc -ne 0 ] && grep -A3 'error trace for the error' $(BUILD)/$@.log | grep -q "$$expect"; then \
	  echo "$@: fix $$fix removed, counterexample found after $$states states ($$expect)"; \
	else \
	  echo "$@: FAILED, fix $$fix removed and no counterexample of '$$expect' (rc $$rc)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
