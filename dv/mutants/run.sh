#!/usr/bin/env bash
# Steps of make mutants, called by dv/mutants/mutants.mk:
#   setup                  fresh output folder and an unmutated copy of the repository
#   baseline BENCH TEST..  builds BENCH in that copy and runs the named tests there
#   row ID                 applies one row to its own copy, builds its bench and runs its test
#   report [ID..]          prints every result and fails unless each row is killed or waived
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=${MUTANT_BUILD:-$PWD/build/mutants}
verilate=$out/base/dv/mutants/verilate.sh

# a value of bench.mk, continuation lines joined
bench_value() {
  awk -v name="$2" '
    joining { value = value " " $0; joining = sub(/\\$/, "", value); next }
    $1 == name && $2 == ":=" { value = $0; sub(/^[^=]*:= */, "", value); joining = sub(/\\$/, "", value) }
    END { print value }
  ' "dv/$1/bench.mk" 2> /dev/null
}

# Both the unmutated build and the rows sit at build/BENCH of a copy, so
# that the generated makefiles match and only changed files are compiled.
copy_repository() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv Makefile "$1"/
}

# runs the named tests of one bench in a copy, without a time limit of its own
bench_make() {
  local dir=$1 bench=$2 tests=$3 limit
  limit=$(bench_value "$bench" "${bench}_TIMEOUT")
  make -C "$dir" BUILD=build JOBS=1 VERILATOR="$verilate" "${bench}_TESTS=$tests" "${bench}_CI_TESTS=" \
    "${bench}_KNOWN_MISS=" "${bench}_TIMEOUT=--verbose ${limit:-300}" "test-$bench"
}

setup() {
  rm -rf "$out"
  copy_repository "$out/base"
}

baseline() {
  local bench=$1
  shift
  bench_make "$out/base" "$bench" "$*" > "$out/base-$bench.log" 2>&1
  grep "^PASS $bench " "$out/base-$bench.log" | cut -d ' ' -f 3 > "$out/base-$bench.pass"
  echo "mutants: unmutated $bench passes $(wc -l < "$out/base-$bench.pass") of $# tests"
}

# Prints "status detail" for one row. Every status but killed, survived and
# waived fails the run.
run_one() {
  local id=$1 file=$2 number=$3 old=$4 new=$5 bench=$6 test=$7
  local dir=$out/$id
  local limit found log moved=""

  if [ ! -f "dv/$bench/bench.mk" ]; then
    echo "no-bench dv/$bench/bench.mk is missing"
    return
  fi
  if ! echo " $(bench_value "$bench" "${bench}_TESTS") " | grep -q " $test "; then
    echo "no-test $test is not in ${bench}_TESTS"
    return
  fi
  if ! grep -qx "$test" "$out/base-$bench.pass" 2> /dev/null; then
    echo "baseline-fail $test fails without the mutant, see $out/base-$bench.log"
    return
  fi

  # Edits elsewhere in the file move lines, so the old text is looked up and
  # the match nearest the drawn line is taken. Where the text occurs more than
  # once, a moved line could be taken for another one, so the table's line
  # number must be brought up to date first.
  if [ ! -f "$file" ]; then
    echo "line-gone $file no longer exists"
    return
  fi
  found=$(OLD=$old awk -v n="$number" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      matches++
      distance = NR > n ? NR - n : n - NR
      if (best == "" || distance < best) { best = distance; line = NR }
    }
    END { print line, matches }
  ' "$file")
  if [ "$found" = " " ] || [ -z "${found% *}" ]; then
    echo "line-gone $file:$number no longer holds the old text"
    return
  fi
  if [ "${found% *}" != "$number" ] && [ "${found#* }" -gt 1 ]; then
    echo "ambiguous the old text occurs ${found#* } times in $file and no longer at line $number"
    return
  fi
  [ "${found% *}" != "$number" ] && moved=" (line now ${found% *})"
  number=${found% *}

  # apply the change to the copy only, keeping the indentation
  copy_repository "$dir"
  NEW=$new awk -v n="$number" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
    "$file" > "$dir/$file"
  if [ "$(diff "$file" "$dir/$file" | grep -c '^[<>]')" -ne 2 ]; then
    echo "no-change the copy does not differ from $file in exactly line $number"
    return
  fi

  # start from the unmutated objects, so that only the changed files compile
  mkdir -p "$dir/build/$bench"
  cp -a "$out/base/build/$bench/obj" "$dir/build/$bench/obj"

  limit=$(bench_value "$bench" "${bench}_TIMEOUT")
  bench_make "$dir" "$bench" "$test" > "$dir/make.log" 2>&1
  rm -rf "$dir/build/$bench/obj"
  log=$dir/build/$bench/$test.log

  # timeout --verbose marks a wall-clock time-out in the test log
  if ! ls "$dir/build/$bench"/V* > /dev/null 2>&1; then
    echo "build-error see $dir/make.log"
  elif grep -qE "^PASS $bench $test( |\$)" "$dir/make.log"; then
    echo "survived $test passed$moved"
  elif grep -q '^timeout: sending signal' "$log" 2> /dev/null; then
    echo "time-out after ${limit:-300} s, see $log"
  elif grep -q "^FAIL $bench $test " "$dir/make.log"; then
    echo "killed $(grep -m 1 -E '%(Fatal|Error)|watchdog' "$log" | sed 's/^\[[0-9]*\] //' | cut -c 1-120)$moved"
  else
    echo "no-run see $dir/make.log"
  fi
}

row() {
  local id=$1 start result
  start=$(date +%s)
  result=$(awk -F '\t' -v id="$id" '$1 == id' "$table" | {
    IFS=$'\t' read -r id unit file number kind old new bench test result
    run_one "$id" "$file" "$number" "$old" "$new" "$bench" "$test"
  })
  printf '%s\t%s\n' "$result" "$(($(date +%s) - start))" > "$out/$id.result"
}

report() {
  local fail=0 waived status detail seconds selected=0
  waived=$(awk -F '\t' 'NR > 1 && $1 != "" { n++ } END { print n + 0 }' "$waivers" 2> /dev/null || echo 0)
  if [ "$waived" -gt 2 ]; then
    echo "mutants: $waived waivers, at most 2 are allowed"
    fail=1
  fi

  # one line per row in table order, then the summary
  : > "$out/results.tsv"
  while IFS=$'\t' read -r id unit file number kind old new bench test result; do
    [ "$id" = id ] && continue
    echo " $* " | grep -q " $id " || continue
    selected=$((selected + 1))
    status=no-run
    detail="no result in $out"
    seconds=0
    if [ -f "$out/$id.result" ]; then
      IFS=$'\t' read -r result seconds < "$out/$id.result"
      status=${result%% *}
      detail=${result#* }
    fi
    if [ "$status" = survived ] && awk -F '\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
      status=waived
    fi
    case $status in
      killed | waived) ;;
      *) fail=1 ;;
    esac
    printf '%-13s %s %-10s %s:%s %s/%s in %s s, %s\n' "$status" "$id" "$unit" "$file" "$number" "$bench" "$test" \
      "$seconds" "$detail"
    printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$unit" "$detail" >> "$out/results.tsv"
  done < "$table"

  if [ "$selected" -eq 0 ]; then
    echo "mutants: no row selected, so nothing was checked"
    exit 1
  fi
  echo "mutants: $(cut -f 2 "$out/results.tsv" | sort | uniq -c | awk '{ printf "%s%s %s", sep, $1, $2; sep = ", " }')"
  exit "$fail"
}

# Every step after the setup works in the unmutated copy, so that edits to
# the working tree during a run change nothing.
step=${1:-}
shift || true
if [ "$step" != setup ]; then
  cd "$out/base" || exit 1
fi
case $step in
  setup) setup ;;
  baseline) baseline "$@" ;;
  row) row "$@" ;;
  report) report "$@" ;;
  *)
    echo "usage: run.sh setup | baseline BENCH TEST.. | row ID | report [ID..]" >&2
    exit 2
    ;;
esac
