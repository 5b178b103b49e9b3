#!/usr/bin/env bash
# Planted one-line RTL faults. These are deliberate test bugs, applied to copies only.
#   scripts/mutants.sh draw SEED COUNT [LIST]
#                                        append COUNT rows (half control, half data) to the table,
#                                        with LIST only from the files it names, one row a file
#   scripts/mutants.sh run OUTDIR        run every row of a unit listed in dv/mutants/units.txt
#   scripts/mutants.sh one OUTDIR ID     run one row
set -u
table=dv/mutants/table.tsv
units=dv/mutants/units.txt

# Fixed operator list, first match on the drawn line wins
operators=(
  ' == => != '
  ' != => == '
  ' && => || '
  ' || => && '
  ' < => <= '
  ' > => >= '
  ' + => - '
  ' - => + '
  "1'b1=>1'b0"
  "1'b0=>1'b1"
  "'0;=>'1;"
  '(!=>('
)

candidates() {
  local unit
  for unit in $(awk '{print $1}' dv/mutants/unit_files.txt); do
    for file in $(awk -v u="$unit" '$1 == u {print $2}' dv/mutants/unit_files.txt); do
      awk -v f="$file" -v u="$unit" '
        /ifndef SYNTHESIS/ { skip = 1 }
        /endif/ && skip { skip = 0; next }
        skip || /^[[:space:]]*\/\// || /^[[:space:]]*(logic|input|output|localparam|parameter|typedef|import)/ { next }
        { print u "\t" f "\t" NR }
      ' "$file"
    done
  done
}

apply_operator() {
  local text=$1 op
  for op in "${operators[@]}"; do
    local old=${op%%=>*} new=${op#*=>}
    if [[ "$text" == *"$old"* ]]; then
      printf '%s' "${text/"$old"/"$new"}"
      return 0
    fi
  done
  return 1
}

draw() {
  local seed=$1 count=$2 list=${3:-} want_control=$(( $2 / 2 )) want_data got_control=0 got_data=0
  want_data=$(( count - want_control ))
  [ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
  local next=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//") + 1 ))
  local drawn
  drawn=$(mktemp)

  # The full draw keeps its original candidate order, repeats included, so that its seed
  # still gives the rows it gave. A listed draw takes each candidate line once.
  if [ -n "$list" ]; then
    local file
    for file in $(grep -v '^#' "$list"); do
      grep -qP "\t\Q$file\E(\t|\$)" dv/mutants/unit_files.txt && continue
      echo "mutants: $file is not in dv/mutants/unit_files.txt" >&2
      rm -f "$drawn"
      return 1
    done
    candidates | awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$2] && !seen[$0]++' \
      <(grep -v '^#' "$list") - | shuf --random-source=<(yes "$seed") > "$drawn"
  else
    candidates | shuf --random-source=<(yes "$seed") > "$drawn"
  fi

  # A listed draw first keeps the control and data halves. A file left without a row
  # after that takes its first line of either class, because every file gets a row.
  local pass
  local -A has_row=()
  for pass in 1 2; do
    [ "$pass" = 2 ] && [ -z "$list" ] && break
    while IFS=$'\t' read -r unit file line; do
      [ $((got_control + got_data)) -ge "$count" ] && break
      grep -q "^M[0-9]*	$unit	$file	$line	" "$table" && continue
      [ -n "$list" ] && [ -n "${has_row[$file]:-}" ] && continue
      local text new class
      text=$(sed -n "${line}p" "$file")
      new=$(apply_operator "$text") || continue
      if grep -qiE 'valid|ready|state|count|ptr|last|busy|done|start|enable|stall|full|empty|lock|issue|commit' <<< "$text"; then
        class=control
        [ "$pass" = 1 ] && [ $got_control -ge $want_control ] && continue
        got_control=$((got_control + 1))
      else
        class=data
        [ "$pass" = 1 ] && [ $got_data -ge $want_data ] && continue
        got_data=$((got_data + 1))
      fi
      # A file that no unit testbench compiles names its test in a third column
      local test
      test=$(awk -F'\t' -v f="$file" '$2 == f && $3 != "" {print $3; exit}' dv/mutants/unit_files.txt)
      [ -n "$test" ] || test="unit $unit"
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$class" \
        "$(sed 's/^[[:space:]]*//' <<< "$text")" "$(sed 's/^[[:space:]]*//' <<< "$new")" "$test" >> "$table"
      has_row[$file]=1
      next=$((next + 1))
    done < "$drawn"
  done
  rm -f "$drawn"
}

# One row: apply the fault to a copy and run the row's test there
run_one() {
  local out=$1 id=$2 unit=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy=$out/$id result=$out/$id.result
  rm -rf "$copy" && mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  # The cache matches a copy's objects to the tree's own only by paths relative to the
  # base folder, so the copy is its own base and builds in build/ as the tree does
  export CCACHE_BASEDIR=$copy CCACHE_STATSLOG=$out/$id.ccache
  rm -f "$CCACHE_STATSLOG"
  # The drawn line is found by its text when earlier edits moved it
  local at
  at=$(python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
hits = [i for i, text in enumerate(lines) if text.strip() == old]
if line - 1 in hits:
    at = line - 1
elif len(hits) == 1:
    at = hits[0]
else:
    print(0)
    sys.exit(0)
lines[at] = lines[at].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
print(at + 1)
PY
)
  # A unit row stops its testbench at the first mismatch, and the testbenches without
  # +stop_on_fail at the end of the first failing test, where the closed pipe ends the run
  # on its next line of output. A case row builds the top-level testbench in the copy with
  # the job count of the tested build, because Verilator groups its C++ files by that
  # count. A build error or a stop by the wall clock is no kill.
  local status=1 cut=0 unit_test=${test#unit }
  if [ "$at" != 0 ]; then
    case $test in
      unit\ *)
        (cd "$copy" && timeout 1800 stdbuf -oL \
          make unit U="$unit_test" BUILD=build NPROC=1 ARGS=+stop_on_fail 2>&1) |
          sed -u '/^TEST .* FAIL/q' > "$out/$id.log"
        status=${PIPESTATUS[0]}
        [ "$status" = 124 ] && cut=1
        [ -x "$copy/build/unit/$unit_test/Vtb_$unit_test" ] || cut=1
        ;;
      case\ *)
        (cd "$copy" && NPROC=${KUL_JOBS:-1} KUL_CASE_TIMEOUT=1800 \
          scripts/run_case.sh "dv/tests/cases/${test#case }.case" build) > "$out/$id.log" 2>&1
        status=$?
        grep -q 'status 124\|testbench not built\|model not built\|model failed' "$out/$id.log" && cut=1
        ;;
      *)
        echo "no test kind in '$test'" > "$out/$id.log"
        cut=1
        ;;
    esac
  fi
  if [ "$at" = 0 ]; then
    echo "TEST mutant_$id FAIL (line $file:$line not found)" > "$result"
  elif [ "$cut" = 0 ] && { [ "$status" != 0 ] || grep -q '^TEST .* FAIL' "$out/$id.log"; } &&
    grep -q '^TEST .* FAIL\|Assertion failed\|watchdog' "$out/$id.log"; then
    echo "TEST mutant_$id PASS (killed by ${test#* })" > "$result"
  elif [ "$status" = 0 ] && [ "$cut" = 0 ]; then
    # A survivor proved equivalent or waived is reported with its proof or reason and
    # counts as neither pass nor fail
    local reason proof
    proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/equivalent.tsv 2>/dev/null)
    reason=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/waivers.tsv 2>/dev/null)
    if [ -n "$proof" ]; then
      echo "NOTE mutant_$id survived at $file:$at, proved equivalent by $proof" > "$result"
    elif [ -n "$reason" ]; then
      echo "NOTE mutant_$id survived at $file:$at, waived: $reason" > "$result"
    else
      echo "TEST mutant_$id FAIL (survived: $file:$at)" > "$result"
    fi
  else
    echo "TEST mutant_$id FAIL (no kill: it did not build or the test did not finish)" > "$result"
  fi

  # Compiler cache hits of the copy
  if [ -f "$CCACHE_STATSLOG" ]; then
    local compiles hits
    compiles=$(grep -c '^# ' "$CCACHE_STATSLOG")
    hits=$(grep -cx 'direct_cache_hit\|preprocessed_cache_hit' "$CCACHE_STATSLOG")
    echo "NOTE mutant_$id took $hits of its $compiles compiles from the cache" >> "$result"
  fi
  rm -rf "$copy"
}
export -f run_one

run() {
  local out=$1
  out=$(realpath -m "$out")
  rm -rf "$out" && mkdir -p "$out"
  tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line class old new test; do
    grep -qx "$unit" "$units" 2>/dev/null || continue
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$out" "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 8 -P "$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))" bash -c 'run_one "$@"' run_one
  local status=0 id
  for id in $(tail -n +2 "$table" | cut -f1); do
    [ -f "$out/$id.result" ] || continue
    cat "$out/$id.result"
    grep -q FAIL "$out/$id.result" && status=1
  done
  return $status
}

one() {
  local out id=$2 row
  out=$(realpath -m "$1")
  mkdir -p "$out"
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "TEST mutant_$id FAIL (no such row)"
    return 1
  fi
  IFS=$'\t' read -r id unit file line class old new test <<< "$row"
  run_one "$out" "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  cat "$out/$id.result"
  ! grep -q FAIL "$out/$id.result"
}

# Mutant copies share the compiler cache of the tree they are copied from
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m build/ccache)}

case ${1:-} in
  draw) draw "$2" "$3" "${4:-}" ;;
  run) run "${2:-build/mutants}" ;;
  one) one "${2:-build/mutants}" "$3" ;;
  *) echo "usage: $0 draw SEED COUNT [LIST] | run OUTDIR | one OUTDIR ID" >&2; exit 2 ;;
esac
