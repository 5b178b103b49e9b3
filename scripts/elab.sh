#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
# The search array unrolls 8,192 absolute differences, past the default unroll limit
set -u
out=${1:-build/elab}
mkdir -p "$out"
log=$out/enc.log
files=$(grep -v '^-f' rtl/kul_enc.f; for f in $(sed -n 's/^-f //p' rtl/kul_enc.f); do grep -v '^-f' "$f"; for g in $(sed -n 's/^-f //p' "$f"); do cat "$g"; done; done)
TMPDIR=/tmp timeout 3000 yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS --unroll-limit=65536 --top kul_enc_top $(echo $files | tr '\n' ' ')
  hierarchy -check -top kul_enc_top
  proc
  flatten
  opt_clean
  tee -o $out/latches.txt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  tee -o $out/check.txt check
" > /dev/null 2>&1
rc=$?
latches=$(grep -o '[0-9]\+ objects' "$out/latches.txt" 2>/dev/null | grep -o '[0-9]\+')
problems=$(grep -o 'Found and reported [0-9]\+ problems' "$out/check.txt" 2>/dev/null | grep -o '[0-9]\+')
if [ $rc -eq 0 ] && [ "$latches" = "0" ] && [ "$problems" = "0" ]; then
  echo "TEST elab_enc PASS"
  exit 0
fi
echo "yosys exit $rc, latches '${latches:-unparsed}', check problems '${problems:-unparsed}'"
grep -i -E 'warning|error|loop|driver' "$out/check.txt" "$log" 2>/dev/null | head -40
echo "TEST elab_enc FAIL"
exit 1
