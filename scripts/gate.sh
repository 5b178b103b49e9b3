#!/usr/bin/env bash
# Netlist checks of both builds at the reduced configuration: gate.sh OUTDIR [STEP...]
# Steps: netlists, cells, reset, case (all of them by default)
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-build/gate}")
shift
steps=${*:-netlists cells reset case}
mkdir -p "$out"
failed=0

result() {
  echo "TEST $1 $2${3:+ ($3)}"
  [ "$2" = PASS ] || failed=1
}

# Both tops at the reduced configurations of kul_pkg
declare -A cfg=([kul_enc_intra_top]=IntraSmallCfg [kul_enc_top]=EncSmallCfg)
tops=${KUL_GATE_TOPS:-kul_enc_intra_top kul_enc_top}

# With one configuration for the whole netlist, units that take only Cfg can be parts too,
# which keeps every Yosys run of the intra-only build small. kul_rec comes last, so that
# the others are mapped while its own parts may still be mapping in another run.
declare -A parts=(
  [kul_enc_intra_top]="kul_ipe kul_ec kul_rc kul_mb_ctrl kul_stream_pass kul_rec"
  [kul_enc_top]="kul_ime kul_fme kul_rec kul_ipe kul_ec kul_rc kul_mb_ctrl"
)

# Port widths of the flattened port structs, which the testbenches take by bit
declare -A ports=(
  [kul_enc_intra_top]="apb_req_i 54 apb_rsp_o 34 pix_req_i 35 pix_rsp_o 1 bs_req_o 39 bs_rsp_i 1"
  [kul_enc_top]="apb_req_i 54 apb_rsp_o 34 axi_req_o 288 axi_rsp_i 146 src_rows_i 12 src_tag_i 4"
)

cells_dir=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
cell_models() {
  ls "$cells_dir"/*RVT*.v "$cells_dir"/empty.v 2>/dev/null
}

# The tops are simulated with every cell rewritten into UDPs placed in its parent module
# (syn/inline_cells.py), because with the cell models their compiles would not fit in
# memory. The cells step checks these forms against the models.
cell_tables=$out/cells/tables.v

# Icarus takes about 3 KB a cell to compile a netlist in the UDP form (2.8 KB measured
# between kul_mb_ctrl and kul_rc), against 12 KB with the cell models. A compile that would
# not fit in the free memory is refused rather than started, because running out of memory
# takes other jobs of the machine with it.
icarus_kb() {
  local cells
  cells=$(python3 "$repo/syn/link_parts.py" cells "$1" "$2" | awk 'NR == 1 { print $3 }')
  [[ "$cells" =~ ^[0-9]+$ ]] || return 1
  echo $((cells * 3 + 200000)) "$cells"
}

icarus_fits() {
  local need=$1 cells=$2 free
  free=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)
  if [ $((need + ${KUL_GATE_RESERVE_KB:-3000000})) -gt "$free" ]; then
    awk -v need="$need" -v cells="$cells" -v free="$free" 'BEGIN {
      printf "Icarus needs about %.1f GB for %d cells, %.1f GB free\n", need / 1e6, cells, free / 1e6
    }'
    return 1
  fi
}

# A compiled simulation newer than its netlist and testbench is used again
fresh() {
  local target=$1 source
  shift
  [ -s "$target" ] || return 1
  for source in "$@" "$repo/dv/gate/kul_fakeram_models.v"; do
    [ "$target" -nt "$source" ] || return 1
  done
}

# Each top has its own synthesis folder, because its parts take its configuration
netlist_of() {
  echo "$out/synth/$1/$1/netlist.v"
}

# The netlist that Icarus reads, rewritten into UDPs
sim_netlist_of() {
  echo "$out/$1.udp.v"
}

# Rewrites the netlist when it is newer than the rewritten copy. Prints the reason and
# returns 1 when it cannot.
make_sim_netlist() {
  local top=$1 netlist target
  netlist=$(netlist_of "$top")
  target=$(sim_netlist_of "$top")
  if [ ! -s "$cell_tables" ]; then
    echo "no cell tables, the cells step has not run"
    return 1
  fi
  [ -s "$target" ] && [ "$target" -nt "$netlist" ] && [ "$target" -nt "$cell_tables" ] && return 0
  if ! python3 "$repo/syn/inline_cells.py" rewrite "$netlist" "$target.tmp" \
      > "$out/$top.udp.log" 2>&1; then
    rm -f "$target.tmp"
    echo "netlist rewrite failed: $(tail -1 "$out/$top.udp.log")"
    return 1
  fi
  mv "$target.tmp" "$target"
}

# The top module of a netlist with its port widths, or a failure naming what differs
check_ports() {
  local top=$1 netlist=$2 name width found
  python3 - "$netlist" "$top" ${ports[$top]} << 'EOF'
import re
import sys

path, top, pairs = sys.argv[1], sys.argv[2], sys.argv[3:]
text = open(path).read()
match = re.search(r"^module\s+%s\s*\((.*?)^endmodule" % re.escape(top), text, re.M | re.S)
if not match:
    sys.exit(f"no module {top} in {path}")
body = match.group(1)
for name, width in zip(pairs[0::2], pairs[1::2]):
    decl = re.search(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?%s\s*;" % re.escape(name),
                     body, re.M)
    if not decl:
        sys.exit(f"port {name} not declared in {top}")
    seen = int(decl.group(2)) + 1 if decl.group(2) else 1
    if seen != int(width):
        sys.exit(f"port {name} is {seen} bits, expected {width}")
EOF
}

# Netlists of both tops
if [[ " $steps " == *" netlists "* ]]; then
  for top in $tops; do
    log=$out/synth_$top.log
    if KUL_CFG=${cfg[$top]} KUL_PARTS=${parts[$top]} "$repo/scripts/synth.sh" "$out/synth/$top" "$top" \
        netlist > "$log" 2>&1 &&
        [ -s "$(netlist_of "$top")" ]; then
      read -r warnings problems latches < "$(dirname "$(netlist_of "$top")")/checks"
      cells=$(python3 "$repo/syn/link_parts.py" cells "$(netlist_of "$top")" "$top" | head -1)
      echo "  $top at ${cfg[$top]}: $cells, check problems $problems, latches $latches"
      result "gate_netlist_$top" PASS
    else
      tail -5 "$log" | sed 's/^/  /'
      result "gate_netlist_$top" FAIL "synthesis failed, see $log"
    fi
  done
fi

# Every ASAP7 cell against its UDP form in all four states, then one part's netlist run in
# both forms side by side. A passed cell check is kept until the models or the script change.
cells_fresh() {
  local source
  [ -s "$cell_tables" ] || return 1
  grep -q '^PASS cell check' "$out/cells/check.log" 2>/dev/null || return 1
  for source in "$repo/syn/inline_cells.py" $(cell_models); do
    [ "$cell_tables" -nt "$source" ] || return 1
  done
}

if [[ " $steps " == *" cells "* ]]; then
  mkdir -p "$out/cells"
  checked="$(grep -c '^CELL .* PASS' "$out/cells/check.log" 2>/dev/null) cell types"
  if [ -z "$(cell_models)" ]; then
    result gate_cells FAIL "no ASAP7 cell models under $cells_dir"
  elif cells_fresh; then
    result gate_cells PASS "$checked, checked before with the same models and script"
  elif ! (cd "$out/cells" && python3 "$repo/syn/inline_cells.py" primitives tables.v.tmp &&
      python3 "$repo/syn/inline_cells.py" wrappers wrappers.v &&
      python3 "$repo/syn/inline_cells.py" checks check.v) > "$out/cells/build.log" 2>&1; then
    result gate_cells FAIL "could not derive the tables, see $out/cells/build.log"
  elif ! iverilog -g2012 -o "$out/cells/check.vvp" -s tb_cell_check "$out/cells/tables.v.tmp" \
      $(cell_models) "$out/cells/wrappers.v" "$out/cells/check.v" \
      >> "$out/cells/build.log" 2>&1; then
    result gate_cells FAIL "Icarus build failed, see $out/cells/build.log"
  else
    vvp -n "$out/cells/check.vvp" > "$out/cells/check.log" 2>&1
    grep -v -e '^CELL .* PASS' -e '$finish' "$out/cells/check.log" | sed 's/^/  /'
    if grep -q '^PASS cell check' "$out/cells/check.log"; then
      mv "$out/cells/tables.v.tmp" "$cell_tables"
      result gate_cells PASS "$(grep -c '^CELL .* PASS' "$out/cells/check.log") cell types"
    else
      rm -f "$cell_tables"
      result gate_cells FAIL "see $out/cells/check.log"
    fi
  fi

  compare=$out/cells/compare
  part_netlist=$out/synth/kul_enc_top/kul_rc/netlist.v
  mkdir -p "$compare"
  if [ ! -s "$cell_tables" ]; then
    result gate_compare_kul_rc FAIL "no checked cell tables"
  elif [ ! -s "$part_netlist" ]; then
    result gate_compare_kul_rc FAIL "no netlist of kul_rc, the netlists step has not run"
  elif ! (python3 "$repo/syn/inline_cells.py" rewrite "$part_netlist" "$compare/udp.v" &&
      python3 "$repo/syn/inline_cells.py" rename "$compare/udp.v" "$compare/kul_rc_udp.v" &&
      python3 "$repo/syn/inline_cells.py" compare "$compare/tb.v" "$part_netlist" kul_rc 1000 &&
      iverilog -g2012 -o "$compare/compare.vvp" -s tb_netlist_compare "$compare/tb.v" \
        "$part_netlist" "$compare/kul_rc_udp.v" "$cell_tables" $(cell_models)) \
      > "$compare/build.log" 2>&1; then
    result gate_compare_kul_rc FAIL "could not build the comparison, see $compare/build.log"
  else
    vvp -n "$compare/compare.vvp" > "$compare/compare.log" 2>&1
    grep -v -e '^PASS' -e '$finish' "$compare/compare.log" | head -12 | sed 's/^/  /'
    if grep -q '^PASS netlist compare' "$compare/compare.log"; then
      result gate_compare_kul_rc PASS
    else
      result gate_compare_kul_rc FAIL "see $compare/compare.log"
    fi
  fi
fi

# Icarus compile of a testbench with a netlist, under a memory limit from its cell count.
# Prints the reason and returns 1 when the compile is not started or fails.
icarus_build() {
  local tb_top=$1 vvp_file=$2 log=$3 top=$4 netlist=$5 need cells
  shift 5
  if ! read -r need cells < <(icarus_kb "$netlist" "$top"); then
    echo "could not count the cells of $netlist"
    return 1
  fi
  if ! icarus_fits "$need" "$cells"; then
    return 1
  fi
  echo "$need" > "$vvp_file.kb"
  if ! (ulimit -v $((need * 2)) && /usr/bin/time -f "%M %e" -o "$vvp_file.usage" \
      iverilog -g2012 -o "$vvp_file" -s "$tb_top" "$@" "$(sim_netlist_of "$top")" \
      "$repo/dv/gate/kul_fakeram_models.v" "$cell_tables") > "$log" 2>&1; then
    rm -f "$vvp_file"
    grep -m 5 -i error "$log" | sed 's/^/  /' >&2
    echo "Icarus build failed, see $log"
    return 1
  fi
  usage "Icarus compile" "$vvp_file.usage" >&2
}

# Peak memory and run time from a /usr/bin/time -f "%M %e" file
usage() {
  awk -v what="$1" '{ printf "  %s: %.2f GB peak, %d s\n", what, $1 / 1e6, $2 }' "$2"
}

# The checks below need the netlist with the expected ports and the cell models
usable() {
  if [ ! -s "$2" ]; then
    echo "no netlist"
  elif [ -z "$(cell_models)" ]; then
    echo "no ASAP7 cell models under $cells_dir"
  else
    check_ports "$1" "$2" 2>&1 && return 0
  fi
  return 1
}

# A usable netlist in the UDP form, or the reason the check cannot run
simulation_ready() {
  local problem
  if ! problem=$(usable "$1" "$2"); then
    echo "$problem"
    return 1
  fi
  if ! problem=$(make_sim_netlist "$1"); then
    echo "not run: $problem"
    return 1
  fi
}

# Reset from unknown state in Icarus, and the same without reset, which must fail
if [[ " $steps " == *" reset "* ]]; then
  for top in $tops; do
    name=gate_reset_$top
    netlist=$(netlist_of "$top")
    tb_top=tb_gate_reset_intra
    [ "$top" = kul_enc_top ] && tb_top=tb_gate_reset_enc
    vvp_file=$out/reset_$top.vvp
    if ! problem=$(simulation_ready "$top" "$netlist"); then
      result "$name" FAIL "$problem"
      continue
    fi
    if ! problem=$(icarus_build "$tb_top" "$vvp_file" "$out/reset_$top.build.log" "$top" \
        "$netlist" "$repo/dv/gate/$tb_top.sv" "$repo/dv/gate/kul_gate_reset_check.sv"); then
      result "$name" FAIL "not run: $problem"
      continue
    fi
    limit=$(($(cat "$vvp_file.kb") * 2))
    (ulimit -v $limit && /usr/bin/time -f "%M %e" -o "$vvp_file.run" vvp -n "$vvp_file") \
      > "$out/reset_$top.log" 2>&1
    usage "Icarus reset run" "$vvp_file.run"
    (ulimit -v $limit && vvp -n "$vvp_file" +no_reset) > "$out/reset_$top.no_reset.log" 2>&1
    sed 's/^/  /' "$out/reset_$top.log" | grep -E 'ok|FAIL|PASS|note'
    if ! grep -q '^PASS reset check' "$out/reset_$top.log"; then
      result "$name" FAIL "see $out/reset_$top.log"
    elif ! grep -q '^FAIL reset check' "$out/reset_$top.no_reset.log"; then
      result "$name" FAIL "the run without reset did not fail, so the check cannot see X"
    else
      result "$name" PASS
    fi
  done
fi

# One top-level case on a netlist in Icarus. A wrapper under the RTL testbench's name lets
# run_case.sh check the stream and records as for the RTL. The flops without reset and the
# RAM contents start at 0 here (KUL_GATE_INIT), and every flop with a reset still starts at X.
gate_case() {
  local top=$1 case_file=$2 tb_top=$3 sim=$4 case_name name netlist sim_build vvp_file
  local problem
  case_name=$(basename "$case_file" .case)
  name=gate_case_$case_name
  netlist=$(netlist_of "$top")
  sim_build=$out/case_$case_name
  vvp_file=$sim_build/$tb_top.vvp
  mkdir -p "$sim_build/$(dirname "$sim")"
  if ! problem=$(simulation_ready "$top" "$netlist"); then
    result "$name" FAIL "$problem"
    return
  fi
  if ! fresh "$vvp_file" "$(sim_netlist_of "$top")" "$repo/dv/gate/$tb_top.v" \
      "$repo/dv/gate/kul_gate_case.vh" "$cell_tables" &&
      ! problem=$(icarus_build "$tb_top" "$vvp_file" "$sim_build/build.log" "$top" \
        "$netlist" -DKUL_GATE_INIT -I "$repo/dv/gate" "$repo/dv/gate/$tb_top.v"); then
    result "$name" FAIL "not run: $problem"
    return
  fi
  printf '#!/bin/sh\nulimit -v %s\nexec /usr/bin/time -f "%%M %%e" -o "%s" vvp -n "%s" "$@"\n' \
    "$(($(cat "$vvp_file.kb") * 2))" "$vvp_file.run" "$vvp_file" > "$sim_build/$sim"
  chmod +x "$sim_build/$sim"
  rm -f "$vvp_file.run"
  KUL_NO_BUILD=1 KUL_CASE_TIMEOUT=${KUL_GATE_TIMEOUT:-14400} \
    "$repo/scripts/run_case.sh" "$case_file" "$sim_build" > "$out/case_$case_name.log" 2>&1
  sed 's/^/  /' "$out/case_$case_name.log"
  [ -s "$vvp_file.run" ] && usage "Icarus case run" "$vvp_file.run"
  if grep -q "^TEST $case_name PASS" "$out/case_$case_name.log"; then
    result "$name" PASS
  else
    result "$name" FAIL "see $out/case_$case_name.log"
  fi
}

if [[ " $steps " == *" case "* ]]; then
  for top in $tops; do
    case $top in
      kul_enc_intra_top)
        gate_case "$top" "$repo/${KUL_GATE_CASE:-dv/tests/cases/intra_gate.case}" \
          tb_gate_case_intra top_intra/Vtb_enc_intra_top
        ;;
      kul_enc_top)
        gate_case "$top" "$repo/${KUL_GATE_ENC_CASE:-dv/tests/cases/width2_short.case}" \
          tb_gate_case_enc top/Vtb_enc_top
        ;;
    esac
  done
fi

exit $failed
