# sourced by the synthesis and timing hooks: slow-corner ASAP7 libraries, regular threshold
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM

# as the platform lists WC_NLDM_LIB_FILES
corner_libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"

# macro views go last because the first library sets the time unit
macro_libs() {
  local macro
  for macro in "$@"; do
    echo "$lib_dir/$macro.lib"
  done
}
