LANES ?= 64
BUILD ?= build
T ?=

include tools/tools.mk
include syn/synth.mk

LINT_LANES := 64 256
VERILATOR_LINT := verilator --lint-only -Wall --top-module ldb_top
SLANG := slang --top ldb_top -q

.PHONY: all check lint cases pyselftest test elab sweep dbp-gain accuracy acq clean

# test inputs are generated into build/cases, never kept in git
CASE_GENERATORS := $(sort $(wildcard dv/*/gen_*.py))

all: check

lint: $(addprefix lint-,$(LINT_LANES))

lint-%:
	@echo "lint LANES=$*"
	@$(VERILATOR_LINT) -f rtl/ldb_l$*.f rtl/lint_waivers.vlt
	@$(SLANG) -f rtl/ldb_l$*.f

cases:
	@for g in $(CASE_GENERATORS); do python3 $$g >/dev/null || { echo "case generator $$g failed"; exit 1; }; done

pyselftest:
	@python3 dv/py/selftest.py
	@python3 dv/regs/check_regmap.py

test: cases $(if $(T),,pyselftest)
	@dv/run_tests.sh $(SIM_HOOK) $(BUILD)/test $(T)

# the CI entry: everything in parallel, the test summary repeated last
check: lint elab test
	@tail -n 1 $(BUILD)/test/summary.txt

elab:
	@for l in $(LINT_LANES); do \
	  $(ELAB_HOOK) rtl/ldb.f ldb_top $$l $(BUILD)/elab_l$$l || exit 1; \
	done

# double-precision measurements; SWEEP_ARGS=--long for the full grids
sweep:
	@python3 dv/py/sweep.py $(SWEEP_ARGS)

dbp-gain:
	@python3 dv/py/dbp_gain.py $(SWEEP_ARGS)

# bit-true chain against double precision; fails while a row misses 0.3 dB
accuracy:
	@python3 dv/acc/accuracy.py $(ACC_ARGS)

# acquisition at LANES = 256 on the long records, outside CI; prints the clocks of each case
acq:
	@python3 dv/acq/gen_acq.py --long
	@TEST_LIST=dv/acq.list dv/run_tests.sh $(SIM_HOOK) $(BUILD)/acq $(T); status=$$?; \
	  grep -h "^acquisition " $(BUILD)/acq/*/sim.log; exit $$status

clean:
	rm -rf $(BUILD)
