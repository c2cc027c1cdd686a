#!/usr/bin/env bash
set -uo pipefail

libs=()
dont_use=()
period=
threads=2
wall=600
rss=4
while [ $# -gt 4 ]; do
  case "$1" in
    --lib) libs+=("$2"); shift 2 ;;
    --dont-use) dont_use+=("$2"); shift 2 ;;
    --period) period=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --wall) wall=$2; shift 2 ;;
    --rss) rss=$2; shift 2 ;;
    *) echo "mutant_proof.sh: unknown word $1" >&2; exit 5 ;;
  esac
done
if [ $# -ne 4 ] || [ ${#libs[@]} -eq 0 ] || [ -z "$period" ]; then
  echo "mutant_proof.sh: --period PS --lib L.. [options] GOLD_LIST MUTANT_LIST TOP FOLDER" >&2
  exit 5
fi
gold_list=$(realpath "$1")
mutant_list=$(realpath "$2")
top=$3
folder=$4

# The checker refuses a path through a link and inputs in its own folder,
# so it runs in the real folder with its inputs in in/.
rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(realpath "$folder")
cd "$folder" || exit 5

# REFERENCE FROM THE GOLD RTL
if ! gatesyn ref --top "$top" --ignore-assertions --threads "$threads" \
    --findings in/ref.found -o in/ref.v -F "$gold_list" > ref.log 2>&1; then
  tail -20 ref.log
  echo "proof $top: the reference was not written"
  exit 5
fi

# SYNTHESIS OF THE MUTANT COPY
synth_options=(--top "$top" --period "$period" --same-polarity --provable --effort 0 --ignore-assertions
  --threads "$threads" --stages in/stages -o in/netlist.v)
for lib in "${libs[@]}"; do synth_options+=(--lib "$lib"); done
for cell in "${dont_use[@]}"; do synth_options+=(--dont-use "$cell"); done
if ! gatesyn "${synth_options[@]}" -F "$mutant_list" > synth.log 2>&1; then
  tail -20 synth.log
  echo "proof $top: synthesis of the mutant failed"
  exit 5
fi

# CHECK
# An x of the reference must be matched too (golden_x: free), so a finding
# of x in the reference can only fail the check.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for lib in "${libs[@]}"; do printf "%s'%s'" "$separator" "$lib"; separator=", "; done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 2"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: $wall"
  echo "budget_rss_gb: $rss"
  echo "threads: $threads"
} > job.yaml
timeout --foreground -k 30 $((wall + 120)) eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
echo "proof $top: eqcheck exit $status"
grep -h 'Verdict' eqcheck.log | cut -c1-200
exit $status
