#!/usr/bin/env bash
# CI: lint, elab, the test list, the proofs, the mutants and coverage in one job pool; the
# release regression adds the long cases and the netlist checks
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=$(realpath -m "${1:-build}")
mode=${2:-ci}
mkdir -p "$build"
export CCACHE_DIR=$build/ccache
# A case that hangs past 40 minutes fails rather than holding up the whole run, and a case
# of the known-issues list is cut at 15 minutes. The regression gives its known 720p case
# the full time.
export KUL_CASE_TIMEOUT=${KUL_CASE_TIMEOUT:-2400}
export KUL_KNOWN_TIMEOUT=${KUL_KNOWN_TIMEOUT:-900}
# The testbenches are built with the coverage counters, and the coverage entry merges the
# data of every counted entry that passed
export KUL_COVERAGE=1
[ "$mode" = regress ] && KUL_KNOWN_TIMEOUT=$KUL_CASE_TIMEOUT
[ "$mode" = regress ] && export KUL_KNOWN_PROOF_TIMEOUT=1200

# The release regression also runs the long cases marked "regress" in the test list
regress=""
[ "$mode" = regress ] && regress='(regress )?'
cases() {
  grep -E "^$regress(known )?(case|stages|xinit|xinit_small) " dv/tests/tests.list |
    sed 's/^regress //'
}
models() {
  grep -E "^$regress(known )?model " dv/tests/tests.list | sed 's/^regress //'
}

# Longest jobs first, so that the pool finishes together. The unit testbenches go ahead
# of the cases, which wait for the top-level build and would hold a job slot idle on a
# small machine. A unit's mutants run after its own testbench has passed.
list=$build/$mode.list
{
  echo "top"
  echo "elab"
  # The netlist checks synthesize both builds, so they start early in a release run
  [ "$mode" = regress ] && echo "gate"
  grep -E '^(known )?unit ' dv/tests/tests.list
  cases | grep -E 'p720|1080|rc_|_1mbps'
  scripts/formal.sh --list | sed -E 's/^(known )?/\1formal /'
  cases | grep -v -E 'p720|1080|rc_|_1mbps'
  models
  echo "lint"
  # Mutants of the slowest testbenches go first, so that the pool does not end on a long one
  tail -n +2 dv/mutants/table.tsv | while IFS=$'\t' read -r id unit rest; do
    case $unit in
      kul_rec) rank=0 ;;
      kul_ime | kul_dbf) rank=1 ;;
      kul_ec | kul_fme) rank=2 ;;
      *) rank=3 ;;
    esac
    # A survivor of the known-issues list runs and is reported, and is not counted
    known=""
    grep -q "^$id\b" dv/mutants/known.txt 2>/dev/null && known="known "
    grep -qx "$unit" dv/mutants/units.txt && echo "$rank ${known}mutant $id"
  done | sort -s -n -k1,1 | cut -d' ' -f2-
  echo "coverage"
} > "$list"

# KUL_LIST_ONLY=1 stops here, so that scripts/ci_estimate.py can time a list before it runs
[ -n "${KUL_LIST_ONLY:-}" ] && exit 0

scripts/run_tests.sh "$build" "$list" 2>&1 | tee "$build/$mode.log"
status=${PIPESTATUS[0]}
exit "$status"
