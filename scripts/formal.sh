#!/usr/bin/env bash
# SymbiYosys proofs at small sizes: formal.sh OUTDIR
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
# formal.sh OUTDIR [NAME] runs every proof or one, formal.sh --list names them
out=$(realpath -m -- "${1:-build/formal}")
only=${2:-}
cd "$root/formal"
status=0

# Test name, sby file, task. A name ends in the depth of a bounded run, or in "prove"
# for an unbounded proof.
proofs=(
  "fifo_flop_prove kul_fifo.sby flop_prove"
  "fifo_ram_prove kul_fifo.sby ram_prove"
  "fifo_ram1_prove kul_fifo.sby ram1_prove"
  "fifo_ram4_prove kul_fifo.sby ram4_prove"
  "fifo_equiv5_prove kul_fifo.sby equiv5"
  "fifo_equiv3_prove kul_fifo.sby equiv3"
  "fifo_equiv6_prove kul_fifo.sby equiv6"
  "fifo_flop_cover16 kul_fifo.sby flop_cover"
  "fifo_ram_cover16 kul_fifo.sby ram_cover"
  "fifo_ram1_cover16 kul_fifo.sby ram1_cover"
  "fifo_ram4_cover16 kul_fifo.sby ram4_cover"
  "dma_split_prove kul_dma_split.sby prove"
  "dma_split_cover8 kul_dma_split.sby cover"
  "dma_read_bmc12 kul_dma.sby read"
  "dma_write_bmc12 kul_dma.sby write"
  "dma_cover16 kul_dma.sby cover"
  "mutant_m29_prove kul_mutant_equiv.sby m29"
  "mutant_m16_prove kul_mutant_equiv.sby m16"
  "mutant_m17_prove kul_mutant_equiv.sby m17"
  "mutant_m45_prove kul_mutant_equiv.sby m45"
  "mutant_m48_prove kul_mutant_equiv.sby m48"
  "mutant_m55_prove kul_mutant_equiv.sby m55"
  "mutant_m56_prove kul_mutant_equiv.sby m56"
  "mutant_m44_prove kul_mutant_m44.sby m44"
  "nal_hold_prove kul_nal_hold.sby prove"
  "nal_hold_cover20 kul_nal_hold.sby cover"
  "mb_ctrl_done_prove kul_mb_ctrl.sby prove"
  "mb_ctrl_done_cover20 kul_mb_ctrl.sby cover"
  "dma_rd_route4_prove kul_dma_rd.sby route4"
  "dma_rd_cover24 kul_dma_rd.sby cover"
  "nal_stream_prove kul_nal_stream.sby prove"
  "nal_stream_cover24 kul_nal_stream.sby cover"
  "regs_done_prove kul_regs.sby prove"
  "regs_done_cover24 kul_regs.sby cover"
  "refwin_owned_prove kul_refwin.sby owned"
  "refwin_written_prove kul_refwin.sby written"
  "refwin_release_prove kul_refwin.sby release"
  "refwin_cover16 kul_refwin.sby cover"
)

# Mutants checked on their netlists: kind, ID, top module, options and files ahead of its
# own. The M34 mutant indexes past its arrays with constants, which slang refuses unless
# told otherwise, and the original is read with the same option.
netlists=(
  "same_netlist M03 kul_rec_issue ../rtl/common/kul_pkg.sv ../rtl/rec/kul_rec_pkg.sv"
  "same_netlist M31 kul_regs_monitor ../rtl/common/kul_pkg.sv"
  "same_netlist M47 kul_rec_nbr ../rtl/common/kul_pkg.sv ../rtl/rec/kul_rec_pkg.sv
    ../rtl/rec/kul_rec_ipred_nxn.sv ../rtl/rec/kul_rec_ipred16.sv"
  "equiv_netlist M34 kul_dbf_chain -Wno-index-oob ../rtl/common/kul_pkg.sv ../rtl/dbf/kul_dbf_pkg.sv
    ../rtl/dbf/kul_dbf_filter.sv"
)

# Mutants proved equivalent to the original by eqy: ID and eqy file
eqy_proofs=(
  "M31 kul_mutant_m31.eqy"
)

# Proofs that fail on the current design, each in the known-issues list of the README
known=(
)

# A proof of the known list is stopped after 5 minutes, as a known case is cut early, so
# that its expected failure does not hold a CI job for the full 20 minutes
run_proof() {
  local name=$1 file=$2 task=$3 dir=$out/$1 limit=1200
  [[ " ${known[*]} " == *" $name "* ]] && limit=${KUL_KNOWN_PROOF_TIMEOUT:-300}
  rm -rf "$dir"
  timeout "$limit" sby -f "$file" "$task" -d "$dir" > "$out/$name.log" 2>&1
  # Anything but PASS (a failure, an unknown result, a timeout or a tool error) fails
  if [ "$(cut -d' ' -f1 "$dir/status" 2>/dev/null)" = PASS ]; then
    echo "TEST formal_$name PASS"
  else
    grep -E 'failed assertion|ERROR|error' "$out/$name.log" | head -5
    echo "TEST formal_$name FAIL"
    return 1
  fi
}

# Write the file of mutant ID with its row of the table applied to DEST and print the
# file's path: mutant_copy ID DEST
mutant_copy() {
  local row file line old new
  row=$(awk -F'\t' -v id="$1" '$1 == id' ../dv/mutants/table.tsv)
  IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"
  python3 - "../$file" "$line" "$old" "$new" "$2" <<'PY' || return 1
import sys
path, line, old, new, dest = sys.argv[1:]
lines = open(path).read().split('\n')
assert lines[int(line) - 1].strip() == old
lines[int(line) - 1] = lines[int(line) - 1].replace(old, new, 1)
open(dest, 'w').write('\n'.join(lines))
PY
  echo "$file"
}

# A mutant whose netlist Yosys elaborates identical to the original's (same_netlist), or
# equal to it by an induction proof over a miter of the two (equiv_netlist), cannot change
# any output: netlist_check KIND ID TOP DEPENDENCIES...
netlist_check() {
  local kind=$1 id=$2 top=$3 dir=$out/${1}_$2 file
  shift 3
  mkdir -p "$dir"
  file=$(mutant_copy "$id" "$dir/mutant.sv")
  local version source
  for version in original mutant; do
    source="../$file"
    [ $version = mutant ] && source="$dir/mutant.sv"
    timeout 600 yosys -q -p "read_slang -D SYNTHESIS $* $source --top $top; prep -top $top;
      opt -full; opt_clean -purge; write_verilog -noattr $dir/$version.v" > "$dir/$version.log" 2>&1
  done
  local same=0
  if [ -s "$dir/original.v" ] && [ -s "$dir/mutant.v" ]; then
    if [ "$kind" = same_netlist ]; then
      cmp -s "$dir/original.v" "$dir/mutant.v" && same=1
    else
      # Registers start free in both, so the proof holds from any equal or unequal state
      timeout 900 yosys -p "read_verilog $dir/original.v; rename $top gold;
        read_verilog $dir/mutant.v; rename $top gate; proc; async2sync; opt_clean;
        miter -equiv -flatten -make_assert gold gate miter; hierarchy -top miter; flatten; opt;
        sat -verify -prove-asserts -seq 1 -tempinduct -maxsteps 8 miter" > "$dir/miter.log" 2>&1 \
        && grep -q 'Induction step proven: SUCCESS' "$dir/miter.log" && same=1
    fi
  fi
  if [ $same = 1 ]; then
    echo "TEST formal_mutant_${id,,}_$kind PASS"
  else
    echo "TEST formal_mutant_${id,,}_$kind FAIL"
    return 1
  fi
}

# eqy runs in a folder that holds the mutated file as mutant.sv and links to rtl and
# formal. Only a PASS with at least one partition proved counts, so a failed, unknown or
# timed-out partition, a tool error or a design with nothing to compare fails the entry.
eqy_check() {
  local id=$1 file=$2 dir=$out/eqy_$1 name=mutant_${1,,}_eqy
  rm -rf "$dir"
  mkdir -p "$dir"
  local source
  source=$(mutant_copy "$id" "$dir/mutant.sv") && ! cmp -s "../$source" "$dir/mutant.sv" \
    && ln -s "$root/rtl" "$dir/rtl" && ln -s "$root/formal" "$dir/formal" \
    && (cd "$dir" && timeout 600 eqy -j 1 -d work "$root/formal/$file") > "$dir/eqy.log" 2>&1
  if [ $? -eq 0 ] && [ -f "$dir/work/PASS" ] \
      && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log" \
      && grep -q 'Successfully proved equivalence of partition' "$dir/eqy.log"; then
    echo "TEST formal_$name PASS"
  else
    grep -E 'Failed to prove|ERROR|Error' "$dir/eqy.log" | head -5
    echo "TEST formal_$name FAIL"
    return 1
  fi
}

# The DMA properties also run as concurrent assertions under random legal inputs
run_sim() {
  local dir=$out/sim_dma
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O2 -CFLAGS -O2 \
      ../rtl/common/kul_pkg.sv ../rtl/common/kul_ram_1r1w.sv ../rtl/common/kul_fifo.sv \
      ../rtl/mem/kul_dma_split.sv ../rtl/mem/kul_dma_bursts.sv ../rtl/mem/kul_dma_arb.sv \
      ../rtl/mem/kul_dma_issue.sv ../rtl/mem/kul_dma_rd.sv ../rtl/mem/kul_dma_wr.sv \
      ../rtl/mem/kul_dma.sv \
      kul_dma_split_checker.sv kul_dma_props.sv tb_kul_dma_props.sv \
      --top-module tb_kul_dma_props -Mdir "$dir" -o Vtb_kul_dma_props > "$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    echo "TEST formal_sim_dma FAIL"
    return 1
  fi
  "$dir/Vtb_kul_dma_props" +verilator+seed+1 +verilator+rand+reset+2 > "$dir/run.log" 2>&1
  if grep -q '^TEST formal_sim_dma PASS' "$dir/run.log"; then
    echo "TEST formal_sim_dma PASS"
  else
    grep -E 'Error|Assertion|tracked' "$dir/run.log" | head -5
    echo "TEST formal_sim_dma FAIL"
    return 1
  fi
}

if [ "${1:-}" = --list ]; then
  echo sim_dma
  for entry in "${netlists[@]}"; do
    read -r kind id _ <<< "$entry"
    echo "mutant_${id,,}_$kind"
  done
  for entry in "${eqy_proofs[@]}"; do
    read -r id _ <<< "$entry"
    echo "mutant_${id,,}_eqy"
  done
  for proof in "${proofs[@]}"; do
    name=${proof%% *}
    if [[ " ${known[*]} " == *" $name "* ]]; then
      echo "known $name"
    else
      echo "$name"
    fi
  done
  exit 0
fi
mkdir -p "$out"

if [ -n "$only" ]; then
  if [ "$only" = sim_dma ]; then
    run_sim
    exit $?
  fi
  for entry in "${netlists[@]}"; do
    read -r kind id _ <<< "$entry"
    if [ "$only" = "mutant_${id,,}_$kind" ]; then
      netlist_check $entry
      exit $?
    fi
  done
  for entry in "${eqy_proofs[@]}"; do
    read -r id _ <<< "$entry"
    if [ "$only" = "mutant_${id,,}_eqy" ]; then
      eqy_check $entry
      exit $?
    fi
  done
  for proof in "${proofs[@]}"; do
    if [ "${proof%% *}" = "$only" ]; then
      run_proof $proof
      exit $?
    fi
  done
  echo "TEST formal_$only FAIL (no such proof)"
  exit 1
fi

run_sim > "$out/sim_dma.result" &
pids=($!)
for entry in "${netlists[@]}"; do
  read -r kind id _ <<< "$entry"
  netlist_check $entry > "$out/${kind}_$id.result" &
  pids+=($!)
done
for entry in "${eqy_proofs[@]}"; do
  read -r id _ <<< "$entry"
  eqy_check $entry > "$out/eqy_$id.result" &
  pids+=($!)
done
for proof in "${proofs[@]}"; do
  run_proof $proof > "$out/$(echo $proof | cut -d' ' -f1).result" &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
cat "$out/sim_dma.result"
for entry in "${netlists[@]}"; do
  read -r kind id _ <<< "$entry"
  cat "$out/${kind}_$id.result"
done
for entry in "${eqy_proofs[@]}"; do
  read -r id _ <<< "$entry"
  cat "$out/eqy_$id.result"
done
for proof in "${proofs[@]}"; do
  cat "$out/$(echo $proof | cut -d' ' -f1).result"
done
exit $status
