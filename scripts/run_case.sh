#!/usr/bin/env bash
# One top-level case against the reference model: run_case.sh CASE [BUILD]
set -u
if [ $# -lt 1 ]; then
  echo "usage: $0 CASE [BUILD]" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
case_file=$(realpath "$1")
build=$(realpath -m "${2:-$root/build}")
make_build=$(realpath -m --relative-to="$root" "$build")
seed=${SEED:-1}
name=$(basename "$case_file" .case)
# A run with the stage monitor keeps its own folder and result name
[ -n "${KUL_STAGES:-}" ] && name=${name}_stages
# KUL_SMALL=1 runs the testbench built at the reduced configuration, in a folder of its own.
# It runs only short cases, so its C++ is compiled without optimization.
small_args=()
if [ -n "${KUL_SMALL:-}" ]; then
  small_args=(TB_DEFINES=+define+KUL_SMALL_CFG TB_OPT=-O0)
  name=${name}_small
fi
# Initial values come from the stimulus seed, or from a named seed of their own
# (INIT_SEED=init_a) that leaves the stimulus as it is. The name is hashed to a nonzero
# seed, because Verilator takes seed 0 from the clock.
init_seed=$seed
if [ -n "${INIT_SEED:-}" ]; then
  init_seed=$(($(printf '%s' "$INIT_SEED" | cksum | cut -d' ' -f1) % 2147483646 + 1))
  name=${name}_$INIT_SEED
fi
dir=$build/cases/$name
rm -rf "$dir"
mkdir -p "$dir/model" "$dir/rtl"
log=$dir/run.log
: > "$log"
failed=0

problem() {
  echo "  $name: $1"
  echo "FAIL $1" >> "$log"
  failed=1
}

value() {
  sed -e 's/#.*//' "$case_file" | awk -v key="$1" '$1 == key { print $2; exit }'
}

# Decoder output of the received stream against a reconstruction at the coded size, cropped
# to the picture size: check_decoded RECON PICTURES WHAT
check_decoded() {
  local recon=$1 pictures=$2 what=$3 expected actual
  if ! ffmpeg -nostdin -v error -xerror -i "$dir/rtl/stream.264" -f rawvideo -pix_fmt yuv420p \
    -y "$dir/decoded.yuv" >> "$log" 2>&1; then
    problem "ffmpeg could not decode the stream"
  elif ! ffmpeg -nostdin -v error -f rawvideo -pix_fmt yuv420p \
    -s "$(((width + 15) / 16 * 16))x$(((height + 15) / 16 * 16))" -i "$recon" \
    -vf "crop=$width:$height:0:0" -f rawvideo -pix_fmt yuv420p \
    -y "$dir/recon_cropped.yuv" >> "$log" 2>&1; then
    problem "could not crop $what"
  else
    expected=$((width * height * 3 / 2 * pictures))
    actual=$(stat -c %s "$dir/decoded.yuv")
    if [ "$actual" -ne "$expected" ]; then
      problem "decoder gave $actual bytes, expected $expected"
    elif ! cmp "$dir/decoded.yuv" "$dir/recon_cropped.yuv" >> "$log" 2>&1; then
      problem "decoder output differs from $what"
    fi
  fi
}

# No macroblock of the model's trace may be forced from the picture that no_forced_from names
check_forced() {
  local quiet_from forced
  quiet_from=$(value no_forced_from)
  [ -n "$quiet_from" ] || return 0
  if [ ! -s "$dir/model/trace.txt" ]; then
    problem "no trace to check no_forced_from against"
    return
  fi
  forced=$(awk -v from="$quiet_from" '{ pic = substr($1, 5) + 0 }
    pic >= from && / forced=1( |$)/ && !seen[pic]++ { split($2, mb, "="); printf " %d (from %d)", pic, mb[2] }' \
    "$dir/model/trace.txt")
  if [ -n "$forced" ]; then
    problem "macroblocks forced from picture $quiet_from on, in pictures$forced"
  else
    echo "  $name: no macroblock forced from picture $quiet_from on"
  fi
}

# The intra-only build: AXI4-Stream in and out, every picture IDR with one slice a row, and no
# reconstruction output, so the decoder is checked against the model's reconstruction
run_intra_case() {
  local model=$build/model/kul_model
  local intra_dir=$build/top_intra
  if [ -n "${KUL_SMALL:-}" ]; then
    intra_dir=$build/top_intra_small
    small_args+=(INTRA_DIR="$intra_dir")
  fi
  local sim=$intra_dir/Vtb_enc_intra_top
  local checker=$build/tb/kul_stream_check
  mkdir -p "$build/tb" "$intra_dir"
  (
    flock 9
    if [ ! -x "$checker" ] || [ "$root/dv/tb/kul_stream_check.c" -nt "$checker" ]; then
      gcc -O2 -Wall -Wextra -std=gnu11 -o "$checker" "$root/dv/tb/kul_stream_check.c"
    fi
    [ -x "$model" ] || make -C "$root" model BUILD="$make_build"

    if [ -z "${KUL_NO_BUILD:-}" ]; then
      make -C "$root" top_intra BUILD="$make_build" "${small_args[@]}" || tail -40 "$intra_dir/build.log"
    fi
  ) 9> "$build/.build.lock" >> "$log" 2>&1
  if [ ! -x "$sim" ]; then
    problem "intra testbench not built (see $build/top_intra/build.log)"
    return
  fi

  local width height frames abort_picture untagged pictures input
  width=$(value width)
  height=$(value height)
  frames=$(value frames)
  abort_picture=$(value abort_picture)
  untagged=$(value untagged_picture)
  pictures=$frames
  [ -n "$abort_picture" ] && pictures=$((frames - 1))
  input=$dir/input.nv12
  if ! "$root/scripts/gen_content.sh" "$case_file" "$input" >> "$log" 2>&1; then
    problem "content generation failed"
  fi

  # A picture sent without tuser is discarded, so the model codes the input without it
  local model_case=$case_file model_input=$input
  if [ -n "$untagged" ]; then
    local picture_bytes=$((width * height * 3 / 2))
    pictures=$((frames - 1))
    model_case=$dir/model.case
    model_input=$dir/model_input.nv12
    sed -e "s/^frames .*/frames $pictures/" "$case_file" > "$model_case"
    { head -c $((untagged * picture_bytes)) "$input"
      tail -c +$(((untagged + 1) * picture_bytes + 1)) "$input"; } > "$model_input"
  fi

  local model_pid=""
  if [ -x "$model" ]; then
    timeout 3600 "$model" "$model_case" "$model_input" "$dir/model" --intra > "$dir/model/model.log" 2>&1 &
    model_pid=$!
  fi

  local status
  timeout "${KUL_CASE_TIMEOUT:-3600}" "$sim" +case="$case_file" +input="$input" \
    +outdir="$dir/rtl" +seed="$seed" +axis_seed="$seed" +verilator+seed+"$init_seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$dir/rtl/coverage.dat" > "$dir/rtl/sim.log" 2>&1
  status=$?
  grep -h '^LATENCY' "$dir/rtl/tb.log" 2>/dev/null | sed "s/^/  $name: /"
  if [ $status -ne 0 ] || ! grep -q '^TB PASS' "$dir/rtl/tb.log" 2>/dev/null; then
    problem "testbench failed (status $status, see $dir/rtl/tb.log)"
    grep -h -m 5 'ERROR' "$dir/rtl/tb.log" "$dir/rtl/sim.log" 2>/dev/null | sed "s/^/  $name: /"
  fi
  if [ -z "$model_pid" ]; then
    problem "reference model not built"
    return
  elif ! wait "$model_pid"; then
    problem "reference model failed (see $dir/model/model.log)"
    return
  fi

  # A picture whose first beats were taken before an abort is lost with them, so the model
  # codes the input again without it
  local lost
  lost=$(awk '/^LOST picture/ { print $3 + 0; exit }' "$dir/rtl/tb.log" 2>/dev/null)
  if [ -n "$lost" ]; then
    local picture_bytes=$((width * height * 3 / 2))
    pictures=$((pictures - 1))
    sed -e "s/^frames .*/frames $((frames - 1))/" "$case_file" > "$dir/model.case"
    { head -c $((lost * picture_bytes)) "$input"
      tail -c +$(((lost + 1) * picture_bytes + 1)) "$input"; } > "$dir/model_input.nv12"
    echo "  $name: picture $lost lost to the abort, the model codes the input without it"
    if ! timeout 3600 "$model" "$dir/model.case" "$dir/model_input.nv12" "$dir/model" --intra \
      > "$dir/model/model.log" 2>&1; then
      problem "reference model failed without the lost picture (see $dir/model/model.log)"
      return
    fi
  fi

  # The model's stream without the aborted picture, which the testbench keeps apart
  local cpb=$dir/model/cpb.txt expected=$dir/expected.264
  if [ -n "$abort_picture" ]; then
    local before skipped
    before=$(awk -v n="$abort_picture" '!/^#/ && $1 < n { s += $7 } END { print s + 0 }' "$cpb")
    skipped=$(awk -v n="$abort_picture" '!/^#/ && $1 == n { print $7 }' "$cpb")
    head -c "$before" "$dir/model/stream.264" > "$expected"
    tail -c +$((before + skipped + 1)) "$dir/model/stream.264" >> "$expected"
  else
    cp "$dir/model/stream.264" "$expected"
  fi
  if [ ! -s "$dir/rtl/stream.264" ]; then
    problem "no stream received"
  elif ! cmp "$dir/rtl/stream.264" "$expected" >> "$log" 2>&1; then
    problem "stream differs from the model ($(cmp "$dir/rtl/stream.264" "$expected" 2>&1 | head -1))"
  fi

  # Done records against the model's picture sizes and average QP, counted after the last reset
  local records
  awk '/^reset at cycle/ { n = 0 } $1 == "DONE" && $5 == 0 { line[n++] = $0 }
       END { for (i = 0; i < n; i++) print line[i] }' "$dir/rtl/tb.log" > "$dir/records.txt" 2>/dev/null
  records=$(wc -l < "$dir/records.txt")
  if [ "$records" -ne "$pictures" ]; then
    problem "$records pictures encoded, expected $pictures"
  fi
  awk 'NR == FNR { if ($1 !~ /^#/) { bytes[$1] = $7; qp[$1] = $5; underflow[$1] = $6 } next }
       $7 != bytes[$3] || $9 != qp[$3] || $13 != underflow[$3] {
         print "record of picture " $3 ": " $7 " bytes, average QP " $9 ", underflow " $13 \
           "; model " bytes[$3] ", " qp[$3] ", " underflow[$3]
       }' "$cpb" "$dir/records.txt" > "$dir/records.diff"
  if [ -s "$dir/records.diff" ]; then
    problem "done records differ from the model"
    head -3 "$dir/records.diff" | sed "s/^/  $name: /"
  fi

  # Decoder output against the model's reconstruction, cropped, without the aborted picture
  local coded_width=$(((width + 15) / 16 * 16)) coded_height=$(((height + 15) / 16 * 16))
  local recon=$dir/model/recon.yuv
  if [ -n "$abort_picture" ]; then
    local frame_bytes=$((coded_width * coded_height * 3 / 2))
    recon=$dir/model_recon.yuv
    head -c $((abort_picture * frame_bytes)) "$dir/model/recon.yuv" > "$recon"
    tail -c +$(((abort_picture + 1) * frame_bytes + 1)) "$dir/model/recon.yuv" >> "$recon"
  fi
  if [ -s "$dir/rtl/stream.264" ]; then
    check_decoded "$recon" "$pictures" "the model's reconstruction"
  fi

  check_forced

  # Framing, start code emulation, SPS and CPB, with every picture an IDR picture
  if [ ! -x "$checker" ]; then
    problem "stream checker not built"
  elif [ -s "$dir/rtl/stream.264" ]; then
    { cat "$case_file"; echo; echo "frames $pictures"; echo "intra_only 1"; } > "$dir/check.case"
    "$checker" "$dir/check.case" "$dir/rtl/stream.264" > "$dir/stream_check.log" 2>&1
    grep -E '^cpb:' "$dir/stream_check.log" | sed "s/^/  $name: /"
    if ! grep -q '^PASS stream check' "$dir/stream_check.log"; then
      problem "stream check failed"
      grep -m 5 '^FAIL' "$dir/stream_check.log" | sed "s/^/  $name: /"
    fi

    # Pictures whose CPB_UNDERFLOW is set against those the checker finds below zero. The
    # checker numbers the pictures received, so a case with a stop is left out.
    local flagged found
    flagged=$(awk '$13 == 1 { printf " %s", $3 }' "$dir/records.txt")
    found=$(sed -n 's/^cpb: underflow at picture \([0-9]*\),.*/ \1/p' "$dir/stream_check.log" | tr -d '\n')
    if [ -n "$abort_picture" ]; then
      :
    elif [ "$flagged" != "$found" ]; then
      problem "CPB_UNDERFLOW set for pictures (${flagged# }), the checker finds (${found# })"
    elif [ "$(value underflow_expected)" = 1 ] && [ -z "$found" ]; then
      problem "no picture underflows the CPB"
    fi
  fi
}

if [ "$(value build)" = intra ]; then
  run_intra_case
  if [ $failed -eq 0 ]; then
    echo "TEST $name PASS"
  else
    echo "TEST $name FAIL"
  fi
  exit $failed
fi

# Tools, built once and shared by parallel cases
model=$build/model/kul_model
top_dir=$build/top
if [ -n "${KUL_SMALL:-}" ]; then
  top_dir=$build/top_small
  small_args+=(TOP_DIR="$top_dir")
fi
sim=${KUL_TOP_SIM:-$top_dir/Vtb_enc_top}
checker=$build/tb/kul_stream_check
mkdir -p "$build/tb"
(
  flock 9
  if [ ! -x "$checker" ] || [ "$root/dv/tb/kul_stream_check.c" -nt "$checker" ]; then
    gcc -O2 -Wall -Wextra -std=gnu11 -o "$checker" "$root/dv/tb/kul_stream_check.c"
  fi
  [ -x "$model" ] || make -C "$root" model BUILD="$make_build"
  if [ -z "${KUL_NO_BUILD:-}" ]; then
    [ -x "$sim" ] || make -C "$root" top BUILD="$make_build" "${small_args[@]}"
  fi
) 9> "$build/.build.lock" >> "$log" 2>&1

# Without the testbench no check can run, so the case fails at once
if [ ! -x "$sim" ]; then
  problem "top-level testbench not built"
  echo "TEST $name FAIL"
  exit 1
fi

# Input and reference
width=$(value width)
height=$(value height)
frames=$(value frames)
input=$dir/input.nv12
if ! "$root/scripts/gen_content.sh" "$case_file" "$input" >> "$log" 2>&1; then
  problem "content generation failed"
fi

# The model runs beside the testbench, or before it when KUL_STAGES=1 asks for the
# stage scoreboard, which reads the model's stage traces at the start
trace=()
overlap=$(value overlap)
if [ -x "$model" ] && [ -z "$overlap" ]; then
  if [ -n "${KUL_STAGES:-}" ]; then
    timeout 3600 "$model" "$case_file" "$input" "$dir/model" --stages > "$dir/model/model.log" 2>&1 &
    model_pid=$!
    wait "$model_pid"
    trace=(+trace="$dir/model")
  else
    timeout 3600 "$model" "$case_file" "$input" "$dir/model" > "$dir/model/model.log" 2>&1 &
    model_pid=$!
  fi
fi

# An abort placed on a restart needs the restart's cycle, which a first run of the same
# case and seed finds
abort_cycle=()
if [ "$(value abort_on)" = restart ]; then
  timeout "${KUL_CASE_TIMEOUT:-3600}" "$sim" +case="$case_file" +input="$input" \
    +outdir="$dir/rtl" +seed="$seed" +verilator+seed+"$init_seed" +verilator+rand+reset+2 \
    +restart_probe +verilator+coverage+file+"$dir/rtl/probe_coverage.dat" > "$dir/rtl/probe.log" 2>&1
  restart_cycle=$(awk '/^PROBE restart_cycle/ { print $3; exit }' "$dir/rtl/tb.log" 2>/dev/null)
  if [ -z "$restart_cycle" ]; then
    problem "the first run found no restart to abort on (see $dir/rtl/probe.log)"
  else
    echo "  $name: abort placed on the restart at cycle $restart_cycle"
    abort_cycle=(+abort_cycle="$restart_cycle")
  fi
fi

# RTL testbench
timeout "${KUL_CASE_TIMEOUT:-3600}" "$sim" +case="$case_file" +input="$input" \
  +outdir="$dir/rtl" +seed="$seed" +verilator+seed+"$init_seed" +verilator+rand+reset+2 "${trace[@]}" \
  "${abort_cycle[@]}" +verilator+coverage+file+"$dir/rtl/coverage.dat" > "$dir/rtl/sim.log" 2>&1
status=$?
grep -E 'P pictures average|first divergence' "$dir/rtl/sim.log" | sed "s/^/  $name: /"
if [ $status -ne 0 ] || ! grep -q '^TB PASS' "$dir/rtl/tb.log" 2>/dev/null; then
  problem "testbench failed (status $status, see $dir/rtl/tb.log)"
  grep -h -m 5 'ERROR' "$dir/rtl/tb.log" "$dir/rtl/sim.log" 2>/dev/null | sed "s/^/  $name: /"
fi

# Overlapping buffers leave the content undefined, so the run must only end every picture
# with status 0 and pass the testbench's own checks, which include the watchdogs
if [ -n "$overlap" ]; then
  records=$(grep -c '^pic [0-9]* [IP] status 0 ' "$dir/rtl/tb.log" 2>/dev/null)
  echo "  $name: ${records:-0} of $frames pictures ended with overlapping buffers"
  [ "${records:-0}" -eq "$frames" ] || problem "${records:-0} pictures ended, expected $frames"
  if [ $failed -eq 0 ]; then
    echo "TEST $name PASS"
  else
    echo "TEST $name FAIL"
  fi
  exit $failed
fi

# With the stage scoreboard every channel that carried traffic must pass
if [ -n "${KUL_STAGES:-}" ]; then
  if ! grep -q '^TEST stage_' "$dir/rtl/sim.log"; then
    problem "no stage scoreboard results"
  elif grep -q '^TEST stage_.* FAIL' "$dir/rtl/sim.log"; then
    problem "stage scoreboard: $(grep '^TEST stage_.* FAIL' "$dir/rtl/sim.log" | awk '{print $2}' | tr '\n' ' ')"
  fi
fi

if [ ! -x "$model" ]; then
  problem "reference model not built"
elif ! wait "$model_pid"; then
  problem "reference model failed"
fi

# Bitstream and reconstruction against the model
coded_width=$(( (width + 15) / 16 * 16 ))
coded_height=$(( (height + 15) / 16 * 16 ))
frame_bytes=$(( coded_width * coded_height * 3 / 2 ))
error_picture=$(value error_picture)
for file in stream.264 recon.yuv; do
  if [ ! -s "$dir/rtl/$file" ] || [ ! -s "$dir/model/$file" ]; then
    problem "$file missing"
  fi
done
# The model codes a stopped picture's attempt and its recovery IDR picture as well, so the
# whole stream is compared in every case
for file in stream.264 recon.yuv; do
  if [ -s "$dir/rtl/$file" ] && ! cmp "$dir/rtl/$file" "$dir/model/$file" >> "$log" 2>&1; then
    problem "$file differs from the model ($(cmp "$dir/rtl/$file" "$dir/model/$file" 2>&1 | head -1))"
  fi
done
# Done records against the model, record by record from the last reset. A stopped picture
# gives one record of status 1 (AXI error, also when an abort follows it) or 2 (abort)
# before the record of its recovery IDR picture. Its bytes must be one of the model's cuts
# of that picture, or the whole picture with a filler of 6 bytes up to the model's own
# (not checked when the ring was full at the stop), and count towards the next offset, and
# its average QP is 0 with the underflow bit clear.
# Discarded records (status 3) are checked by the testbench. A record starts at offset 0
# after reset and after a ring move, and otherwise where the one before it ended.
stop_picture=-1 stop_status=0
[ -n "$(value abort_picture)" ] && stop_picture=$(value abort_picture) stop_status=2
for key in error_picture stream_error_picture; do
  [ -n "$(value $key)" ] && [ "$(value $key)" -gt 0 ] && stop_picture=$(value $key) stop_status=1
done
cuts=""
if [ "$stop_picture" -ge 0 ] && [ "$(value abort_on)" != ring_full ]; then
  cuts=$(awk '{ printf " %s", $3 }' "$dir/model/stops.txt" 2>/dev/null)
  cuts=${cuts:-none}
fi

# The model's attempt at the stopped picture ends in its filler, if it has one, after the
# bytes of the last cut, which is the whole picture
whole=$(awk 'END { print $3 + 0 }' "$dir/model/stops.txt" 2>/dev/null)
whole=${whole:-0}
filler_max=0
if [ -s "$dir/model/stopped_model.264" ]; then
  filler_max=$(($(stat -c %s "$dir/model/stopped_model.264") - whole))
  if [ "$filler_max" -gt 0 ] && [ "$(od -An -tx1 -j "$whole" -N 5 "$dir/model/stopped_model.264" |
      tr -d ' \n')" != 000000010c ]; then
    problem "the model's stopped attempt has $filler_max bytes after its last cut that are not filler"
    filler_max=0
  fi
fi
awk -v frames="$frames" -v stop="$stop_picture" -v stop_status="$stop_status" -v cuts="$cuts " \
  -v whole="$whole" -v filler_max="$filler_max" \
  -v rebase="$(value ring_rebase)" -v ring="$(value ring_size)" -v slice_irq="$(value slice_irq)" '
  function expect(picture, code) { want_pic[wanted] = picture; want_status[wanted++] = code }
  BEGIN { n = 0; wanted = 0 }
  NR == FNR {
    if ($1 ~ /^#/) next
    bytes[$1] = $7; qp[$1] = $5; underflow[$1] = $6; slices[$1] = $8
    next
  }
  /^reset at cycle/ { n = 0; delete flag; delete count }
  /^CPB underflow reported for picture/ { flag[n] = 1 }
  $1 == "pic" && $4 == "status" { pic[n] = $2; status[n] = $5; got[n] = $7; offset[n] = $9; avg[n++] = $11 }
  $1 == "picture" && $3 == "SLICE_COUNT" { count[n - 1] = $4 + 0 }
  END {
    if (ring == "") ring = 65536
    for (p = 0; p < frames; p++) {
      if (p == stop) expect(p, stop_status)
      expect(p, 0)
    }
    if (n != wanted) print n " done records, expected " wanted
    at = 0
    for (i = 0; i < n && i < wanted; i++) {
      p = want_pic[i]
      where = "record " i " (picture " p ")"
      if (i > 0 && !(p == rebase && p != want_pic[i - 1])) at = (at + size) % ring
      else at = 0
      size = status[i] == 0 ? bytes[p] : got[i]
      if (pic[i] != p) print where ": testbench picture " pic[i]
      if (status[i] != want_status[i]) print where ": status " status[i] ", expected " want_status[i]
      if (offset[i] != at) print where ": offset " offset[i] ", expected " at
      if (want_status[i] != 0) {
        filler = got[i] - whole
        if (cuts != " " && index(cuts, " " got[i] " ") == 0 && !(filler >= 6 && filler <= filler_max))
          print where ": " got[i] " bytes, not a cut of the model nor the whole picture with a filler"
        if (avg[i] != 0) print where ": average QP " avg[i] " in a stopped record, expected 0"
        if (i in flag) print where ": CPB_UNDERFLOW in a stopped record"
        continue
      }
      if (got[i] != bytes[p]) print where ": " got[i] " bytes, expected " bytes[p]
      if (avg[i] != qp[p]) print where ": average QP " avg[i] ", expected " qp[p]
      if ((i in flag) != (underflow[p] != 0)) print where ": CPB_UNDERFLOW " (i in flag) ", expected " underflow[p]
      if (slice_irq + 0 != 0 && !(i in count)) print where ": no SLICE_COUNT read"
      else if ((i in count) && count[i] != slices[p]) print where ": SLICE_COUNT " count[i] ", expected " slices[p]
    }
  }' "$dir/model/cpb.txt" "$dir/rtl/tb.log" > "$dir/records.diff" 2>&1
if [ ! -s "$dir/model/cpb.txt" ] || ! grep -q '^pic .* status ' "$dir/rtl/tb.log" 2>/dev/null; then
  problem "no done records to compare"
elif [ -s "$dir/records.diff" ]; then
  problem "done records differ from the model"
  head -3 "$dir/records.diff" | sed "s/^/  $name: /"
fi

# Macroblocks and slices that a directed case must reach, read from the model's trace. An
# expect_mb line names the picture and the macroblock, then a type (MbPSkip), trace fields
# (forced=1) or neighbour flags (skip_b_intra), and an expect_slices line a picture and its
# fewest slices. The stream equals the model's, so the RTL coded the same types, modes,
# vectors and slices.
while read -r pic mb wanted; do
  line=$(awk -v p="pic=$pic" -v m="mb=$mb" '$1 == p && $2 == m { print; exit }' \
    "$dir/model/trace.txt" 2>/dev/null)
  if [ -z "$line" ]; then
    problem "no trace of picture $pic macroblock $mb"
    continue
  fi
  type=$(printf '%s\n' "$line" | sed -n 's/.* type=\([^ ]*\).*/\1/p')
  flags=$(printf '%s\n' "$line" | sed -n 's/.* nb=\([^ ]*\).*/\1/p')
  echo "  $name: picture $pic macroblock $mb $type${flags:+ nb=$flags}"
  for item in $wanted; do
    case $item in
      Mb*) [ "$item" = "$type" ] || problem "picture $pic macroblock $mb is $type, not $item" ;;
      *=*) [[ " $line " == *" $item "* ]] || problem "picture $pic macroblock $mb lacks $item" ;;
      *) [[ ",$flags," == *",$item,"* ]] || problem "picture $pic macroblock $mb lacks $item" ;;
    esac
  done
done < <(sed -e 's/#.*//' "$case_file" | awk '$1 == "expect_mb" { $1 = ""; print }')
while read -r pic least; do
  slices=$(awk -v p="pic=$pic" '$1 == p && !seen[$3]++ { n++ } END { print n + 0 }' \
    "$dir/model/trace.txt" 2>/dev/null)
  echo "  $name: picture $pic has $slices slices"
  [ "$slices" -ge "$least" ] || problem "picture $pic has $slices slices, fewer than $least"
done < <(sed -e 's/#.*//' "$case_file" | awk '$1 == "expect_slices" { print $2, $3 }')

check_forced

if [ -n "$error_picture" ]; then
  # Pictures before the error match the model; the IDR sequence after it matches a
  # second model run on the remaining pictures, in reconstruction only because
  # idr_pic_id carries on across the error.
  prefix=$(awk -v n="$error_picture" '!/^#/ && $1 < n { s += $7 } END { print s + 0 }' \
    "$dir/model/cpb.txt" 2>/dev/null)
  if ! cmp -n "$prefix" "$dir/rtl/stream.264" "$dir/model/stream.264" >> "$log" 2>&1; then
    problem "stream before the error differs from the model"
  fi
  if ! cmp -n $((error_picture * frame_bytes)) "$dir/rtl/recon.yuv" "$dir/model/recon.yuv" \
    >> "$log" 2>&1; then
    problem "reconstruction before the error differs from the model"
  fi
  mkdir -p "$dir/model_tail"
  sed -e "s/^frames .*/frames $((frames - error_picture))/" -e '/^error_picture/d' "$case_file" \
    > "$dir/tail.case"
  dd if="$input" of="$dir/tail.nv12" bs=$((width * height * 3 / 2)) skip="$error_picture" \
    status=none
  if ! "$model" "$dir/tail.case" "$dir/tail.nv12" "$dir/model_tail" >> "$log" 2>&1; then
    problem "reference model failed on the pictures after the error"
  elif ! cmp -i $((error_picture * frame_bytes)):0 "$dir/rtl/recon.yuv" \
    "$dir/model_tail/recon.yuv" >> "$log" 2>&1; then
    problem "reconstruction after the error differs from the model"
  fi
fi

# A stopped picture is the model's attempt at it cut after one of its macroblocks, checked
# in the cases that ask for it. The last 16 bytes are compared with the cut, because
# closing the slice early changes them. A stop once the filler has started leaves the whole
# picture and a filler NAL unit of 6 bytes up to the model's own, the model's first bytes
# of it closed by 0x80. With a full ring the bytes end where the ring was full, so only the
# prefix is compared.
stops=$dir/model/stops.txt
if [ "$(value stopped_check)" = 1 ]; then
  if [ ! -f "$dir/rtl/stopped.bin" ]; then
    problem "no stopped picture received"
  else
    size=$(stat -c %s "$dir/rtl/stopped.bin")
    tail_hex=$(tail -c 16 "$dir/rtl/stopped.bin" | od -An -v -tx1 | tr -d ' \n')
    tail_hex=${tail_hex:--}
    cut=$(awk -v n="$size" -v t="$tail_hex" '$3 == n && $4 == t { print $2; exit }' "$stops")
    filler=$((size - whole))
    if [ -z "$cut" ] && [ "$filler" -ge 6 ] && [ "$filler" -le "$filler_max" ]; then
      head -c $((size - 1)) "$dir/model/stopped_model.264" > "$dir/stopped_expected.bin"
      printf '\x80' >> "$dir/stopped_expected.bin"
      if cmp "$dir/rtl/stopped.bin" "$dir/stopped_expected.bin" >> "$log" 2>&1; then
        echo "  $name: stopped picture of $size bytes, the whole picture of $whole bytes" \
          "and a filler of $filler bytes (the model's has $filler_max)"
      else
        problem "stopped picture of $size bytes is not the whole picture and a filler closed whole"
      fi
    else
      [ "$(value abort_on)" = ring_full ] && cut=${cut:-"(not checked, the ring was full)"}
      if [ -z "$cut" ] || ! cmp -n $((size > 16 ? size - 16 : 0)) "$dir/rtl/stopped.bin" \
        "$dir/model/stopped_model.264" >> "$log" 2>&1; then
        problem "stopped picture of $size bytes is not the model's picture cut after a macroblock"
      else
        dropped=$(awk -v c="$cut" '$2 == c + 1 { print $5; exit }' "$stops")
        echo "  $name: stopped picture of $size bytes, cut after macroblock $cut," \
          "first dropped macroblock ${dropped:-none}"
      fi
    fi
  fi
fi

# Decoder output against the reconstruction, cropped to the picture size
if [ -s "$dir/rtl/stream.264" ] && [ -s "$dir/rtl/recon.yuv" ]; then
  check_decoded "$dir/rtl/recon.yuv" "$frames" "the reconstruction"
else
  problem "no stream to decode"
fi

# Framing, start code emulation, SPS and CPB from the bytes received
if [ ! -x "$checker" ]; then
  problem "stream checker not built"
elif [ -s "$dir/rtl/stream.264" ]; then
  "$checker" "$case_file" "$dir/rtl/stream.264" > "$dir/stream_check.log" 2>&1
  grep -E '^(rate|cpb):' "$dir/stream_check.log" | sed "s/^/  $name: /"
  if ! grep -q '^PASS stream check' "$dir/stream_check.log"; then
    problem "stream check failed"
    grep -m 5 '^FAIL' "$dir/stream_check.log" | sed "s/^/  $name: /"
  fi
fi

# Cycle target, which holds for every P picture and so for their average
target=$(value perf_target)
if [ -n "$target" ]; then
  measured=$(awk '/^PERF p_cycles_per_mb/ { print $3 }' "$dir/rtl/tb.log" 2>/dev/null)
  worst=$(awk '$1 == "pic" && $3 == "P" && $5 == 0 && $NF + 0 > w + 0 { w = $NF; p = $2 }
               END { if (p != "") print w, p }' "$dir/rtl/tb.log" 2>/dev/null)
  if [ -z "$measured" ] || [ -z "$worst" ]; then
    problem "no cycle measurement"
  else
    echo "  $name: P pictures average $measured, worst ${worst% *} (picture ${worst#* })" \
      "cycles per macroblock, target $target"
    if awk -v m="${worst% *}" -v t="$target" 'BEGIN { exit !(m > t) }'; then
      problem "picture ${worst#* } takes ${worst% *} cycles per macroblock, above the target of $target"
    fi
    if awk -v m="$measured" -v t="$target" 'BEGIN { exit !(m > t) }'; then
      problem "$measured cycles per macroblock on average is above the target of $target"
    fi
  fi
fi

if [ $failed -eq 0 ]; then
  echo "TEST $name PASS"
else
  echo "TEST $name FAIL"
fi
exit $failed
