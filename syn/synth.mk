# included by the top Makefile, which sets BUILD and includes tools/tools.mk first
UNIT ?= ldb_top
SYN_DIR := $(BUILD)/syn
SYN_MACROS := $(basename $(notdir $(wildcard rtl/macros/*.v)))

# units of synth-units as module:lanes
SYN_UNITS := ldb_regs:256 ldb_ingress:16 ldb_fft:16 ldb_ifft:16 ldb_cd_bulk:16 ldb_timing:16 \
             ldb_dbp_section:16 ldb_mimo_eq:16 ldb_foe:16 ldb_foe:64 ldb_cpr:16 ldb_demap:16 \
             ldb_llr_pack:16 ldb_cd_scan:16 ldb_seq:16 ldb_pmon:16 ldb_capture:16 ldb_capture:64

# The top is built from blocks, children first. A block named with children keeps them
# as instances timed from their models, so each repeated part is synthesized once.
# The back-propagation chain and the capture unit are timed as their parts under the top,
# because the synthesis tool refuses a Liberty cell with as many pins as either whole unit.
# The sequencer is a block of its own so that its reset registers hang on its own port.
SYN_TREE := ldb_dbp_fir_lane ldb_dbp_fir:ldb_dbp_fir_lane ldb_dbp_nl_lane ldb_dbp_nl:ldb_dbp_nl_lane \
            ldb_cpr_dist ldb_cpr_est:ldb_cpr_dist ldb_cpr_refine ldb_cpr:ldb_cpr_est,ldb_cpr_refine \
            ldb_ing_skew_sample ldb_ing_skew:ldb_ing_skew_sample ldb_ing_stats ldb_ing_iq \
            ldb_ingress:ldb_ing_stats,ldb_ing_skew,ldb_ing_iq \
            ldb_fft_engine ldb_fft:ldb_fft_engine ldb_ifft_engine ldb_ifft:ldb_ifft_engine \
            ldb_cd_mult_lane ldb_cd_bulk:ldb_fft,ldb_ifft,ldb_cd_mult_lane \
            ldb_mimo_sym ldb_mimo_grad ldb_mimo_eq:ldb_mimo_sym,ldb_mimo_grad \
            ldb_capture_llr ldb_capture \
            ldb_regs ldb_foe ldb_demap ldb_llr_pack ldb_pmon ldb_timing ldb_cd_scan ldb_seq \
            ldb_top:ldb_regs,ldb_ingress,ldb_cd_bulk,ldb_timing,ldb_dbp_nl,ldb_dbp_fir,ldb_mimo_eq,ldb_foe,ldb_cpr,ldb_demap,ldb_llr_pack,ldb_pmon,ldb_capture_llr,ldb_capture,ldb_cd_scan,ldb_seq

# slices without a LANES parameter
export SYN_NO_LANES := ldb_cpr_dist ldb_ing_skew_sample

# one block at a time, each under this limit of address space in bytes
export SYN_MEMORY_LIMIT ?= 7000000000

# inter-unit paths reported on their own: the decision-directed error from the CPR to the MIMO
# and the phase increment from the CPR to the FOE
export SYN_TOP_THROUGH := u_cpr/cpr_err_* u_cpr/cpr_ft_*

.PHONY: synth synth-units equiv boundary

ifeq ($(UNIT),ldb_top)
synth:
	@syn/assemble.sh $(SYN_HOOK) $(STA_HOOK) $(LANES) $(SYN_DIR)/ldb_top_l$(LANES) "$(SYN_TREE)" -- $(SYN_MACROS)
else
synth:
	@syn/run_unit.sh $(SYN_HOOK) $(UNIT) $(LANES) $(SYN_DIR)/$(UNIT)_l$(LANES) $(SYN_MACROS)
endif

# every unit runs, and the target fails afterwards if any of them failed
synth-units:
	@failed=""; \
	for entry in $(SYN_UNITS); do \
	  unit=$${entry%%:*}; lanes=$${entry##*:}; \
	  syn/run_unit.sh $(SYN_HOOK) $$unit $$lanes $(SYN_DIR)/$${unit}_l$$lanes $(SYN_MACROS) \
	    || failed="$$failed $$unit:$$lanes"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units failed:$$failed"; exit 1; fi

# one unit synthesized with its stages kept, then proved equal to its RTL
EQ_DIR := $(SYN_DIR)/$(UNIT)_l$(LANES)_eq

equiv:
	@rm -rf $(EQ_DIR)
	@SYN_STAGES=$(EQ_DIR)/syn/st syn/run_unit.sh $(SYN_HOOK) $(UNIT) $(LANES) $(EQ_DIR)/syn $(SYN_MACROS)
	@$(EQ_HOOK) $(UNIT) $(LANES) syn/synth.f $(EQ_DIR)/syn $(EQ_DIR)/proof $(SYN_MACROS)

# every port of a unit of the linked top leaves a register and meets at most one level of logic
boundary:
	@python3 syn/check_boundary.py --linked $(SYN_DIR)/ldb_top_l$(LANES)/linked.v --top ldb_top \
	  --out $(SYN_DIR)/ldb_top_l$(LANES)/boundary.txt $(SYN_LIBERTY)
