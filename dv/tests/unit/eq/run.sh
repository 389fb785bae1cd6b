#!/usr/bin/env bash
# Build and run one equalizer unit test with Verilator
set -euo pipefail

test_name="$1"
seed="${2:-1}"
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
build="${TB_BUILD_DIR:-$root/build/eq}/$test_name"
rtl="$root/rtl"

cd "$root"
mkdir -p "$build"

echo "$test_name: building in $build"
verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module "tb_$test_name" -Mdir "$build" -o "tb_$test_name" \
    +incdir+"$rtl" \
    "$rtl/alp_clock_gate.v" "$rtl/alp_coef_bank.v" \
    "$rtl/alp_ffe_clamp.v" "$rtl/alp_ffe_tree.v" "$rtl/alp_ffe.v" "$rtl/alp_dfe_core.v" "$rtl/alp_dfe.v" \
    dv/checkers/alp_dfe_serial_check.sv dv/checkers/alp_ffe_hold_check.sv \
    "dv/tests/unit/eq/tb_$test_name.sv" > "$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    echo "$test_name: FAIL (build)"
    exit 1
}

echo "$test_name: running with seed $seed"
"$build/tb_$test_name" +verilator+rand+reset+2 +verilator+seed+"$seed"
