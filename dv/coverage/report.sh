#!/usr/bin/env bash
# Prints line and branch coverage of rtl/ and every cover point from one
# merged coverage database, for example
#   dv/coverage/report.sh build/coverage/merged.dat 90
# Fails when lines or branches fall below the target or a cover point is
# never hit.
set -euo pipefail
cd "$(dirname "$0")/../.."

data=$1
target=${2:-90}
exclude=dv/coverage/exclude.tsv
missed=$(dirname "$data")/uncovered.txt

if [ ! -s "$data" ]; then
  echo "coverage: $data is missing or empty, so nothing was measured"
  exit 1
fi

# A point is one source location, summed over every instance and test, so a
# line counts as covered when any instance runs it.
awk -v exclude="$exclude" -v target="$target" -v missed="$missed" '
  function source(file, number,   text) {
    if (!(file in loaded)) {
      loaded[file] = 1
      n = 0
      while ((getline text < file) > 0) {
        gsub(/^[ \t]+|[ \t]+$/, "", text)
        lines[file, ++n] = text
      }
      close(file)
    }
    return lines[file, number]
  }

  function excluded(file, number) {
    return ((file, "*") in skip) || ((file, source(file, number)) in skip)
  }

  BEGIN {
    FS = "\t"
    while ((getline row < exclude) > 0) {
      split(row, field, "\t")
      if (row ~ /^#/ || field[1] == "file" || field[1] == "") continue
      if (field[3] == "") {
        print "coverage: exclusion without a reason in " exclude ": " row
        bad = 1
      }
      skip[field[1], field[2]] = 1
    }
    close(exclude)
    FS = " "
  }

  /^C / {
    count = $NF
    body = $0
    sub(/^C \047/, "", body)
    sub(/\047 [0-9]+$/, "", body)
    split("", value)
    pairs = split(body, pair, "\001")
    for (i = 1; i <= pairs; i++) {
      if (pair[i] == "") continue
      split(pair[i], kv, "\002")
      value[kv[1]] = kv[2]
    }
    file = value["f"]
    type = value["t"]

    if (type == "user") {
      name = file ":" value["o"]
      hits[name] += count
      instances[name]++
      if (count > 0) hit_instances[name]++
      next
    }
    if (file !~ /^rtl\//) next
    if (excluded(file, value["l"])) {
      if (type == "line") dropped_line[file, value["l"]] = 1
      else if (type == "branch") dropped_branch[file, value["l"], value["n"], value["o"]] = 1
      next
    }
    if (type == "line") {
      key = file SUBSEP value["l"]
      line_total[key] += count
    } else if (type == "branch") {
      key = file SUBSEP value["l"] SUBSEP value["n"] SUBSEP value["o"]
      branch_total[key] += count
    }
  }

  function percent(a, b) {
    return b ? 100 * a / b : 0
  }

  END {
    printf "" > missed
    for (key in line_total) {
      lines_found++
      if (line_total[key] > 0) lines_hit++
      else { split(key, part, SUBSEP); print "line " part[1] ":" part[2] >> missed }
    }
    for (key in branch_total) {
      branches_found++
      if (branch_total[key] > 0) branches_hit++
      else { split(key, part, SUBSEP); print "branch " part[1] ":" part[2] " " part[4] >> missed }
    }
    for (key in dropped_line) lines_dropped++
    for (key in dropped_branch) branches_dropped++

    if (lines_found == 0 || branches_found == 0) {
      print "coverage: no rtl line or branch in the database, so nothing was measured"
      exit 1
    }
    printf "coverage: rtl lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), target %d%%\n",
      lines_hit, lines_found, percent(lines_hit, lines_found),
      branches_hit, branches_found, percent(branches_hit, branches_found), target
    printf "coverage: %d lines and %d branches excluded by %s, uncovered ones listed in %s\n",
      lines_dropped, branches_dropped, exclude, missed

    for (name in hits) {
      points++
      if (hits[name] > 0) points_hit++
      else never = 1
      printf "cover %-60s %9d hits, %d of %d instances\n", name, hits[name], hit_instances[name], instances[name] | "sort"
    }
    close("sort")
    printf "coverage: %d of %d cover points hit\n", points_hit, points

    miss = percent(lines_hit, lines_found) < target || percent(branches_hit, branches_found) < target || never
    exit bad ? 1 : miss ? 2 : 0
  }
' "$data" && status=0 || status=$?
[ -f "$missed" ] && sort -o "$missed" "$missed"

case $status in
  0) echo "coverage: target met" ;;
  2)
    echo "FAIL coverage below the target or a cover point never hit"
    exit 1
    ;;
  *) exit 1 ;;
esac
