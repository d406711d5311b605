LANES ?= 64
BUILD ?= build
T ?=

include tools/tools.mk

LINT_LANES := 64 256
VERILATOR_LINT := verilator --lint-only -Wall --top-module ldb_top
SLANG := slang --top ldb_top -q

.PHONY: all lint test elab clean

all: lint test elab

lint:
	@for l in $(LINT_LANES); do \
	  echo "lint LANES=$$l"; \
	  $(VERILATOR_LINT) -f rtl/ldb_l$$l.f rtl/lint_waivers.vlt || exit 1; \
	  $(SLANG) -f rtl/ldb_l$$l.f || exit 1; \
	done

test:
	@dv/run_tests.sh $(SIM_HOOK) $(BUILD)/test $(T)

elab:
	@for l in $(LINT_LANES); do \
	  $(ELAB_HOOK) rtl/ldb.f ldb_top $$l $(BUILD)/elab_l$$l || exit 1; \
	done

clean:
	rm -rf $(BUILD)
