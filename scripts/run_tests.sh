#!/usr/bin/env bash
# Every line of a test list, nproc at a time, started in list order: run_tests.sh BUILD LIST
set -u
if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD LIST" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "$1")
make_build=$(realpath -m --relative-to="$root" "$build")
list=$(realpath "$2")
jobs=${KUL_JOBS:-$(nproc)}
# With KUL_COVERAGE=1 the unit testbenches and the intra-only testbench are built with the
# coverage counters, and every entry that passes leaves its data file for the coverage
# entry. The frame encoder's testbench is built twice: its cases run on the plain build,
# because the counters make them three to four times slower, except the cases named in
# dv/cover/cases.txt, which run on the counted build in top_cov.
coverage=${KUL_COVERAGE:-0}
cover_cases=$root/dv/cover/cases.txt
# Named initial-value seeds of the "xinit" entries
init_seeds=${KUL_INIT_SEEDS:-init_a init_b init_c}
out=$build/tests
rm -rf "$out"
mkdir -p "$out/coverage"
cd "$root"

# Entries as "known kind argument". Lines marked "regress" run only when KUL_REGRESS=1.
entries=()
while read -r first second third rest; do
  [ -z "$first" ] && continue
  [[ $first == \#* ]] && continue
  if [ "$first" = regress ]; then
    [ -n "${KUL_REGRESS:-}" ] || continue
    first=$second
    second=$third
    third=$rest
  fi
  if [ "$first" = known ]; then
    entries+=("1 $second ${third:--}")
  else
    entries+=("0 $first ${second:--}")
  fi
done < "$list"

# The model and the top-level testbench are shared by every case. Without a "top" entry
# they are built here, before the pool starts.
if printf '%s\n' "${entries[@]}" | grep -qE ' (case|stages|xinit|xinit_small) ' &&
    ! printf '%s\n' "${entries[@]}" | grep -q ' top '; then
  make model BUILD="$make_build" > "$out/model_build.log" 2>&1 || tail -20 "$out/model_build.log"
  make top BUILD="$make_build" NPROC="$jobs" > "$out/top_build.log" 2>&1 ||
    tail -20 "$out/top_build.log"
  if [ "$coverage" = 1 ]; then
    make top BUILD="$make_build" NPROC="$jobs" COVERAGE=1 TOP_DIR="$build/top_cov" \
      > "$out/top_cov_build.log" 2>&1 || tail -20 "$out/top_cov_build.log"
  fi
  make top_intra BUILD="$make_build" NPROC="$jobs" COVERAGE="$coverage" > "$out/top_intra_build.log" 2>&1 ||
    tail -20 "$out/top_intra_build.log"
  touch "$out/top.done"
fi

# Coverage of a passing entry only, so that a failing run does not count as reached. A
# passing entry without its data file leaves an empty one, which the report rejects.
keep_coverage() {
  if [ "$coverage" = 1 ]; then
    if [ -f "$1" ]; then
      cp "$1" "$out/coverage/$2.dat"
    else
      : > "$out/coverage/$2.dat"
    fi
  fi
}

# Each build of the top entry keeps its own time, which scripts/ci_estimate.py reads. The
# suffix keeps these files out of the entry total.
build_timed() {
  local name=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f '%e %U %S' -o "$out/${name}_build.seconds" "$@"
  else
    "$@"
  fi
}

wait_for_top() {
  while [ ! -f "$out/top.done" ]; do
    sleep 5
  done
}

run_entry() {
  local index=$1 known=$2 kind=$3 argument=$4 status
  local result=$out/$index.out
  case $kind in
    top)
      # Both builds at once, because the cases wait for both
      {
        make --no-print-directory model BUILD="$make_build" > "$out/model_build.log" 2>&1 &&
          build_timed top make --no-print-directory top BUILD="$make_build" NPROC="$jobs" \
            > "$out/top_build.log" 2>&1
      } &
      if [ "$coverage" = 1 ]; then
        build_timed top_cov make --no-print-directory top BUILD="$make_build" NPROC="$jobs" \
          COVERAGE=1 TOP_DIR="$build/top_cov" > "$out/top_cov_build.log" 2>&1 &
      fi
      build_timed top_intra make --no-print-directory top_intra BUILD="$make_build" NPROC="$jobs" \
        COVERAGE="$coverage" > "$out/top_intra_build.log" 2>&1
      wait
      touch "$out/top.done"
      if [ -x "$build/top/Vtb_enc_top" ] && [ -x "$build/top_intra/Vtb_enc_intra_top" ] &&
          [ -x "$build/model/kul_model" ] &&
          { [ "$coverage" != 1 ] || [ -x "$build/top_cov/Vtb_enc_top" ]; }; then
        echo "TEST build_top PASS" > "$result"
      else
        tail -20 "$out/top_build.log" "$out/top_cov_build.log" "$out/model_build.log" 2>/dev/null |
          sed 's/^/  /' > "$result"
        echo "TEST build_top FAIL" >> "$result"
      fi
      ;;
    unit)
      timeout 3600 make --no-print-directory unit U="$argument" BUILD="$make_build" NPROC=1 \
        COVERAGE="$coverage" > "$result.raw" 2>&1
      status=$?
      grep -E '^TEST ' "$result.raw" > "$result"
      if [ $status -ne 0 ] || ! grep -q '^TEST ' "$result"; then
        tail -20 "$result.raw" | grep -v '^TEST ' | sed 's/^/  /' >> "$result"
        grep -q '^TEST .* FAIL' "$result" || echo "TEST unit_$argument FAIL" >> "$result"
      fi
      if grep -q '^TEST .* FAIL' "$result"; then
        echo FAIL > "$out/unit_$argument.status"
      else
        echo PASS > "$out/unit_$argument.status"
        keep_coverage "$build/unit/$argument/coverage.dat" "unit_$argument"
      fi
      ;;
    case | stages)
      # A known issue may hang until its watchdog, so it gets a shorter cap. A "stages"
      # entry runs the case again with the stage monitor, under its own name.
      local limit=${KUL_CASE_TIMEOUT:-3600} stages=${KUL_STAGES:-} name
      [ "$known" = 1 ] && limit=${KUL_KNOWN_TIMEOUT:-900}
      [ "$kind" = stages ] && stages=1
      name=$(basename "$argument" .case)
      [ -n "$stages" ] && name=${name}_stages
      # Which runs are counted: every intra-only case, and the listed frame encoder cases
      local counted=0 top_sim=$build/top/Vtb_enc_top
      if [ "$coverage" = 1 ]; then
        if grep -qE '^build[[:space:]]+intra' "$argument"; then
          counted=1
        elif grep -qx "$name" "$cover_cases"; then
          counted=1
          top_sim=$build/top_cov/Vtb_enc_top
        fi
      fi
      wait_for_top
      KUL_NO_BUILD=1 KUL_CASE_TIMEOUT=$limit KUL_STAGES=$stages KUL_TOP_SIM=$top_sim \
        scripts/run_case.sh "$argument" "$build" > "$result" 2>&1
      if ! grep -q '^TEST ' "$result"; then
        echo "TEST $name FAIL" >> "$result"
      fi
      if grep -q '^TEST .* FAIL' "$result"; then
        echo FAIL > "$out/case_$name.status"
      else
        echo PASS > "$out/case_$name.status"
        if [ "$counted" = 1 ]; then
          keep_coverage "$build/cases/$name/rtl/coverage.dat" "case_$name"
          # The first run of an abort on a restart writes its own data
          if [ -f "$build/cases/$name/rtl/probe_coverage.dat" ]; then
            keep_coverage "$build/cases/$name/rtl/probe_coverage.dat" "case_${name}_probe"
          fi
        fi
      fi
      ;;
    xinit | xinit_small)
      # The case once at each named initial-value seed, with the same stimulus seed. Every
      # run must pass as a case, and the runs must agree on the stream, the reconstruction
      # and the whole testbench log, which holds every record with its cycle. An
      # "xinit_small" entry builds the testbench at the reduced configuration first.
      local limit=${KUL_CASE_TIMEOUT:-3600} small="" name run file folder=top target=top
      [ "$known" = 1 ] && limit=${KUL_KNOWN_TIMEOUT:-900}
      name=$(basename "$argument" .case)
      grep -qE '^build[[:space:]]+intra' "$argument" && folder=top_intra && target=top_intra
      : > "$result"
      wait_for_top
      # The reduced configuration runs only short cases, so its C++ is not optimized
      if [ "$kind" = xinit_small ]; then
        small=1
        name=${name}_small
        folder=${folder}_small
        local dir_variable=TOP_DIR
        [ "$target" = top_intra ] && dir_variable=INTRA_DIR
        if ! make --no-print-directory "$target" BUILD="$make_build" NPROC=1 COVERAGE=0 \
            TB_OPT=-O0 TB_DEFINES=+define+KUL_SMALL_CFG "$dir_variable=$build/$folder" \
            > "$out/${folder}_build.log" 2>&1; then
          tail -20 "$out/${folder}_build.log" | sed 's/^/  /' >> "$result"
        fi
      fi
      for run in $init_seeds; do
        KUL_NO_BUILD=1 KUL_CASE_TIMEOUT=$limit KUL_SMALL=$small INIT_SEED=$run \
          scripts/run_case.sh "$argument" "$build" >> "$result" 2>&1
        grep -q "^TEST ${name}_$run " "$result" || echo "TEST ${name}_$run FAIL" >> "$result"
      done

      # Each run against the first, file by file
      local files="stream.264 tb.log" first="" differ=""
      [ "$target" = top ] && files="stream.264 recon.yuv tb.log"
      for run in $init_seeds; do
        if [ -z "$first" ]; then
          first=$run
          continue
        fi
        for file in $files; do
          if ! cmp "$build/cases/${name}_$first/rtl/$file" "$build/cases/${name}_$run/rtl/$file" \
              > "$out/$index.cmp" 2>&1; then
            differ="$differ $run:$file"
            if [ "$file" = tb.log ]; then
              diff "$build/cases/${name}_$first/rtl/$file" "$build/cases/${name}_$run/rtl/$file" |
                head -8 > "$out/$index.cmp"
            fi
            sed "s/^/  /" "$out/$index.cmp" >> "$result"
          fi
        done
      done
      if [ "$(wc -w <<< "$init_seeds")" -lt 2 ]; then
        echo "TEST xinit_$name FAIL (fewer than two initial-value seeds)" >> "$result"
      elif [ -n "$differ" ]; then
        echo "TEST xinit_$name FAIL (differs from $first in$differ)" >> "$result"
      else
        echo "TEST xinit_$name PASS" >> "$result"
      fi
      ;;
    coverage)
      scripts/coverage.py "$build/coverage" "$out"/coverage/*.dat > "$result" 2>&1
      grep -q '^TEST ' "$result" || echo "TEST coverage FAIL" >> "$result"
      ;;
    model)
      wait_for_top
      make --no-print-directory model BUILD="$make_build" > "$result.raw" 2>&1 &&
        dv/model/selfcheck.sh "$make_build" "$argument" >> "$result.raw" 2>&1
      grep -E '^TEST ' "$result.raw" > "$result"
      grep -q '^TEST ' "$result" || echo "TEST model_$argument FAIL" >> "$result"
      ;;
    gate)
      scripts/gate.sh "$build/gate" > "$result" 2>&1
      grep -q '^TEST ' "$result" || echo "TEST gate FAIL" >> "$result"
      ;;
    lint)
      scripts/lint.sh "$build/lint" > "$result.raw" 2>&1
      cp "$result.raw" "$result"
      grep -q '^TEST ' "$result" || echo "TEST lint FAIL" >> "$result"
      ;;
    elab)
      scripts/elab.sh "$build/elab" > "$result.raw" 2>&1
      cp "$result.raw" "$result"
      grep -q '^TEST ' "$result" || echo "TEST elab FAIL" >> "$result"
      ;;
    formal)
      scripts/formal.sh "$build/formal" "$argument" > "$result" 2>&1
      grep -q '^TEST ' "$result" || echo "TEST formal_$argument FAIL" >> "$result"
      ;;
    mutant)
      # A row runs once its own test (a unit testbench or a top-level case) has passed
      local test test_kind test_name entry
      test=$(awk -F'\t' -v id="$argument" '$1 == id {print $8}' dv/mutants/table.tsv)
      read -r test_kind test_name <<< "$test"
      entry="unit $test_name"
      [ "$test_kind" = case ] && entry="case dv/tests/cases/$test_name.case"
      if [ -z "$test_name" ] || ! grep -qE "^(known )?$entry\$" "$list"; then
        echo "TEST mutant_$argument FAIL (the list has no ${test:-test of this row})" > "$result"
        return
      fi
      while [ ! -f "$out/${test_kind}_$test_name.status" ]; do
        sleep 5
      done
      if [ "$(cat "$out/${test_kind}_$test_name.status")" = PASS ]; then
        # A copy is built with the flags of the tested build, so that the compiler cache
        # serves every object that the fault leaves unchanged
        env -u MAKEFLAGS -u MFLAGS COVERAGE="$coverage" KUL_JOBS="$jobs" \
          scripts/mutants.sh one "$build/mutants" "$argument" > "$result" 2>&1
        grep -q '^TEST \|^NOTE ' "$result" || echo "TEST mutant_$argument FAIL" >> "$result"
        # An equivalence stands only on a proof that this run makes and expects to pass
        local proof
        proof=$(sed -n 's/^NOTE .* proved equivalent by formal_\([a-z0-9_]*\)$/\1/p' "$result")
        if [ -n "$proof" ] &&
            { ! scripts/formal.sh --list | grep -qx "$proof" || ! grep -qx "formal $proof" "$list"; }; then
          echo "TEST mutant_$argument FAIL (its proof $proof is not an expected pass of this run)" >> "$result"
        fi
      else
        echo "NOTE mutant_$argument not run, because its test $test failed" > "$result"
      fi
      ;;
    *)
      echo "TEST list_entry_$index FAIL (unknown kind $kind)" > "$result"
      ;;
  esac
}
# Wall and CPU seconds of each entry, children included
run_timed() {
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f '%e %U %S' -o "$out/$1.time" bash -c 'run_entry "$@"' run_entry "$@"
  else
    run_entry "$@"
  fi
}
export -f run_entry run_timed build_timed wait_for_top keep_coverage
export out build make_build jobs list coverage cover_cases init_seeds

start=$(date +%s)
for index in "${!entries[@]}"; do
  read -r known kind argument <<< "${entries[$index]}"
  [ "$kind" = coverage ] && continue
  echo "$index $known $kind $argument"
done | xargs -P "$jobs" -L 1 bash -c 'run_timed "$0" "$1" "$2" "$3"'

# Coverage merges the data files of the other entries, so it runs after the pool
for index in "${!entries[@]}"; do
  read -r known kind argument <<< "${entries[$index]}"
  if [ "$kind" = coverage ]; then
    run_timed "$index" "$known" "$kind" "$argument"
  fi
done

# Results in list order; failures of known issues are reported apart
passed=0
failed=0
known_lines=()
for index in "${!entries[@]}"; do
  read -r known kind argument <<< "${entries[$index]}"
  result=$out/$index.out
  if [ ! -f "$result" ]; then
    echo "TEST list_entry_${index}_$kind FAIL (no result)" > "$result"
  fi
  if [ "$known" = 1 ]; then
    sed -e 's/^TEST \(.*\) FAIL/KNOWN \1 FAIL/' "$result"
    while read -r line; do
      known_lines+=("$line")
    done < <(grep '^TEST .* FAIL' "$result" | sed 's/^TEST \(.*\) FAIL.*/KNOWN \1 FAIL/')
  else
    cat "$result"
    failed=$((failed + $(grep -c '^TEST .* FAIL' "$result")))
    while read -r line; do
      known_lines+=("$line")
    done < <(grep '^KNOWN .* FAIL' "$result" | sed 's/^\(KNOWN [^ ]* FAIL\).*/\1/')
  fi
  passed=$((passed + $(grep -c '^TEST .* PASS' "$result")))
done

# Time table, most CPU first
echo "entry times (seconds): wall, CPU"
for index in "${!entries[@]}"; do
  read -r known kind argument <<< "${entries[$index]}"
  if [ -f "$out/$index.time" ]; then
    awk -v name="$kind $argument" 'END { printf "TIME %-40s %8.0f %8.0f\n", name, $1, $2 + $3 }' \
      "$out/$index.time"
  else
    echo "TIME $kind $argument no time recorded"
  fi
done | sort -k5,5nr
awk '{ cpu += $2 + $3 } END { printf "total CPU %.0f s, ", cpu }' "$out"/*.time 2>/dev/null
echo "wall $(($(date +%s) - start)) s on $jobs jobs"

if [ ${#known_lines[@]} -gt 0 ]; then
  echo "known issues failing (not counted): ${#known_lines[@]} (${known_lines[*]})"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
