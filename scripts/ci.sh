#!/usr/bin/env bash
# lint, elab, the test list, the proofs and the mutants of units whose own tests pass
set -u
build=${1:-build}
mkdir -p "$build"
log=$build/ci.log
# A case that hangs past 40 minutes fails rather than holding up the whole run
export KUL_CASE_TIMEOUT=${KUL_CASE_TIMEOUT:-2400}
: > "$log"
scripts/lint.sh "$build/lint" 2>&1 | tee -a "$log"
scripts/elab.sh "$build/elab" 2>&1 | tee -a "$log"
scripts/run_tests.sh "$build" dv/tests/tests.list 2>&1 | tee -a "$log"
scripts/formal.sh "$build/formal" 2>&1 | tee -a "$log"
scripts/mutants.sh run "$build/mutants" 2>&1 | tee -a "$log"
passed=$(grep -c '^TEST .* PASS' "$log")
failed=$(grep -c '^TEST .* FAIL' "$log")
known=$(grep -c '^KNOWN .* FAIL' "$log")
echo "known issues failing (not counted): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
