#!/usr/bin/env bash
# Equivalence of one netlist: equiv.sh rtl TOP SYNTH_DIR WORK_DIR SOURCES..
#                          or equiv.sh net TOP GOLDEN.v CANDIDATE.v WORK_DIR [SOURCES..]
# EQ_BLOCKS names child modules kept as black boxes in both designs (net needs SOURCES then)
set -euo pipefail

kind=$1
top=$2
shift 2
source "$(dirname "$0")/libs.sh"

# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below a real working folder
case $kind in
  rtl) golden_from=$1; netlist_dir=$1; candidate=$1/$top.v; work=$2; shift 2 ;;
  net) golden_from=$1; netlist_dir=$(dirname "$1"); candidate=$2; work=$3; shift 3 ;;
  *) echo "equiv: kind must be rtl or net, not $kind" >&2; exit 5 ;;
esac
[ -f "$candidate" ] || { echo "equiv: no netlist $candidate" >&2; exit 5; }
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$candidate" "$work/in/candidate.v"

ref_libs=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  ref_libs+=(--lib "$lib")
done

quote_list() {
  local out="" item
  for item in "$@"; do out+="${out:+, }'$item'"; done
  echo "[$out]"
}

# Blocks: the reference keeps each as a box, and both designs read its ports from ref's
# .boxes file, so the checker compares the blocks at their pins
read -r -a blocks <<< "${EQ_BLOCKS:-}"
box_args=()
for block in "${blocks[@]}"; do
  box_args+=(--blackbox "$block")
done
# EQ_GOLDEN_X=dont_care lets an x of the reference take any value that serves, a weaker claim
golden_x=${EQ_GOLDEN_X:-free}
case $golden_x in
  free | dont_care) ;;
  *) echo "equiv: EQ_GOLDEN_X must be free or dont_care, not $golden_x" >&2; exit 5 ;;
esac

[ "$kind" = rtl ] || [ ${#blocks[@]} -eq 0 ] || [ $# -gt 0 ] \
  || { echo "equiv: net with blocks needs the RTL sources for their ports" >&2; exit 5; }

write_reference() {
  gatesyn ref --top "$top" "${ref_libs[@]}" "${box_args[@]}" -DLM_MACROS -o "$work/in/golden.v" \
    --findings "$work/in/findings.txt" "$@" > "$work/ref.log" 2>&1 \
    || { cat "$work/ref.log"; echo "equiv: the reference of $top was not written" >&2; exit 4; }
}

# Every block named must be a box of the reference, and there must be no other box
check_boxes() {
  local found
  found=$(sed -n 's/^module \([A-Za-z0-9_$]*\).*/\1/p' "$work/in/golden.v.boxes" | sort | tr '\n' ' ')
  if [ "$found" != "$(printf '%s\n' "${blocks[@]}" | sed '/^$/d' | sort | tr '\n' ' ')" ]; then
    echo "equiv: the boxes of the reference ($found) are not the blocks named (${blocks[*]})" >&2
    exit 4
  fi
}

# The blocks named must be those that synthesis kept, as listed beside the netlist
check_netlist_blocks() {
  local listed=$1/blocks
  [ -f "$listed" ] || { echo "equiv: no list of blocks $listed beside the netlist" >&2; exit 5; }
  if [ "$(sed '/^$/d' "$listed" | sort | tr '\n' ' ')" != "$(printf '%s\n' "${blocks[@]}" | sed '/^$/d' | sort | tr '\n' ' ')" ]; then
    echo "equiv: the netlist was synthesized with the blocks ($(tr '\n' ' ' < "$listed")), not with EQ_BLOCKS (${blocks[*]})" >&2
    exit 5
  fi
}

# The pins of each block's abstract must be its module's port bits, which the proof takes on trust,
# so a block without an abstract fails the check
check_pins() {
  local block lef
  for block in "${blocks[@]}"; do
    lef=${EQ_BLOCK_DIR:-}/$block.lef
    [ -n "${EQ_BLOCK_DIR:-}" ] && [ -f "$lef" ] \
      || { echo "equiv: the pins of $block cannot be checked, there is no abstract $lef" >&2; exit 4; }
    "${PYTHON:-python3}" "$(dirname "$0")/../syn/block_ports.py" "$lef" "$1" "$block" || exit 4
  done
}

check_netlist_blocks "$netlist_dir"

if [ "$kind" = rtl ]; then
  [ -d "$golden_from/stages" ] || { echo "equiv: no stages folder in $golden_from" >&2; exit 5; }
  cp -r "$golden_from/stages" "$work/in/stages"
  write_reference "$@"
  check_boxes
  check_pins "$work/in/golden.v.boxes"

  # Under golden_x: free an x of the reference (a pmux default, an undriven bit) must not be
  # used by the netlist, which is the stricter claim, so only these findings stop the check
  if grep -E '^(z|latch|stop) ' "$work/in/findings.txt"; then
    echo "equiv: the reference of $top holds the findings above" >&2
    exit 4
  fi
  golden_entry="['in/golden.v', 'in/golden.v.boxes']"
  candidate_entry="['in/candidate.v', 'in/golden.v.boxes']"
  extra="coarse_cells: true
hints: ['in/stages']"
elif [ ${#blocks[@]} -gt 0 ]; then
  # Only the .boxes file of the reference is used here, and the golden is the netlist
  mkdir -p "$work/ports"
  (work=$work/ports && mkdir -p "$work/in" && write_reference "$@" && check_boxes)
  cp "$work/ports/in/golden.v.boxes" "$work/in/blocks.v"
  check_pins "$work/in/blocks.v"
  cp "$golden_from" "$work/in/golden.v"
  golden_entry="['in/golden.v', 'in/blocks.v']"
  candidate_entry="['in/candidate.v', 'in/blocks.v']"
  extra=""
else
  cp "$golden_from" "$work/in/golden.v"
  golden_entry="'in/golden.v'"
  candidate_entry="'in/candidate.v'"
  extra=""
fi

cat > "$work/job.yaml" <<JOB
input_paths:
  - $golden_entry
  - $candidate_entry
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(quote_list "${cell_libs[@]}" "${macro_libs[@]}")
mode: replace
golden_x: $golden_x
clock: ['i_clk']
$extra
budget_wall_s: ${EQ_WALL_S:-3600}
threads: ${EQ_THREADS:-4}
JOB

# Exit 0 alone is a proof; 2 (no answer) fails like 1
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/eqcheck.log" 2>&1 || status=$?
grep -E 'Verdict' "$work/eqcheck.log" || tail -n 20 "$work/eqcheck.log"
if [ "$status" -eq 0 ] && [ "$golden_x" = dont_care ]; then
  echo "EQUIVALENT $top ($kind), with an x of the reference as any value"
elif [ "$status" -eq 0 ]; then
  echo "EQUIVALENT $top ($kind)"
else
  echo "NOT PROVED $top ($kind), exit $status, log $work/eqcheck.log"
fi
exit "$status"
