#!/bin/bash
set -euo pipefail

top=""
filelist=""
defines=""
params=""
libs=""
netlist=""
stages=""
dir=""
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2 ;;
    --filelist) filelist=$2 ;;
    --defines) defines=$2 ;;
    --params) params=$2 ;;
    --libs) libs=$2 ;;
    --netlist) netlist=$2 ;;
    --stages) stages=$2 ;;
    --dir) dir=$2 ;;
    *) echo "equiv.sh: unknown option $1" >&2; exit 2 ;;
  esac
  shift 2
done
# An earlier verdict must never outlive this run, whatever stops it.
if [ -n "$dir" ]; then
  rm -rf "$dir"
fi

for name in top filelist libs netlist dir; do
  if [ -z "${!name}" ]; then
    echo "equiv.sh: --$name is required" >&2
    exit 2
  fi
done
if [ ! -f "$netlist" ]; then
  echo "equiv.sh: netlist $netlist is missing" >&2
  exit 2
fi

# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so every input is copied one folder below --dir.
mkdir -p "$dir/in"
dir=$(realpath "$dir")

# REFERENCE
ref_args=(--top "$top" -o "$dir/in/ref.v")
for define in $defines; do ref_args+=(-D "$define"); done
for param in $params; do ref_args+=(-G "$param"); done
for lib in $libs; do ref_args+=(--lib "$lib"); done
gatesyn ref "${ref_args[@]}" -f "$filelist"
cp "$netlist" "$dir/in/net.v"

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo -n "liberty_files: ["
  separator=""
  for lib in $libs; do
    echo -n "$separator'$(realpath "$lib")'"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: 1800"
  if [ -n "$stages" ] && [ -d "$stages" ]; then
    cp -r "$stages" "$dir/in/stages"
    echo "hints: ['in/stages']"
  fi
} > "$dir/job.yaml"

# CHECK
# Exit 0 is the only pass; 2 is no answer, which fails too. result.txt
# gives the outcome to the layout summary in plain words.
cd "$dir"
status=0
eqcheck --config job.yaml || status=$?
if [ $status -eq 0 ]; then
  echo "equivalent" > result.txt
else
  echo "not proved (exit $status)" > result.txt
fi
exit $status
