#!/usr/bin/env bash
set -u

filelist=""
top=""
seed=""
dut=""
c_files=()
plusargs=()

while [ $# -gt 0 ]; do
  case "$1" in
    --filelist) filelist="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --dut) dut="$2"; shift 2 ;;
    --c) c_files+=("$2"); shift 2 ;;
    --) shift; plusargs=("$@"); break ;;
    *) echo "sim_run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ -z "$filelist" ] || [ -z "$top" ] || [ -z "$seed" ]; then
  echo "usage: sim_run.sh --filelist F --top TB --seed N [--dut MODULE] [--c FILE]... [-- PLUSARG...]" >&2
  exit 2
fi

# Poppy compiles and runs in one call, and exits 1 on $error or a failed assertion.
command=(poppy sim -f "$filelist" --top "$top" --seed "$seed" --threads 1 --build-threads 1)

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
if [ -n "$dut" ]; then
  command+=("--two-state=random:$seed" --two-state-module "$dut")
fi

echo "sim_run.sh: ${command[*]} ${plusargs[*]}"
exec "${command[@]}" "${plusargs[@]}"
