#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
# The search array unrolls 8,192 absolute differences, past the default unroll limit
set -u
out=${1:-build/elab}
mkdir -p "$out"
status=0

expand() {
  local line
  while read -r line; do
    case $line in
      -f\ *) expand "${line#-f }" ;;
      ?*) echo "$line" ;;
    esac
  done < "$1"
}

elab_build() {
  local name=$1 list=$2 top=$3 log=$out/$1.log files rc latches problems
  files=$(expand "$list" | awk '!seen[$0]++' | tr '\n' ' ')
  TMPDIR=/tmp timeout 3000 yosys -q -l "$log" -p "
    read_slang -D SYNTHESIS --unroll-limit=65536 --top $top $files
    hierarchy -check -top $top
    proc
    flatten
    opt_clean
    tee -o $out/$name.latches.txt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    tee -o $out/$name.check.txt check
  " > /dev/null 2>&1
  rc=$?
  latches=$(grep -o '[0-9]\+ objects' "$out/$name.latches.txt" 2>/dev/null | grep -o '[0-9]\+')
  problems=$(grep -o 'Found and reported [0-9]\+ problems' "$out/$name.check.txt" 2>/dev/null |
    grep -o '[0-9]\+')
  if [ $rc -eq 0 ] && [ "$latches" = "0" ] && [ "$problems" = "0" ]; then
    echo "TEST elab_$name PASS"
    return
  fi
  echo "yosys exit $rc, latches '${latches:-unparsed}', check problems '${problems:-unparsed}'"
  grep -i -E 'warning|error|loop|driver' "$out/$name.check.txt" "$log" 2>/dev/null | head -40
  echo "TEST elab_$name FAIL"
  status=1
}

elab_build enc rtl/kul_enc.f kul_enc_top
elab_build intra rtl/kul_enc_intra.f kul_enc_intra_top
exit $status
