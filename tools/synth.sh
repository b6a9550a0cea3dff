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

# Blocks: SYNTH_BLOCKS names modules that stay one cell each, timed by BLOCK_DIR/<block>_WC.lib.
# With the model read, gatesyn takes the library cell in place of the module's text (SV-003), so
# the instance pins are those of the model and of the block's LEF. --blackbox is given as well,
# and a missing model is an error, because the box would else be timed by guesses.
blocks=()
for block in ${SYNTH_BLOCKS:-}; do
  model=${BLOCK_DIR:?BLOCK_DIR must name the folder of the block abstracts}/${block}_WC.lib
  [ -s "$model" ] || { echo "synth.sh: no timing model $model, run make pnr-abstract for $block" >&2; exit 1; }
  blocks+=(--blackbox "$block" --lib "$model")
done

# The stages folder guides the equivalence check of this netlist
mkdir -p "$out"
gatesyn --top "$top" "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/lm_top.sdc --reset i_rst_n --same-polarity --threads "${SYN_THREADS:-$(nproc)}" \
  "${blocks[@]}" --stages "$out/stages" -DLM_MACROS -o "$out/$top.v" "$@" 2>&1 | tee "$out/synth.log"

# The blocks of this netlist, for the equivalence check and the layout
: > "$out/blocks"
for block in ${SYNTH_BLOCKS:-}; do
  echo "$block" >> "$out/blocks"
done
