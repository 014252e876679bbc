#!/usr/bin/env bash
# Draws one-line faults into dv/mutants/mutants.tsv, for example
#   dv/mutants/draw.sh prim:4 sched:4 ingress:3
# Rows are only ever appended. The test column is written as "?" and is set by
# hand before the table is committed, and the result column holds "-" until the
# row has run.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv

# rtl files of each unit, whose bench has the same name
unit_files() {
  case $1 in
    # the package holds elaboration-time tables and sizing only
    prim) ls rtl/prim/*.sv | grep -v '/wk_prim_pkg\.sv$' ;;
    sched) ls rtl/switch/wk_sched*.sv ;;
    ingress) ls rtl/tl/wk_tl_ingress*.sv ;;
    voq) ls rtl/switch/wk_voq*.sv rtl/switch/wk_order*.sv ;;
    switch_out) ls rtl/switch/wk_xbar*.sv rtl/switch/wk_reasm*.sv rtl/tl/wk_tl_egress*.sv ;;
    host) ls rtl/host/wk_host*.sv ;;
    tracker) ls rtl/host/wk_cpl_tracker*.sv ;;
    cfg) ls rtl/cfg/*.sv ;;
    contain) ls rtl/contain/*.sv ;;
    scrub) ls rtl/scrub/*.sv ;;
    dll) ls rtl/dll/*.sv ;;
    *)
      echo "draw: unknown unit $1" >&2
      exit 1
      ;;
  esac
}

# Prints file, line, kind, old text and new text of every candidate line. The
# operators are tried in this order, on the first place in the line where they
# fit, until one changes the line.
#   1 == to !=      7 && to ||       13 !x to x
#   2 != to ==      8 || to &&       14 ~x to x
#   3 < to <=       9 + 1 to + 2     15 | to &
#   4 <= to <       10 - 1 to + 1    16 & to |
#   5 >= to >       11 1'b1 to 1'b0  17 a + b to a - b
#   6 > to >=       12 1'b0 to 1'b1  18 a - b to a + b
# Operator 4 takes only a comparison, never a nonblocking assignment.
candidates() {
  awk '
    function depth(s, n,   i, c, d) {
      d = 0
      for (i = 1; i < n; i++) {
        c = substr(s, i, 1)
        if (c == "(") d++
        else if (c == ")") d--
      }
      return d
    }

    # a <= is a comparison inside parentheses or after the assignment of its line
    function comparison(s, p,   before, q) {
      if (depth(s, p) > 0 || s ~ /^assign /) return 1
      before = substr(s, 1, p - 1)
      if (before ~ /(^|[^=!<>])=($|[^=])/) return 1
      for (q = 1; q < p - 1; q++) {
        if (substr(s, q, 2) == "<=" && depth(s, q) == 0 && substr(s, q - 1, 1) !~ /[<>=!]/) return 1
      }
      return 0
    }

    # inside a cast width such as (WIDTH + 1)'"'"'(x)
    function cast_width(s, p,   i, d, c) {
      d = 0
      for (i = p - 1; i > 0; i--) {
        c = substr(s, i, 1)
        if (c == ")") d++
        else if (c == "(" && d-- == 0) break
      }
      if (i == 0) return 0
      d = 0
      for (i = p; i <= length(s); i++) {
        c = substr(s, i, 1)
        if (c == "(") d++
        else if (c == ")" && d-- == 0) return substr(s, i + 1, 1) == "'"'"'"
      }
      return 0
    }

    function fits(s, p, n, op,   prev, after) {
      prev = substr(s, p - 1, 1)
      after = substr(s, p + n, 1)
      if (op == 1) return prev !~ /[=!<>]/ && after != "="
      if (op == 2) return after != "="
      if (op == 3) return prev != "<" && after !~ /[<=]/
      if (op == 4) return prev !~ /[<>=!]/ && after != "=" && comparison(s, p)
      if (op == 5) return prev !~ /[>=]/
      if (op == 6) return prev !~ /[-=>]/ && after !~ /[>=]/
      if (op == 7) return prev != "&" && after != "&"
      if (op == 8) return prev != "|" && after != "|"
      if ((op == 9 || op == 10 || op >= 17) && cast_width(s, p)) return 0
      if (op == 9 || op == 10) return after !~ /[0-9A-Za-z_'"'"'.]/
      if (op == 11 || op == 12) return prev !~ /[0-9A-Za-z_'"'"']/ && after !~ /[01xzXZ_]/
      if (op == 13) return after != "="
      if (op == 14) return prev != "^" && after !~ /[&|^]/
      if (op == 15) return prev != "|" && after != "|"
      if (op == 16) return prev != "&" && after != "&"
      return 1
    }

    function apply(s, op,   from, p, q) {
      from = FROM[op]
      q = 0
      while ((p = index(substr(s, q + 1), from)) > 0) {
        p += q
        if (fits(s, p, length(from), op)) return substr(s, 1, p - 1) TO[op] substr(s, p + length(from))
        q = p
      }
      return ""
    }

    BEGIN {
      FROM[1] = "=="; TO[1] = "!="
      FROM[2] = "!="; TO[2] = "=="
      FROM[3] = "<"; TO[3] = "<="
      FROM[4] = "<="; TO[4] = "<"
      FROM[5] = ">="; TO[5] = ">"
      FROM[6] = ">"; TO[6] = ">="
      FROM[7] = "&&"; TO[7] = "||"
      FROM[8] = "||"; TO[8] = "&&"
      FROM[9] = " + 1"; TO[9] = " + 2"
      FROM[10] = " - 1"; TO[10] = " + 1"
      FROM[11] = "1'"'"'b1"; TO[11] = "1'"'"'b0"
      FROM[12] = "1'"'"'b0"; TO[12] = "1'"'"'b1"
      FROM[13] = "!"; TO[13] = ""
      FROM[14] = "~"; TO[14] = ""
      FROM[15] = "|"; TO[15] = "&"
      FROM[16] = "&"; TO[16] = "|"
      FROM[17] = " + "; TO[17] = " - "
      FROM[18] = " - "; TO[18] = " + "
      OPS = 18
    }

    # count of blocks still open in a reset branch, zero when the line is outside
    function reset_left(s, open,   n, i, w) {
      n = split(s, w, /[^A-Za-z_]+/)
      for (i = 1; i <= n && open > 0; i++) {
        if (w[i] == "begin") open++
        else if (w[i] == "end") open--
      }
      return open
    }

    FNR == 1 { header = 0; params = 0; decl = 0; constant = 0; reset = 0 }

    {
      line = $0
      sub(/^[ \t]+/, "", line)
      sub(/[ \t]+$/, "", line)
      c = index(line, "//")
      code = c ? substr(line, 1, c - 1) : line
      tail = c ? substr(line, c) : ""
      sub(/[ \t]+$/, "", code)
    }

    # port lists, parameter lists and declarations up to their semicolon
    header { if (code == ");") header = 0; next }
    constant { if (code ~ /^endfunction/) constant = 0; next }
    reset { reset = reset_left(code, reset); next }
    params { if (code ~ /^\)/) params = 0; next }
    decl {
      braces += gsub(/\{/, "{", code) - gsub(/\}/, "}", code)
      if (index(code, ";") && braces <= 0) decl = 0
      next
    }
    code ~ /^(module|interface|program)[ \t]/ && code !~ /;$/ { header = 1; next }
    code ~ /#\($/ { params = 1; next }

    # int functions size the design at elaboration
    code ~ /^function (automatic )?(int|integer) / { constant = 1; next }

    # reset values, because one that is written again before use cannot be caught
    code ~ /rst_n/ && code ~ /begin$/ { reset = 1; next }
    code ~ /^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|inout|import|function|task|modport|struct|enum|union|const|var|static|automatic)([ \t[(]|$)/ ||
    code ~ /^[A-Za-z_][A-Za-z0-9_]*(::[A-Za-z_][A-Za-z0-9_]*)?_[te][ \t[]/ {
      braces = gsub(/\{/, "{", code) - gsub(/\}/, "}", code)
      if (!(index(code, ";") && braces <= 0)) decl = 1
      next
    }

    # resets, loop headers, generate conditions, messages and assertions
    code == "" || code ~ /rst_n|for \(|begin : g_|"|\$(error|fatal|display|warning|info|finish|stop)|assert|assume|cover/ { next }

    {
      new = ""
      for (op = 1; op <= OPS && new == ""; op++) new = apply(code, op)
      if (new == "") next

      control = 0
      for (op = 1; op <= 8 && !control; op++) if (apply(code, op) != "") control = 1
      if (apply(code, 13) != "" || code ~ /\?/) control = 1
      if (code ~ /^(end )?(else )?(if|case|unique case|priority case)[ (]/) control = 1
      target = code
      sub(/^assign /, "", target)
      sub(/ *(<=|=)[^=].*$/, "", target)
      if (target ~ /(valid|ready|_en$|_en\[|enable|req|grant|ack|nak|state|full|empty|busy|done|stall|hold|count|ptr|start|last|first|pop|push|fire|flush|kill|lock|hit|timer|pending)/) control = 1

      print FILENAME "\t" FNR "\t" (control ? "control" : "data") "\t" line "\t" new tail
    }
  ' "$@"
}

# a deterministic byte stream for shuf, one per seed
stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# --list prints the candidates of the named units and draws nothing
if [ "${1:-}" = "--list" ]; then
  shift
  for unit in "$@"; do candidates $(unit_files "$unit"); done
  exit 0
fi

if [ ! -f "$table" ]; then
  printf 'id\tunit\tfile\tline\tkind\told\tnew\tbench\ttest\tresult\n' > "$table"
fi

for request in "$@"; do
  unit=${request%%:*}
  share=${request##*:}
  files=$(unit_files "$unit")
  rows=$(($(wc -l < "$table") - 1))
  controls=$(awk -F '\t' 'NR > 1 && $5 == "control"' "$table" | wc -l)
  datas=$((rows - controls))

  # an odd share gives its extra line to the kind with fewer rows so far
  want_control=$((share / 2))
  want_data=$((share / 2))
  if [ $((share % 2)) -eq 1 ]; then
    if [ "$controls" -le "$datas" ]; then
      want_control=$((want_control + 1))
    else
      want_data=$((want_data + 1))
    fi
  fi

  for kind in control data; do
    want=$want_control
    [ "$kind" = data ] && want=$want_data
    [ "$want" -eq 0 ] && continue

    # lines already in the table, by place or by text, are never drawn again
    pool=$(candidates $files | awk -F '\t' -v kind="$kind" '
      FNR == NR { if (FNR > 1) { seen[$3 "\t" $4] = 1; seen[$3 "\t" $6] = 1 } next }
      $3 == kind && !(($1 "\t" $2) in seen) && !(($1 "\t" $4) in seen)
    ' "$table" -)
    if [ -z "$pool" ]; then
      echo "draw: $unit has no $kind candidates left" >&2
      exit 1
    fi

    seed="wicklow-mutants-$rows-$unit-$kind"
    picked=$(printf '%s\n' "$pool" | shuf -n "$want" --random-source=<(stream "$seed") | sort -t "$(printf '\t')" -k1,1 -k2,2n)
    if [ "$(printf '%s\n' "$picked" | wc -l)" -lt "$want" ]; then
      echo "draw: $unit has fewer than $want $kind candidates" >&2
      exit 1
    fi

    while IFS=$'\t' read -r file number kindname old new; do
      id=$(awk -F '\t' 'NR > 1 && $1 + 0 > max { max = $1 + 0 } END { printf "m%02d", max + 1 }' <(sed 's/^m//' "$table"))
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t?\t-\n' "$id" "$unit" "$file" "$number" "$kindname" "$old" "$new" "$unit" >> "$table"
      echo "$id $unit $file:$number $kindname"
    done <<< "$picked"
  done
done
