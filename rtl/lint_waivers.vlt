`verilator_config

// every unit includes the shared localparam files and uses only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// the register block uses the effective scan estimate itself, and no unit takes it
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldb_top.v" -match "*'cfg_eff_scan_est'"

// register block status kept as nets for testbench monitors; the register block reads them back itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldb_top.v" -match "*'regs_*'"

// the register block forms cdc_disp from the shadow dispersion, so no unit takes it directly
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldb_top.v" -match "*'sh_cd_disp'"

// scan busy is kept as a net for testbench monitors; the sequencer follows scan_done
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldb_top.v" -match "*'scan_busy'"
