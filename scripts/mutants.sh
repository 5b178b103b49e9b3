#!/usr/bin/env bash
# Planted one-line RTL faults. These are deliberate test bugs, applied to copies only.
#   scripts/mutants.sh draw SEED COUNT   append COUNT rows (half control, half data) to the table
#   scripts/mutants.sh run OUTDIR        run every row of a unit listed in dv/mutants/units.txt
set -u
table=dv/mutants/table.tsv
units=dv/mutants/units.txt

# Fixed operator list, first match on the drawn line wins
operators=(
  ' == | != '
  ' != | == '
  ' && | || '
  ' || | && '
  ' < | <= '
  ' > | >= '
  ' + | - '
  ' - | + '
  "1'b1|1'b0"
  "1'b0|1'b1"
  "'0;|'1;"
  '(!|('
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
    local old=${op%%|*} new=${op#*|}
    if [[ "$text" == *"$old"* ]]; then
      printf '%s' "${text/"$old"/"$new"}"
      return 0
    fi
  done
  return 1
}

draw() {
  local seed=$1 count=$2 want_control=$(( $2 / 2 )) want_data got_control=0 got_data=0
  want_data=$(( count - want_control ))
  [ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
  local next=$(( $(tail -n +2 "$table" | wc -l) + 1 ))
  while IFS=$'\t' read -r unit file line; do
    grep -q "^[0-9]*	$unit	$file	$line	" "$table" && continue
    local text new class
    text=$(sed -n "${line}p" "$file")
    new=$(apply_operator "$text") || continue
    if grep -qiE 'valid|ready|state|count|ptr|last|busy|done|start|enable|stall|full|empty|lock|issue|commit' <<< "$text"; then
      class=control
      [ $got_control -ge $want_control ] && continue
      got_control=$((got_control + 1))
    else
      class=data
      [ $got_data -ge $want_data ] && continue
      got_data=$((got_data + 1))
    fi
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\tunit %s\n' "$next" "$unit" "$file" "$line" "$class" \
      "$(sed 's/^[[:space:]]*//' <<< "$text")" "$(sed 's/^[[:space:]]*//' <<< "$new")" "$unit" >> "$table"
    next=$((next + 1))
    [ $((got_control + got_data)) -ge "$count" ] && break
  done < <(candidates | shuf --random-source=<(yes "$seed"))
}

run() {
  local out=$1 status=0
  mkdir -p "$out"
  while IFS=$'\t' read -r id unit file line class old new test; do
    [ "$id" = id ] && continue
    grep -qx "$unit" "$units" 2>/dev/null || continue
    local copy=$out/$id
    rm -rf "$copy" && mkdir -p "$copy"
    git ls-files -z | xargs -0 cp --parents -t "$copy"
    local current
    current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
    if [ "$current" != "$old" ]; then
      echo "TEST mutant_$id FAIL (line $file:$line no longer matches)"
      status=1
      continue
    fi
    python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
PY
    if (cd "$copy" && timeout 1200 make unit U="${test#unit }" BUILD=build > ../$id.log 2>&1); then
      echo "TEST mutant_$id FAIL (survived: $file:$line)"
      status=1
    elif grep -q 'TEST .* FAIL\|Assertion failed\|watchdog\|%Error: .*Assertion' "$out/$id.log"; then
      echo "TEST mutant_$id PASS (killed)"
    else
      echo "TEST mutant_$id FAIL (no kill: the mutant did not build or the test did not run)"
      status=1
    fi
    rm -rf "$copy"
  done < "$table"
  return $status
}

case ${1:-} in
  draw) draw "$2" "$3" ;;
  run) run "${2:-build/mutants}" ;;
  *) echo "usage: $0 draw SEED COUNT | run OUTDIR" >&2; exit 2 ;;
esac
