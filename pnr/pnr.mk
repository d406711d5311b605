# included by the top Makefile after syn/synth.mk
PNR_LANES ?= 16
PNR_DIR := $(BUILD)/pnr

# slices first, then the units that are one block each
PNR_SLICES := ldb_ing_skew_sample ldb_dbp_nl_lane ldb_cd_mult_lane ldb_mimo_grad ldb_cpr_refine \
              ldb_cpr_dist ldb_fft_engine ldb_ifft_engine ldb_dbp_fir_lane ldb_ing_stats ldb_ing_iq \
              ldb_capture_llr ldb_mimo_sym
PNR_UNITS := ldb_seq ldb_llr_pack ldb_capture ldb_pmon ldb_regs ldb_timing ldb_demap ldb_cd_scan ldb_foe
# parents laid out flat with their slices, where that stays near 200,000 cells
PNR_PARENTS := ldb_fft ldb_ifft ldb_dbp_nl ldb_ing_skew ldb_ingress ldb_cpr_est
# parents with their laid-out blocks as macros, after those blocks
PNR_HIER_PARENTS := ldb_cd_bulk
PNR_BLOCKS ?= $(PNR_SLICES) $(PNR_UNITS) $(PNR_PARENTS) $(PNR_HIER_PARENTS)

# blocks that a parent places as macros write their GDS and abstract, and a parent of
# PNR_HIER is laid out with them; run the blocks first
export PNR_MACRO_BLOCKS := ldb_fft ldb_ifft ldb_cd_mult_lane ldb_dbp_nl_lane ldb_dbp_fir_lane \
                           ldb_cpr_est ldb_cpr_refine
export PNR_HIER := ldb_cd_bulk:ldb_fft,ldb_ifft,ldb_cd_mult_lane \
                   ldb_dbp_fir:ldb_dbp_fir_lane ldb_dbp_section:ldb_dbp_nl_lane,ldb_dbp_fir_lane \
                   ldb_cpr:ldb_cpr_est,ldb_cpr_refine

.PHONY: pnr

# one block after the other; every block runs and the target fails afterwards if any failed
pnr:
	@mkdir -p $(PNR_DIR)
	@failed=""; \
	for block in $(PNR_BLOCKS); do \
	  pnr/run_block.sh $(SYN_HOOK) $(PNR_HOOK) $(EQ_HOOK) $$block $(PNR_LANES) $(PNR_DIR)/$${block}_l$(PNR_LANES) \
	    $(SYN_MACROS) || failed="$$failed $$block"; \
	done; \
	python3 pnr/summary.py --lanes $(PNR_LANES) --out $(PNR_DIR)/summary.txt \
	  $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block)_l$(PNR_LANES)/result.txt); \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi
