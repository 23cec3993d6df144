# Slow-corner ASAP7 Liberty files of the flow scripts, sourced by the synthesis wrappers
lib_dir=${FLOW_HOME:?FLOW_HOME must point to the flow scripts}/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "missing liberty file: $lib" >&2; exit 1; }
done
