#!/usr/bin/env bash
# Synthesis of one top at the slow corner: synth.sh TOP OUT_DIR SOURCES..
set -euo pipefail

top=$1
out=$2
shift 2

lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/lib/NLDM
[ -d "$lib_dir" ] || { echo "synth: no library folder $lib_dir" >&2; exit 1; }

# Slow-corner RVT cells, then the macros, because the first library sets the units
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$name")
done
for macro in fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

mkdir -p "$out"
gatesyn --top "$top" "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/lm_top.sdc --reset i_rst_n --same-polarity --threads "$(nproc)" \
  -DLM_MACROS -o "$out/$top.v" "$@" 2>&1 | tee "$out/synth.log"
