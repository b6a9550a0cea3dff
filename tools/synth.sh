#!/usr/bin/env bash
# Synthesis of one top at the slow corner: synth.sh TOP OUT_DIR SOURCES..
set -euo pipefail

top=$1
out=$2
shift 2

source "$(dirname "$0")/libs.sh"
libs=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  libs+=(--lib "$lib")
done

# The stages folder guides the equivalence check of this netlist
mkdir -p "$out"
gatesyn --top "$top" "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/lm_top.sdc --reset i_rst_n --same-polarity --threads "${SYN_THREADS:-$(nproc)}" \
  --stages "$out/stages" -DLM_MACROS -o "$out/$top.v" "$@" 2>&1 | tee "$out/synth.log"
