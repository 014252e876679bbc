#!/usr/bin/env bash
# Stands in for verilator when a mutant's bench is built. The bench is
# verilated into a staging folder, and only the files that differ from the
# unmutated build already in the object folder are copied over it, so make
# compiles just those and the files that include them.
set -euo pipefail

args=()
mdir=""
top=""
jobs=1
while [ $# -gt 0 ]; do
  case $1 in
    --binary) args+=(--main --exe --timing) ;;
    -Mdir) mdir=$2; shift ;;
    --top-module) top=$2; args+=("$1" "$2"); shift ;;
    --build-jobs) jobs=$2; shift ;;
    *) args+=("$1") ;;
  esac
  shift
done
if [ -z "$mdir" ] || [ -z "$top" ]; then
  echo "verilate.sh: -Mdir and --top-module are required" >&2
  exit 1
fi

stage=$mdir.stage
rm -rf "$stage"
mkdir -p "$mdir"
# Each build runs one short test, so it is compiled without optimization
# unless MUTANT_OPT asks for it, for a test that needs the speed. Every
# generated file is compiled on its own, and the dataflow optimizer is off
# because its temporaries are renumbered by most mutants, which changes the
# root header and so recompiles every file.
"${VERILATOR_BIN:-verilator}" "${args[@]}" -CFLAGS "${MUTANT_OPT:--O0}" --output-groups 0 -fno-dfg \
  --cc -Mdir "$stage"

for file in "$stage"/*; do
  cmp -s "$file" "$mdir/${file##*/}" || cp "$file" "$mdir/"
done
rm -rf "$stage"

make -C "$mdir" -f "V$top.mk" -j "$jobs"
