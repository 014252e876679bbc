#!/usr/bin/env bash
# Runs every mutant of an enabled unit, or only the ids given, each in its own
# copy of the repository. Exits non-zero when a mutant that is not waived
# survives or when any row could not run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
enabled=dv/mutants/enabled.txt
waivers=dv/mutants/waivers.tsv
out=${MUTANT_BUILD:-build/mutants}
parallel=${MUTANT_PARALLEL:-2}
jobs=${MUTANT_JOBS:-$(($(nproc) / parallel > 0 ? $(nproc) / parallel : 1))}

# a value of bench.mk, continuation lines joined
bench_value() {
  awk -v name="$2" '
    joining { value = value " " $0; joining = sub(/\\$/, "", value); next }
    $1 == name && $2 == ":=" { value = $0; sub(/^[^=]*:= */, "", value); joining = sub(/\\$/, "", value) }
    END { print value }
  ' "dv/$1/bench.mk" 2> /dev/null
}

trim() {
  sed 's/^[[:space:]]*//; s/[[:space:]]*$//'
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

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir"/

  # Edits elsewhere in the file move lines, so the old text is looked up and
  # the match nearest the drawn line is taken.
  if [ ! -f "$file" ]; then
    echo "line-gone $file no longer exists"
    return
  fi
  found=$(OLD=$old awk -v n="$number" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR > n ? NR - n : n - NR
      if (best == "" || distance < best) { best = distance; line = NR }
    }
    END { print line }
  ' "$file")
  if [ -z "$found" ]; then
    echo "line-gone $file:$number no longer holds the old text"
    return
  fi
  [ "$found" != "$number" ] && moved=" (line now $found)"
  number=$found

  # apply the change to the copy only, keeping the indentation
  NEW=$new awk -v n="$number" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
    "$file" > "$dir/$file"
  if [ "$(diff "$file" "$dir/$file" | grep -c '^[<>]')" -ne 2 ]; then
    echo "no-change the copy does not differ from $file in exactly line $number"
    return
  fi

  # start from the unmutated objects, so that only the changed files compile
  if [ -d "$out/baseline/$bench/obj" ]; then
    mkdir -p "$dir/build/$bench"
    cp -a "$out/baseline/$bench/obj" "$dir/build/$bench/obj"
  fi

  # timeout --verbose marks a wall-clock time-out in the test log
  limit=$(bench_value "$bench" "${bench}_TIMEOUT")
  make -C "$dir" BUILD=build JOBS="$jobs" VERILATOR="$PWD/dv/mutants/verilate.sh" "${bench}_TESTS=$test" \
    "${bench}_KNOWN_FAIL=" "${bench}_TIMEOUT=--verbose ${limit:-300}" "test-$bench" > "$dir/make.log" 2>&1
  rm -rf "$dir/build/$bench/obj"
  log=$dir/build/$bench/$test.log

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

# rows of the enabled units, or of the ids given
chosen() {
  while IFS=$'\t' read -r id unit file number kind old new bench test; do
    [ "$id" = id ] && continue
    if [ $# -gt 0 ]; then
      echo " $* " | grep -q " $id " || continue
    elif ! grep -qx "$unit" "$enabled"; then
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$number" "$kind" "$old" "$new" "$bench" "$test"
  done < "$table"
}

mkdir -p "$out"
results=$out/results.tsv
: > "$results"
running=0
selected=0

# Every named test must pass on the unmutated rtl first, or its failure with a
# mutant would prove nothing.
passing=$out/baseline.txt
: > "$passing"
for bench in $(chosen "$@" | cut -f 8 | sort -u); do
  tests=$(chosen "$@" | awk -F '\t' -v bench="$bench" '$8 == bench && $9 != "?" { print $9 }' | sort -u | tr '\n' ' ')
  [ -z "$tests" ] && continue
  [ -f "dv/$bench/bench.mk" ] || continue
  limit=$(bench_value "$bench" "${bench}_TIMEOUT")
  make BUILD="$out/baseline" JOBS="$jobs" VERILATOR="$PWD/dv/mutants/verilate.sh" "${bench}_TESTS=$tests" "${bench}_KNOWN_FAIL=" \
    "${bench}_TIMEOUT=${limit:-300}" "test-$bench" > "$out/baseline-$bench.log" 2>&1
  grep "^PASS $bench " "$out/baseline-$bench.log" | cut -d ' ' -f 1-3 >> "$passing"
  echo "baseline $bench: $(grep -c "^PASS $bench " "$out/baseline-$bench.log") of $(wc -w <<< "$tests") tests pass"
done

while IFS=$'\t' read -r id unit file number kind old new bench test; do
  selected=$((selected + 1))

  if [ "$test" = "?" ]; then
    printf '%s\tno-test\tno test chosen\n' "$id" >> "$results"
    continue
  fi
  if [ -f "dv/$bench/bench.mk" ] && ! grep -qx "PASS $bench $test" "$passing"; then
    printf '%s\tbaseline-fail\t%s fails without the mutant, see %s\n' "$id" "$test" "$out/baseline-$bench.log" >> "$results"
    continue
  fi

  {
    result=$(run_one "$id" "$file" "$number" "$old" "$new" "$bench" "$test")
    printf '%s\t%s\t%s\n' "$id" "${result%% *}" "${result#* }" >> "$results"
  } &
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done < <(chosen "$@")
wait

if [ "$selected" -eq 0 ]; then
  echo "mutants: no row selected, so nothing was checked"
  exit 1
fi

# one line per mutant in table order, then the summary
fail=0
waived=$(awk -F '\t' 'NR > 1 && $1 != "" { n++ } END { print n + 0 }' "$waivers" 2> /dev/null || echo 0)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived waivers, at most 2 are allowed"
  fail=1
fi
while IFS=$'\t' read -r id unit file number kind old new bench test; do
  [ "$id" = id ] && continue
  line=$(awk -F '\t' -v id="$id" '$1 == id' "$results")
  [ -z "$line" ] && continue
  status=$(cut -f 2 <<< "$line")
  detail=$(cut -f 3 <<< "$line")
  if [ "$status" = survived ] && awk -F '\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers" 2> /dev/null; then
    status=waived
  fi
  case $status in
    killed | waived) ;;
    *) fail=1 ;;
  esac
  printf '%-10s %s %-10s %s:%s %s/%s %s\n' "$status" "$id" "$unit" "$file" "$number" "$bench" "$test" "$detail"
  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$detail" "$unit" >> "$results.final"
done < "$table"
mv "$results.final" "$results"

# a unit's rows can join CI once every one of them is killed or waived
awk -F '\t' '
  { rows[$4]++; if ($2 == "killed" || $2 == "waived") done[$4]++ }
  END { for (unit in rows) printf "unit %-10s %d of %d killed or waived%s\n", unit, done[unit], rows[unit], done[unit] == rows[unit] ? ", all" : "" }
' "$results" | sort

echo "mutants: $(cut -f 2 "$results" | sort | uniq -c | awk '{ printf "%s%s %s", sep, $1, $2; sep = ", " }')"
exit "$fail"
