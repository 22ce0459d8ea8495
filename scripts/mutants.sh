#!/usr/bin/env bash
# Deliberate test bugs of the mutant table, applied to copies of the RTL only
#   mutants.sh draw SEED CONTROL OTHER [RTL_FILE...]   add rows drawn with shuf
#   mutants.sh prune                                   drop rows whose line is gone
#   mutants.sh check                                   check the table's form
#   mutants.sh run BUILD_DIR ID                        run one row against its test
set -u
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
columns=$'id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\tactive'
operators=(invert_condition swap_and_or eq_neq off_by_one stuck_at)
excluded=" rtl/bsq_pkg.sv rtl/bsq_decoder.sv rtl/bsq_ram_1p.sv rtl/bsq_ram_1r1w.sv rtl/bsq_reset_sync.sv "

rows() {
  awk -F'\t' '!/^#/ && $1 != "id"' "$table"
}

# Line of a row's old text: its own line, else the nearest copy of it
find_line() {
  OLD=$3 awk -v want="$2" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR > want ? NR - want : want - NR
      if (found == "" || distance < best) { best = distance; found = NR }
    }
    END { print found }' "$1"
}

# Comment lines stay above the header, so a new one follows the last of them
add_comment() {
  TEXT=$1 awk '!/^#/ && !done { print ENVIRON["TEXT"]; done = 1 } { print }' "$table" >"$table.new" &&
    mv "$table.new" "$table"
}

check() {
  head -n 1 "$table" | grep -q '^# Deliberate test bugs' || { echo "$table: no deliberate test bug header"; return 1; }
  COLUMNS_LINE=$columns awk -F'\t' '
    /^#/ { next }
    !header { header = 1; if ($0 != ENVIRON["COLUMNS_LINE"]) { print "bad header at line " NR; bad = 1 }; next }
    NF != 10 || $1 !~ /^[0-9]+$/ || ($1 in seen) || $5 !~ /^(control|other)$/ || $10 !~ /^(yes|no|known|waived)$/ {
      print "bad row at line " NR; bad = 1
    }
    { seen[$1]; active += ($10 == "yes" || $10 == "known") }
    END {
      if (!active) { print "no active rows"; bad = 1 }
      exit bad
    }' "$table"
}

prune() {
  local id file line old gone=" "
  while IFS=$'\t' read -r id _ file line _ _ old _; do
    if [ ! -f "$file" ] || [ -z "$(find_line "$file" "$line" "$old")" ]; then
      gone+="$id "
      echo "row $id dropped: $file:$line no longer holds its old text"
    fi
  done < <(rows)
  for id in $gone; do
    add_comment "# Row $id left the table because its line is gone."
  done
  GONE=$gone awk -F'\t' '/^#/ || !index(ENVIRON["GONE"], " " $1 " ")' "$table" >"$table.new" &&
    mv "$table.new" "$table"
}

# Candidate lines: assignments and conditions of the synthesized logic,
# outside reset branches, functions and assertion blocks
candidates() {
  awk '
    {
      code = $0
      sub(/\/\/.*/, "", code)
      gsub(/^[ \t]+|[ \t]+$/, "", code)
      begins = ends = 0
      count = split(code, word, /[^A-Za-z0-9_]+/)
      for (i = 1; i <= count; i++) {
        begins += word[i] == "begin"
        ends += word[i] == "end"
      }
    }
    skip {
      if (code ~ /^`ifn?def/) skip++
      if (code ~ /^`endif/) skip--
      next
    }
    code ~ /^`ifndef[ \t]+SYNTHESIS/ { skip = 1; next }
    function_body || code ~ /^function/ { function_body = code !~ /^endfunction/; next }
    reset {
      reset -= ends
      if (reset > 0) reset += begins
      next
    }
    code ~ /if[ \t]*\([ \t]*![ \t]*rst_ni[ \t]*\)/ { reset = begins; next }
    code == "" || $0 ~ /\t/ || code ~ /^`/ { next }
    code ~ /^(logic|localparam|parameter|input|output|typedef|genvar|initial|return|for)([^A-Za-z0-9_]|$)/ || code ~ /^\./ { next }
    code ~ /^(always|begin|end|else[ \t]*$)/ && code !~ /^end[ \t]+else[ \t]+if/ { next }
    code ~ /(^|[^A-Za-z0-9_])(if|case[zx]?)[ \t]*\(|\?|&&|\|\||==|!=/ { print "control\t" FILENAME "\t" FNR; next }
    code ~ /(<=|[^=!<>]=([^=]|$))/ && code !~ /unused[A-Za-z0-9_]*[ \t]*=/ { print "other\t" FILENAME "\t" FNR }
  ' "$@"
}

# First operator, in the list order from START, that changes the line
mutate() {
  CODE=$1 awk -v start="$2" -v list="${operators[*]}" '
    function invert_condition(code,   open, depth, i, c) {
      if (!match(code, /(^|[^A-Za-z0-9_])if[ \t]*\(/)) return ""
      open = RSTART + RLENGTH
      depth = 1
      for (i = open; i <= length(code) && depth; i++) {
        c = substr(code, i, 1)
        depth += (c == "(") - (c == ")")
      }
      if (depth) return ""
      return substr(code, 1, open - 1) "!(" substr(code, open, i - 1 - open) ")" substr(code, i - 1)
    }
    function swap_and_or(code,   at) {
      if ((at = index(code, "&&"))) return substr(code, 1, at - 1) "||" substr(code, at + 2)
      if ((at = index(code, "||"))) return substr(code, 1, at - 1) "&&" substr(code, at + 2)
      return ""
    }
    function eq_neq(code,   i, pair) {
      for (i = 1; i < length(code); i++) {
        pair = substr(code, i, 2)
        if ((pair == "==" || pair == "!=") && substr(code, i - 1, 1) !~ /[=!<>]/ && substr(code, i + 2, 1) != "=")
          return substr(code, 1, i - 1) (pair == "==" ? "!=" : "==") substr(code, i + 2)
      }
      return ""
    }
    # Widths, bit selects and casts set sizes, not logic, so they are masked
    function off_by_one(code,   masked, rest, at, literal, digit, top) {
      masked = code
      while (match(masked, /\[[^][]*\]|\([^()]*\)\x27/)) masked = substr(masked, 1, RSTART - 1) sprintf("%*s", RLENGTH, "") substr(masked, RSTART + RLENGTH)
      rest = masked
      at = 0
      while (match(rest, /[0-9]+(\x27[dDhHbB][0-9a-fA-F_]+)?/)) {
        at += RSTART
        literal = substr(rest, RSTART, RLENGTH)
        # A sized literal steps its last digit, up unless it is the highest digit of its base
        if (literal ~ /\x27/) {
          digit = tolower(substr(literal, length(literal), 1))
          top = literal ~ /\x27[bB]/ ? "1" : literal ~ /\x27[hH]/ ? "f" : "9"
          digit = substr("0123456789abcdef", index("0123456789abcdef", digit) + (digit == top ? -1 : 1), 1)
          return substr(code, 1, at + RLENGTH - 2) toupper(digit) substr(code, at + RLENGTH)
        }
        if (substr(masked, at - 1, 1) !~ /[A-Za-z0-9_\x27$.]/ && substr(masked, at + RLENGTH, 1) !~ /[A-Za-z0-9_\x27.]/)
          return substr(code, 1, at - 1) (literal + 1) substr(code, at + RLENGTH)
        at += RLENGTH - 1
        rest = substr(rest, RSTART + RLENGTH)
      }
      return ""
    }
    function stuck_at(code,   left, right) {
      if (!match(code, /^[ \t]*(assign[ \t]+)?[][A-Za-z0-9_.:+ -]+(<=|=)[ \t]*/)) return ""
      left = substr(code, 1, RLENGTH)
      right = substr(code, RLENGTH + 1)
      if (right !~ /;[ \t]*$/ || right ~ /^=/) return ""
      sub(/[ \t]*;[ \t]*$/, "", right)
      return left (right == "\x270" || right == "0" || right == "1\x27b0" ? "\x271" : "\x270") ";"
    }
    BEGIN {
      code = ENVIRON["CODE"]
      count = split(list, name, " ")
      for (k = 0; k < count; k++) {
        operator = name[(start + k) % count + 1]
        if (operator == "invert_condition") new = invert_condition(code)
        if (operator == "swap_and_or") new = swap_and_or(code)
        if (operator == "eq_neq") new = eq_neq(code)
        if (operator == "off_by_one") new = off_by_one(code)
        if (operator == "stuck_at") new = stuck_at(code)
        if (new != "" && new != code) { print operator "\t" new; exit }
      }
    }'
}

# Own unit testbench, else the smallest one that lists the file, else a top-level test
covering_test() {
  local file=$1 unit=${1#rtl/bsq_}
  unit=${unit%.sv}
  if grep -qx "$file" "dv/unit/$unit/tb.f" 2>/dev/null; then
    echo "unit_$unit"
    return
  fi
  unit=$(grep -lx "$file" dv/unit/*/tb.f | while read -r list; do
    echo "$(grep -c '^rtl/' "$list") $(basename "$(dirname "$list")")"
  done | sort -k1,1n -k2,2 | head -n 1 | cut -d ' ' -f 2)
  if [ -n "$unit" ]; then
    echo "unit_$unit"
  elif [ "$file" = rtl/bsq_regs.sv ]; then
    echo top_registers
  else
    echo top_random_mix
  fi
}

draw() {
  local seed=$1 kind entry file line raw code operator new id want
  local -A share=([control]=$2 [other]=$3)
  shift 3
  local files=("$@")
  add_comment "# Draw: scripts/mutants.sh draw $seed ${share[control]} ${share[other]}${1:+ $*}"
  if [ ${#files[@]} -eq 0 ]; then
    for file in rtl/bsq_*.sv; do
      [[ $excluded == *" $file "* ]] || files+=("$file")
    done
  fi
  # Ids of rows that left are never given again
  id=$(awk -F'\t' '/^# Row [0-9]+ left/ { split($0, word, " "); $1 = word[3] }
    $1 ~ /^[0-9]+$/ && $1 + 0 > max { max = $1 + 0 } END { print max + 0 }' "$table")

  for kind in control other; do
    want=${share[$kind]}
    while IFS=$'\t' read -r file line && [ "$want" -gt 0 ]; do
      raw=$(sed -n "${line}p" "$file")
      code=$(sed -e 's|//.*||' -e 's/[[:space:]]*$//' <<<"$raw")
      if rows | OLD=$(sed 's/^[[:space:]]*//' <<<"$code") awk -F'\t' -v file="$file" \
        '$3 == file && $7 == ENVIRON["OLD"] { found = 1 } END { exit !found }'; then
        continue
      fi
      new=
      IFS=$'\t' read -r operator new < <(mutate "$code" $((id % ${#operators[@]})))
      [ -n "${new:-}" ] || continue
      id=$((id + 1))
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tno\n' "$id" "$(basename "$file" .sv)" "$file" "$line" "$kind" \
        "$operator" "$(sed 's/^[[:space:]]*//' <<<"$code")" "$(sed 's/^[[:space:]]*//' <<<"$new")" \
        "$(covering_test "$file")" >>"$table"
      want=$((want - 1))
    done < <(candidates "${files[@]}" | awk -F'\t' -v kind="$kind" '$1 == kind { print $2 "\t" $3 }' |
      shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed:$kind" -nosalt </dev/zero 2>/dev/null))
    [ "$want" -eq 0 ] || echo "only $((${share[$kind]} - want)) $kind rows could be drawn"
  done
}

# Outcome of one row. Only a failing test is a kill: a build error or a
# wall-clock time-out is not, while the testbench's cycle watchdog is.
run() {
  local build=$1 id=$2 file line old new test active number outcome verdict
  local result=$build/mutants/results/mutant_$id.result copy=$build/mutants/m$id
  mkdir -p "$(dirname "$result")"
  IFS=$'\t' read -r _ _ file line _ _ old new test active < <(rows | awk -F'\t' -v id="$id" '$1 == id')
  record() { echo "$1 mutant_$id ($file:$line, $test)${2:+: $2}" >"$result"; }

  if [[ $(head -n 1 "$build/test/results/$test.result" 2>/dev/null) != PASS* ]]; then
    record FAIL "$test has no passing result on the unchanged design"
    return
  fi

  # Copy of the tree with the row applied
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  for entry in *; do
    case $entry in
      rtl | build*) ;;
      *) ln -s "$PWD/$entry" "$copy/$entry" ;;
    esac
  done
  number=$(find_line "$file" "$line" "$old")
  if [ -z "$number" ]; then
    record FAIL "line is gone, prune the table"
    return
  fi
  NEW=$new awk -v line="$number" 'NR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" >"$copy/$file"
  if cmp -s "$file" "$copy/$file"; then
    record FAIL "the row changes nothing"
    return
  fi

  # The test's own rule, so its model options, seed and plusargs stay the same
  TIMEFORMAT="%0R %0U %0S mutant $id"
  { time TIME_LOG=/dev/null make --no-print-directory -C "$copy" B=build "build/test/results/$test.result" \
    >"$copy/make.log" 2>&1; } 2>>"${TIME_LOG:-/dev/null}"
  outcome=$(head -n 1 "$copy/build/test/results/$test.result" 2>/dev/null)
  case $outcome in
    PASS*) verdict=survived ;;
    *"model build failed"*) record FAIL "does not build, which is no kill"; return ;;
    *time-out*) record FAIL "wall-clock time-out, which is no kill"; return ;;
    FAIL*) verdict=killed ;;
    *) record FAIL "no result from $test (see $copy/make.log)"; return ;;
  esac

  case $active:$verdict in
    yes:killed)
      record PASS
      rm -rf "$copy"/build/test/*/obj
      ;;
    known:survived) record KNOWN "survives, listed as a known survivor" ;;
    known:killed) record FAIL "listed as a survivor but killed by $test, update the table" ;;
    *:killed) record FAIL "killed by $test but marked $active, update the table" ;;
    *) record FAIL "survives $test" ;;
  esac
}

usage() {
  sed -n '3,6s/^# *//p' "$0" >&2
  exit 1
}

case ${1:-} in
  draw) [ $# -ge 4 ] || usage; draw "${@:2}" ;;
  prune) prune ;;
  check) check ;;
  run) [ $# -eq 3 ] || usage; run "$2" "$3" ;;
  *) usage ;;
esac
