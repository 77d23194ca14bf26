#!/usr/bin/env bash
set -u

filelist=""
top=""
seed=""
dut=""
compile_only=0
netlist=0
c_files=()
params=()
plusargs=()

while [ $# -gt 0 ]; do
  case "$1" in
    --filelist) filelist="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --dut) dut="$2"; shift 2 ;;
    --c) c_files+=("$2"); shift 2 ;;
    --param) params+=("$2"); shift 2 ;;
    --compile-only) compile_only=1; shift ;;
    --netlist) netlist=1; shift ;;
    --) shift; plusargs=("$@"); break ;;
    *) echo "sim_run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ -z "$filelist" ] || [ -z "$top" ] || { [ -z "$seed" ] && [ $compile_only -eq 0 ]; }; then
  echo "usage: sim_run.sh --filelist F --top TB (--seed N | --compile-only) [--param NAME=VALUE]..." \
    "[--dut MODULE] [--c FILE]... [--netlist] [-- PLUSARG...]" >&2
  exit 2
fi

# Poppy compiles and runs in one call, and exits 1 on $error or a failed assertion.
# Its batch mode compiles once for many runs, but not with the two-state start
# below, which it compiles again for each run. The two-instance bench compiles
# in under two seconds, so each run compiles its own.
command=(poppy sim -f "$filelist" --top "$top" --threads 1 --build-threads 1)
for param in "${params[@]}"; do
  command+=(-G "$param")
done
if [ $compile_only -eq 1 ]; then
  command+=(--lint-only)
else
  command+=(--seed "$seed")
fi

# A gate-level netlist runs with the cells' timing paths and checks off.
if [ $netlist -eq 1 ]; then
  command+=(-nospecify)
fi

# DPI-C sources, with zlib loaded for crc32
if [ ${#c_files[@]} -gt 0 ]; then
  zlib=$(gcc -print-file-name=libz.so)
  if [ ! -e "$zlib" ]; then
    echo "sim_run.sh: libz.so not found (zlib1g-dev)" >&2
    exit 2
  fi
  command+=("${c_files[@]}" -sv_lib "${zlib%.so}")
fi

# Random two-state start of the DUT's registers and memories
if [ -n "$dut" ] && [ $compile_only -eq 0 ]; then
  command+=("--two-state=random:$seed" --two-state-module "$dut")
fi

echo "sim_run.sh: ${command[*]} ${plusargs[*]}"
exec "${command[@]}" "${plusargs[@]}"
