#!/usr/bin/env bash
# Every line of a test list, nproc at a time: run_tests.sh BUILD LIST
set -u
if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD LIST" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "$1")
make_build=$(realpath -m --relative-to="$root" "$build")
list=$(realpath "$2")
jobs=$(nproc)
out=$build/tests
rm -rf "$out"
mkdir -p "$out"
cd "$root"

# Entries as "known kind argument"
entries=()
while read -r first second third; do
  [ -z "$first" ] && continue
  [[ $first == \#* ]] && continue
  if [ "$first" = known ]; then
    entries+=("1 $second $third")
  else
    entries+=("0 $first $second")
  fi
done < "$list"

# Shared tools are built once, before the cases run in parallel
if printf '%s\n' "${entries[@]}" | grep -q ' case '; then
  make model BUILD="$make_build" > "$out/model_build.log" 2>&1 || tail -20 "$out/model_build.log"
  if ! make top BUILD="$make_build" > "$out/top_build.log" 2>&1; then
    echo "top-level testbench did not build:"
    tail -20 "$out/top_build.log"
  fi
fi

run_entry() {
  local index=$1 kind=$2 argument=$3 status
  local result=$out/$index.out
  case $kind in
    unit)
      make --no-print-directory unit U="$argument" BUILD="$make_build" NPROC=2 > "$result.raw" 2>&1
      status=$?
      grep -E '^TEST ' "$result.raw" > "$result"
      if [ $status -ne 0 ] || ! grep -q '^TEST ' "$result"; then
        tail -20 "$result.raw" | grep -v '^TEST ' | sed 's/^/  /' >> "$result"
        grep -q '^TEST .* FAIL' "$result" || echo "TEST unit_$argument FAIL" >> "$result"
      fi
      ;;
    case)
      KUL_NO_BUILD=1 scripts/run_case.sh "$argument" "$build" > "$result" 2>&1
      status=$?
      if ! grep -q '^TEST ' "$result"; then
        echo "TEST $(basename "$argument" .case) FAIL" >> "$result"
      fi
      ;;
    model)
      make --no-print-directory model BUILD="$make_build" > "$result.raw" 2>&1 &&
        dv/model/selfcheck.sh "$make_build" >> "$result.raw" 2>&1
      grep -E '^TEST ' "$result.raw" > "$result"
      grep -q '^TEST ' "$result" || echo "TEST model_$argument FAIL" >> "$result"
      ;;
    *)
      echo "TEST list_entry_$index FAIL" > "$result"
      ;;
  esac
}
export -f run_entry
export out build make_build

for index in "${!entries[@]}"; do
  read -r known kind argument <<< "${entries[$index]}"
  echo "$index $kind $argument"
done | xargs -P "$jobs" -L 1 bash -c 'run_entry "$0" "$1" "$2"'

# Results in list order; failures of known issues are reported apart
passed=0
failed=0
known_lines=()
for index in "${!entries[@]}"; do
  read -r known kind argument <<< "${entries[$index]}"
  result=$out/$index.out
  if [ "$known" = 1 ]; then
    sed -e 's/^TEST \(.*\) FAIL/KNOWN \1 FAIL/' "$result"
    while read -r line; do
      known_lines+=("$line")
    done < <(grep '^TEST .* FAIL' "$result" | sed 's/^TEST \(.*\) FAIL.*/KNOWN \1 FAIL/')
  else
    cat "$result"
    failed=$((failed + $(grep -c '^TEST .* FAIL' "$result")))
  fi
  passed=$((passed + $(grep -c '^TEST .* PASS' "$result")))
done

if [ ${#known_lines[@]} -gt 0 ]; then
  echo "known issues failing: ${#known_lines[@]} (${known_lines[*]})"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
