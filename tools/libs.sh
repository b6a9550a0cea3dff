# Slow-corner RVT cells, then the macros, because the first library sets the units.
# Sourced by synth.sh and equiv.sh; fills the arrays cell_libs and macro_libs.

lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/lib/NLDM
[ -d "$lib_dir" ] || { echo "no library folder $lib_dir" >&2; exit 1; }

cell_libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=("$lib_dir/asap7sc7p5t_$name")
done

macro_libs=()
for macro in fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64; do
  macro_libs+=("$lib_dir/$macro.lib")
done
