#!/usr/bin/env bash
# CI: lint, elab, the test list, the proofs and the mutants in one job pool
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=$(realpath -m "${1:-build}")
mkdir -p "$build"
export CCACHE_DIR=$build/ccache
# A case that hangs past 40 minutes fails rather than holding up the whole run
export KUL_CASE_TIMEOUT=${KUL_CASE_TIMEOUT:-2400}

# Longest jobs first, so that the pool finishes together. A unit's mutants run after
# its own testbench has passed.
list=$build/ci.list
{
  echo "top"
  echo "elab"
  grep -E '^(known )?case ' dv/tests/tests.list | grep -E 'p720|rc_|_1mbps'
  grep -E '^(known )?unit ' dv/tests/tests.list
  scripts/formal.sh --list | sed 's/^/formal /'
  grep -E '^(known )?case ' dv/tests/tests.list | grep -v -E 'p720|rc_|_1mbps'
  grep -E '^(known )?model ' dv/tests/tests.list
  echo "lint"
  tail -n +2 dv/mutants/table.tsv | while IFS=$'\t' read -r id unit rest; do
    grep -qx "$unit" dv/mutants/units.txt && echo "mutant $id"
  done
} > "$list"

scripts/run_tests.sh "$build" "$list" 2>&1 | tee "$build/ci.log"
status=${PIPESTATUS[0]}
exit "$status"
