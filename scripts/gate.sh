#!/usr/bin/env bash
# Netlist checks of both builds at the reduced configuration: gate.sh OUTDIR [STEP...]
# Steps: netlists, reset, case (all of them by default)
set -u -o pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-build/gate}")
shift
steps=${*:-netlists reset case}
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
gate_case=${KUL_GATE_CASE:-dv/tests/cases/intra_gate.case}

# Port widths of the flattened port structs, which the testbenches take by bit
declare -A ports=(
  [kul_enc_intra_top]="apb_req_i 54 apb_rsp_o 34 pix_req_i 35 pix_rsp_o 1 bs_req_o 39 bs_rsp_i 1"
  [kul_enc_top]="apb_req_i 54 apb_rsp_o 34 axi_req_o 288 axi_rsp_i 146 src_rows_i 12 src_tag_i 4"
)

cells_dir=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
cell_models() {
  ls "$cells_dir"/*RVT*.v "$cells_dir"/empty.v 2>/dev/null
}

# Icarus takes about 12 KB a cell to compile a netlist with these models (11.9 KB measured
# between the kul_stream_pass and kul_regs netlists) and a third of that to run it. A compile
# that would not fit in the free memory is refused rather than started, because running out
# of memory takes other jobs of the machine with it.
icarus_kb() {
  local cells
  cells=$(python3 "$repo/syn/link_parts.py" cells "$1" "$2" | awk 'NR == 1 { print $3 }')
  [[ "$cells" =~ ^[0-9]+$ ]] || return 1
  echo $((cells * 12 + 200000)) "$cells"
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

netlist_of() {
  echo "$out/synth/$1/netlist.v"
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
    if KUL_CFG=${cfg[$top]} KUL_PARTS=${parts[$top]} "$repo/scripts/synth.sh" "$out/synth" "$top" \
        netlist > "$log" 2>&1 &&
        [ -s "$(netlist_of "$top")" ]; then
      read -r warnings problems latches < "$out/synth/$top/checks"
      cells=$(python3 "$repo/syn/link_parts.py" cells "$(netlist_of "$top")" "$top" | head -1)
      echo "  $top at ${cfg[$top]}: $cells, check problems $problems, latches $latches"
      result "gate_netlist_$top" PASS
    else
      tail -5 "$log" | sed 's/^/  /'
      result "gate_netlist_$top" FAIL "synthesis failed, see $log"
    fi
  done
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
  if ! (ulimit -v $((need * 2)) && iverilog -g2012 -o "$vvp_file" -s "$tb_top" "$@" "$netlist" \
      "$repo/dv/gate/kul_fakeram_models.v" $(cell_models)) > "$log" 2>&1; then
    rm -f "$vvp_file"
    grep -m 5 -i error "$log" | sed 's/^/  /' >&2
    echo "Icarus build failed, see $log"
    return 1
  fi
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

# Reset from unknown state in Icarus, and the same without reset, which must fail
if [[ " $steps " == *" reset "* ]]; then
  for top in $tops; do
    name=gate_reset_$top
    netlist=$(netlist_of "$top")
    tb_top=tb_gate_reset_intra
    [ "$top" = kul_enc_top ] && tb_top=tb_gate_reset_enc
    vvp_file=$out/reset_$top.vvp
    if ! problem=$(usable "$top" "$netlist"); then
      result "$name" FAIL "$problem"
      continue
    fi
    if ! problem=$(icarus_build "$tb_top" "$vvp_file" "$out/reset_$top.build.log" "$top" \
        "$netlist" "$repo/dv/gate/$tb_top.sv" "$repo/dv/gate/kul_gate_reset_check.sv"); then
      result "$name" FAIL "not run: $problem"
      continue
    fi
    limit=$(($(cat "$vvp_file.kb") * 2))
    (ulimit -v $limit && vvp -n "$vvp_file") > "$out/reset_$top.log" 2>&1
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

# One top-level case of the intra-only build on its netlist in Icarus. A wrapper under the
# testbench's usual name lets run_case.sh check the stream and records as for the RTL.
# The flops without reset and the RAM contents start at 0 here (kul_gate_init.v), and
# every flop with a reset still starts at X.
if [[ " $steps " == *" case "* ]]; then
  top=kul_enc_intra_top
  case_name=$(basename "$gate_case" .case)
  name=gate_case_$case_name
  netlist=$(netlist_of "$top")
  sim_build=$out/case
  vvp_file=$sim_build/tb_gate_case_intra.vvp
  mkdir -p "$sim_build/top_intra"
  if ! problem=$(usable "$top" "$netlist"); then
    result "$name" FAIL "$problem"
  elif ! fresh "$vvp_file" "$netlist" "$repo/dv/gate/tb_gate_case_intra.sv" \
      "$repo/dv/gate/kul_gate_init.v" &&
      ! problem=$(icarus_build tb_gate_case_intra "$vvp_file" "$sim_build/build.log" "$top" \
        "$netlist" -DKUL_GATE_INIT "$repo/dv/gate/kul_gate_init.v" \
        "$repo/dv/gate/tb_gate_case_intra.sv"); then
    result "$name" FAIL "not run: $problem"
  else
    printf '#!/bin/sh\nulimit -v %s\nexec vvp -n "%s" "$@"\n' "$(($(cat "$vvp_file.kb") * 2))" \
      "$vvp_file" > "$sim_build/top_intra/Vtb_enc_intra_top"
    chmod +x "$sim_build/top_intra/Vtb_enc_intra_top"
    KUL_NO_BUILD=1 KUL_CASE_TIMEOUT=${KUL_GATE_TIMEOUT:-14400} \
      "$repo/scripts/run_case.sh" "$repo/$gate_case" "$sim_build" > "$out/case.log" 2>&1
    sed 's/^/  /' "$out/case.log"
    if grep -q "^TEST $case_name PASS" "$out/case.log"; then
      result "$name" PASS
    else
      result "$name" FAIL "see $out/case.log"
    fi
  fi
fi

exit $failed
