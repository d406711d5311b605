# included by the top Makefile, which sets BUILD and includes tools/tools.mk first
UNIT ?= ldb_top
SYN_DIR := $(BUILD)/syn
SYN_MACROS := $(basename $(notdir $(wildcard rtl/macros/*.v)))

# units of synth-units as module:lanes
SYN_UNITS := ldb_regs:256 ldb_ingress:16 ldb_fft:16 ldb_ifft:16 ldb_cd_bulk:16 ldb_timing:16 \
             ldb_dbp_section:16 ldb_mimo_eq:16 ldb_foe:16 ldb_foe:64 ldb_cpr:16 ldb_demap:16 \
             ldb_llr_pack:16 ldb_cd_scan:16 ldb_seq:16

.PHONY: synth synth-units

synth:
	@syn/run_unit.sh $(SYN_HOOK) $(UNIT) $(LANES) $(SYN_DIR)/$(UNIT)_l$(LANES) $(SYN_MACROS)

# every unit runs, and the target fails afterwards if any of them failed
synth-units:
	@failed=""; \
	for entry in $(SYN_UNITS); do \
	  unit=$${entry%%:*}; lanes=$${entry##*:}; \
	  syn/run_unit.sh $(SYN_HOOK) $$unit $$lanes $(SYN_DIR)/$${unit}_l$$lanes $(SYN_MACROS) \
	    || failed="$$failed $$unit:$$lanes"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units failed:$$failed"; exit 1; fi
