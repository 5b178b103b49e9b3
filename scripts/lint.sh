#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build
set -u
out=${1:-build/lint}
mkdir -p "$out"
status=0

# Statement reordering is an optimization that checks nothing, and on the unrolled search
# array of kul_ime_sad it takes minutes, so lint leaves it out
lint_build() {
  local name=$1 list=$2 top=$3
  if verilator --lint-only -Wall -Wno-fatal -fno-reorder rtl/lint_waivers.vlt -f "$list" \
      --top-module "$top" \
      > "$out/$name.verilator.log" 2>&1 && ! grep -q '^%Warning\|^%Error' "$out/$name.verilator.log"; then
    echo "TEST lint_verilator_$name PASS"
  else
    grep '^%' "$out/$name.verilator.log" | head -40
    echo "TEST lint_verilator_$name FAIL"
    status=1
  fi
  if slang -f "$list" --top "$top" -Wextra \
      > "$out/$name.slang.log" 2>&1 && grep -q 'Build succeeded: 0 errors, 0 warnings' "$out/$name.slang.log"; then
    echo "TEST lint_slang_$name PASS"
  else
    grep -E 'error|warning' "$out/$name.slang.log" | head -40
    echo "TEST lint_slang_$name FAIL"
    status=1
  fi
}

lint_build enc rtl/kul_enc.f kul_enc_top
lint_build intra rtl/kul_enc_intra.f kul_enc_intra_top
exit $status
