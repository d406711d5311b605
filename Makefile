LANES ?= 256
BUILD ?= build
T ?=

include tools/tools.mk
include syn/synth.mk
include pnr/pnr.mk
include dv/formal/formal.mk

LINT_LANES := 64 256
space := $(subst ,, )
SLANG := slang --top ldb_top -q

.PHONY: all check lint cases test-cases pyselftest test elab mutants coverage sweep dbp-gain dbp-gain-fixed accuracy acc-swap acc-top acc-cpr rde-scale jones jones-top acq acq-model scan-sweep vl-top vl-cov gl-test clean

# test inputs are generated into build/cases, never kept in git
CASE_GENERATORS := $(sort $(wildcard dv/*/gen_*.py))

all: check

lint: $(addprefix lint-,$(LINT_LANES))

# Each width is linted in parts, so that make -j spreads the work over the cores. Each part
# is linted with port-only copies of the parts below it, which keeps every connection check
# between them, and every part is linted whole on its own.
LINT_BOXES_ldb_top := ldb_regs ldb_ingress ldb_cd_bulk ldb_timing ldb_dbp_chain ldb_mimo_eq ldb_foe \
                      ldb_cpr ldb_demap ldb_llr_pack ldb_pmon ldb_capture
LINT_BOXES_ldb_cd_bulk := ldb_fft ldb_ifft
LINT_BOXES_ldb_dbp_chain := ldb_dbp_nl ldb_dbp_fir
LINT_BOXES_ldb_cpr := ldb_cpr_est
LINT_PARTS := ldb_top $(LINT_BOXES_ldb_top) $(LINT_BOXES_ldb_cd_bulk) $(LINT_BOXES_ldb_dbp_chain) \
              $(LINT_BOXES_ldb_cpr)

lint-%: $(addprefix lint-%-,$(LINT_PARTS))
	@$(SLANG) -f rtl/ldb_l$*.f

define LINT_PART
lint-$(1)-%:
	@echo "lint LANES=$(1) $$*"
	@mkdir -p $(BUILD)/lint/l$(1)/$$*
	@python3 .ci/lint_stubs.py $(BUILD)/lint/l$(1)/$$* $$(LINT_BOXES_$$*)
	@grep -vE '^ *rtl/($$(subst $$(space),|,$$(or $$(LINT_BOXES_$$*),none)))\.v *$$$$' rtl/ldb.f \
	  > $(BUILD)/lint/l$(1)/$$*/part.f
	@ls $(BUILD)/lint/l$(1)/$$*/*.v >> $(BUILD)/lint/l$(1)/$$*/part.f 2>/dev/null || true
	@verilator --lint-only -Wall --top-module $$* -f $(BUILD)/lint/l$(1)/$$*/part.f -y rtl/macros \
	  -GLANES=$(1) rtl/lint_waivers.vlt $(BUILD)/lint/l$(1)/$$*/waivers.vlt
endef
$(foreach lanes,$(LINT_LANES),$(eval $(call LINT_PART,$(lanes))))

cases:
	@for g in $(CASE_GENERATORS); do python3 $$g >/dev/null || { echo "case generator $$g failed"; exit 1; }; done

# one test needs only the generators in the folder of its file list
TEST_FOLDER = $(dir $(word 2,$(shell awk '$$1 == "$(T)"' dv/tests.list)))
test-cases:
	@for g in $(wildcard $(TEST_FOLDER)gen_*.py); do python3 $$g >/dev/null || { echo "case generator $$g failed"; exit 1; }; done

pyselftest:
	@python3 dv/py/selftest.py
	@python3 dv/regs/check_regmap.py

test: $(if $(T),test-cases,cases pyselftest)
	@dv/run_tests.sh $(SIM_HOOK) $(BUILD)/test $(T)

# the CI entry: everything in parallel, the test, mutant and coverage summaries repeated last
check: lint elab test mutants formal coverage
	@tail -n 1 $(BUILD)/test/summary.txt
	@tail -n 1 $(BUILD)/mutants/summary.txt
	@grep -h "^line coverage" $(BUILD)/coverage/coverage.txt

# deliberate test bugs of dv/mutants/table; ALL=1 also runs rows marked all
mutants: cases
	@dv/mutants/run.sh $(SIM_HOOK) $(BUILD)/mutants $(if $(ALL),all,ci)

# line, branch and covergroup coverage of dv/vl/coverage.list in Verilator at LANES = 16; fails under 90 %,
# on a bin neither hit nor left out in dv/vl/coverage.exclude, and on a missing or unreadable report
coverage: cases
	@dv/vl/coverage.sh $(BUILD)/coverage

elab:
	@for l in $(LINT_LANES); do \
	  $(ELAB_HOOK) rtl/ldb.f ldb_top $$l $(BUILD)/elab_l$$l || exit 1; \
	done

# double-precision measurements; SWEEP_ARGS=--long for the full grids
sweep:
	@python3 dv/py/sweep.py $(SWEEP_ARGS)

dbp-gain:
	@python3 dv/py/dbp_gain.py $(SWEEP_ARGS)

# the bit-true chain's DBP gain on the span against the double-precision gain, 85 % required
dbp-gain-fixed:
	@prlimit --as=6000000000 python3 dv/acc/dbp_gain_fixed.py $(GAIN_ARGS)

# scan reference on random links at 10 dB and 2.5 GHz; fails while an estimate misses 25 ps/nm
scan-sweep:
	@python3 dv/scan/scan_sweep.py $(SCAN_ARGS)

# bit-true chain against double precision; fails while a row misses 0.3 dB
accuracy:
	@python3 dv/acc/accuracy.py $(ACC_ARGS)

# bit-true and double units swapped at one boundary at a time, on the 64QAM rows at 10 and 15 dB
acc-swap:
	@python3 dv/acc/swap.py $(ACC_ARGS)

# bit-true chain with one step of its phase search changed in a copy of the model, on the 64QAM rows
acc-cpr:
	@python3 dv/acc/cpr_variants.py $(ACC_ARGS)

# bit-true and double chains on the records of the 64QAM loop cases, through an ideal ADC
acc-top:
	@python3 dv/acc/top_double.py $(ACC_ARGS)

# stable output scales of the radius-directed error (RDE_ARGS="--format 16qam" for 16QAM); fails when the
# ring include differs from the rule analysed, and for 16QAM when a stable scale misses 2.2 % or a second exists
rde-scale:
	@python3 dv/py/rde_scale.py $(RDE_ARGS)

# bit-true chain under random Jones rotations; fails when one moves the SNR by 0.1 dB or more
jones:
	@python3 dv/acc/jones.py $(ACC_ARGS)

# the Jones rotation tests of dv/tests.list through the RTL; fails when one moves the SNR by 0.1 dB or more
jones-top:
	@python3 dv/jones/gen_jones.py >/dev/null
	@grep -E '^jones_' dv/tests.list > $(BUILD)/jones.list
	@TEST_LIST=$(BUILD)/jones.list dv/run_tests.sh $(SIM_HOOK) $(BUILD)/test >/dev/null; \
	  python3 dv/jones/report.py $(BUILD)/test $(BUILD)/jones.list

# acquisition at LANES = 256 on the long records in Verilator, outside CI; prints the clocks of each case
ACQ_CASES = $(shell awk '!/^\#/ && NF {print $$1}' dv/acq.list)
VL_ACQ_MEM ?= 16000000000
# With four threads the verilation of this width stopped at a 10 GB limit. With one it peaked at 9.7 GB
# before the port stages of the units, and now stops at 10 GB and grows past 11 GB without a limit.
VL_ACQ_THREADS ?= 1

acq:
	@python3 dv/acq/gen_acq.py --long
	@TEST_LIST=dv/acq.list prlimit --as=$(VL_ACQ_MEM) dv/vl/run_vl.sh $(BUILD)/acq 0 $(VL_ACQ_THREADS) \
	  $(or $(T),$(ACQ_CASES)); status=$$?; \
	  grep -h "^acquisition \|^model in automatic mode" $(BUILD)/acq/*/sim.log; exit $$status

# the same cases on the bit-true model alone, with the model's sequencer, scan and timing loop in place of the
# design's; a few minutes a case, two at a time
ACQ_MODEL_SRC = dv/acq/acq_model.c dv/top/top_model.c dv/top/adc_model.c \
                $(filter-out %selftest.c,$(filter %.c,$(shell cat dv/model/model.f)))

acq-model:
	@python3 dv/acq/gen_acq.py --long
	@mkdir -p $(BUILD)/acq_model && rm -f $(BUILD)/acq_model/*.rc
	@$(CC) -O2 -I$(shell verilator --getenv VERILATOR_ROOT)/include/vltstd -o $(BUILD)/acq_model/acq_model \
	  $(ACQ_MODEL_SRC) -lm
	@echo $(or $(T),$(ACQ_CASES)) | tr ' ' '\n' | xargs -P 2 -I{} sh -c \
	  '$(BUILD)/acq_model/acq_model {} build/cases/acq/{} > $(BUILD)/acq_model/{}.log 2>&1; echo $$? > $(BUILD)/acq_model/{}.rc'; \
	  status=0; for c in $(or $(T),$(ACQ_CASES)); do \
	    grep -h "^acquisition model" $(BUILD)/acq_model/$$c.log || echo "acquisition model $$c: no result"; \
	    [ "$$(cat $(BUILD)/acq_model/$$c.rc 2>/dev/null)" = 0 ] || status=1; \
	  done; exit $$status

# top-level tests of dv/tests.list in Verilator, VL_COV=1 adds line and branch coverage of the RTL;
# the tb_top tests share one model built with the acquisition monitors, which stay idle in manual mode
VT ?= top_qpsk top_swap top_reset top_rand1 acq_seq_model_l16 acq_los_model_l16 acq_stall_model_l16 \
      acq_commit_scan_model_l16 acq_section_model_l16
VL_COV ?= 0
VL_THREADS ?= 4
VL_MEM ?= 12000000000

vl-top: cases
	@VL_TOP_FLIST=dv/acq/acq.f prlimit --as=$(VL_MEM) dv/vl/run_vl.sh $(BUILD)/vl $(VL_COV) $(VL_THREADS) $(VT)

# merges the coverage that vl-top VL_COV=1 left for the named tests, without running them
vl-cov:
	@dv/vl/merge_cov.sh $(BUILD)/vl $(VT)

# the synthesized LANES = 16 top of make synth LANES=16 in the simulator, four-state from an unknown start,
# one test at a time because each takes about 8 GB
GL_NETLIST := $(SYN_DIR)/ldb_top_l16/linked.v

gl-test:
	@test -s $(GL_NETLIST) || { echo "gl-test: no netlist in $(GL_NETLIST), run make synth LANES=16"; exit 1; }
	@mkdir -p $(BUILD)/gl
	@{ echo +incdir+rtl/include; echo $(GL_NETLIST); ls rtl/macros/*.v; } > $(BUILD)/gl/netlist.f
	@for g in dv/top/gen_*.py; do python3 $$g >/dev/null || { echo "case generator $$g failed"; exit 1; }; done
	@GL_NETLIST=$(BUILD)/gl/netlist.f TEST_LIST=dv/gl/gl_tests.list TEST_JOBS=1 \
	  dv/run_tests.sh $(GL_HOOK) $(BUILD)/gl/test $(T)

clean:
	rm -rf $(BUILD)
