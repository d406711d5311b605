# included by the top Makefile after syn/synth.mk
PNR_LANES ?= 16
PNR_DIR := $(BUILD)/pnr

# slices first, then the units that are one block each
PNR_SLICES := ldb_ing_skew_sample ldb_dbp_nl_lane ldb_cd_mult_lane ldb_mimo_grad ldb_cpr_refine \
              ldb_cpr_dist ldb_fft_engine ldb_ifft_engine ldb_dbp_fir_lane ldb_ing_stats ldb_ing_iq \
              ldb_capture_llr ldb_mimo_sym
PNR_UNITS := ldb_seq ldb_llr_pack ldb_capture ldb_pmon ldb_regs ldb_timing ldb_demap ldb_cd_scan ldb_foe
# parents laid out flat with their slices, where that stays near 200,000 cells
PNR_PARENTS := ldb_fft ldb_ifft ldb_dbp_nl ldb_ing_skew ldb_cpr_est
# parents of PNR_HIER, after the blocks that they place as macros
PNR_HIER_PARENTS := ldb_ingress ldb_cd_bulk ldb_cpr ldb_dbp_fir ldb_mimo_eq
PNR_BLOCKS ?= $(PNR_SLICES) $(PNR_UNITS) $(PNR_PARENTS) $(PNR_HIER_PARENTS)

# blocks that a parent places as macros write their GDS and abstract, and a parent of
# PNR_HIER is laid out with them
export PNR_MACRO_BLOCKS := ldb_fft ldb_ifft ldb_cd_mult_lane ldb_dbp_fir_lane \
                           ldb_cpr_est ldb_cpr_refine ldb_ing_skew ldb_mimo_grad ldb_mimo_sym
export PNR_HIER := ldb_cd_bulk:ldb_fft,ldb_ifft,ldb_cd_mult_lane ldb_dbp_fir:ldb_dbp_fir_lane \
                   ldb_cpr:ldb_cpr_est,ldb_cpr_refine ldb_ingress:ldb_ing_skew \
                   ldb_mimo_eq:ldb_mimo_sym,ldb_mimo_grad

# blocks run side by side, each on PNR_CORES cores
PNR_JOBS ?= 3
export PNR_CORES ?= 2

comma := ,
pnr_children = $(subst $(comma), ,$(patsubst $(1):%,%,$(filter $(1):%,$(PNR_HIER))))
pnr_result = $(PNR_DIR)/$(1)_l$(PNR_LANES)/result.txt

.PHONY: pnr pnr-blocks

# Every block runs, a parent after those of its macro blocks that are named with it, and the
# target fails afterwards if any block did not pass. A parent whose macro block failed is not
# run and has no result.
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -f $(foreach block,$(PNR_BLOCKS),$(call pnr_result,$(block)))
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) -O pnr-blocks || true
	@python3 pnr/summary.py --lanes $(PNR_LANES) --out $(PNR_DIR)/summary.txt \
	  $(foreach block,$(PNR_BLOCKS),$(call pnr_result,$(block)))
	@failed=""; \
	for block in $(PNR_BLOCKS); do \
	  grep -qx "status=pass" $(PNR_DIR)/$${block}_l$(PNR_LANES)/result.txt 2>/dev/null || failed="$$failed $$block"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

pnr-blocks: $(addprefix pnr-block-,$(PNR_BLOCKS))

# The flow's own make starts without the flags of this one. With them, and a place in its job
# server, it found no rule for the files of its floorplan stage.

define PNR_BLOCK_RULE
.PHONY: pnr-block-$(1)
pnr-block-$(1): $(addprefix pnr-block-,$(filter $(call pnr_children,$(1)),$(PNR_BLOCKS)))
	@MAKEFLAGS= MAKELEVEL= pnr/run_block.sh $(SYN_HOOK) $(PNR_HOOK) $(EQ_HOOK) $(1) $(PNR_LANES) $(PNR_DIR)/$(1)_l$(PNR_LANES) \
	  $(SYN_MACROS)
endef
$(foreach block,$(PNR_BLOCKS),$(eval $(call PNR_BLOCK_RULE,$(block))))
