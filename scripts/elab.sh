#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
# The search array unrolls 8,192 absolute differences, past the default unroll limit
set -u
out=${1:-build/elab}
mkdir -p "$out"
status=0
split=$(cd "$(dirname "$0")" && pwd)/elab_split.v

expand() {
  local line
  while read -r line; do
    case $line in
      -f\ *) expand "${line#-f }" ;;
      ?*) echo "$line" ;;
    esac
  done < "$1"
}

# check spends time on every edge of a cell in proportion to the cell's port widths, which
# is quadratic on the wide read and write muxes of register arrays. We cut those cells
# into narrower ones that keep every bit's connections. The read muxes become $pmux
# cells, which check models coarsely when wide, so a loop reported through one may be
# false, but none is missed.
narrow="bmuxmap -pmux
    demuxmap
    techmap -max_iter 1 -map $split t:\$mux t:\$bwmux %u r:WIDTH>=1024 %i"

# elab_build NAME LIST TOP [READ OPTIONS] [COMMANDS AFTER PROC]
elab_build() {
  local name=$1 list=$2 top=$3 options=${4:-} extra=${5:-} log=$out/$1.log files rc latches problems
  files=$(expand "$list" | awk '!seen[$0]++' | tr '\n' ' ')
  rm -f "$out/$name.latches.txt" "$out/$name.check.txt"
  TMPDIR=/tmp timeout 3000 yosys -q -l "$log" -p "
    read_slang -D SYNTHESIS --unroll-limit=65536 $options --top $top $files
    hierarchy -check -top $top
    proc -noopt
    flatten
    $extra
    tee -o $out/$name.latches.txt select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    $narrow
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

# The 32 search lanes are one module without parameters. It is checked once on its own and
# kept as a black box in the frame encoder. A loop cannot pass through a black box
# unnoticed only while no path runs from the lane's inputs to its outputs through
# combinational cells alone, so the lane's check asserts that, and that the same cone
# reaches the outputs once it may pass through flops.
elab_build ime_lane rtl/kul_enc.f kul_ime_lane "" "select -assert-min 1 i:* %co* o:* %i
    select -assert-none i:* %coe* o:* %i"
elab_build enc rtl/kul_enc.f kul_enc_top "--blackboxed-module kul_ime_lane"
elab_build intra rtl/kul_enc_intra.f kul_enc_intra_top
exit $status
