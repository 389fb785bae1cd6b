#!/usr/bin/env bash
# Build and run one canceller unit test: run.sh <ec|next> <mode> <seed>
set -euo pipefail

unit="$1"
mode="$2"
seed="$3"
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
build="${TB_BUILD_DIR:-$root/build/canc}/$unit"
binary="$build/Vtb_canc"

sources=(
    rtl/alp_clock_gate.v
    rtl/alp_coef_bank.v
    rtl/alp_sum_tree.v
    rtl/alp_canc_select.v
    rtl/alp_canc_step.v
    rtl/alp_canc_lane.v
    rtl/alp_canc_core.v
    rtl/alp_ec.v
    rtl/alp_next.v
    dv/checkers/alp_canc_core_check.sv
    dv/checkers/alp_canc_lane_check.sv
    dv/checkers/alp_canc_unit_check.sv
    dv/tests/unit/canc/tb_canc.sv
)

defines=()
if [ "$unit" = "next" ]; then
    defines=(-DCANC_NEXT)
fi

cd "$root"

# Rebuild when any source is newer than the binary
stale=1
if [ -x "$binary" ]; then
    stale=0
    for file in "${sources[@]}" rtl/alp_defines.vh rtl/alp_canc_taper.vh "$0"; do
        if [ "$file" -nt "$binary" ]; then
            stale=1
        fi
    done
fi
if [ "$stale" -eq 1 ]; then
    echo "run: building $unit testbench in $build"
    mkdir -p "$build"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique --timescale 1ns/1ps \
        --build-jobs 2 --output-split 4000 -CFLAGS "${CANC_CFLAGS:--O0}" \
        --top-module tb_canc -Irtl "${defines[@]}" \
        -Mdir "$build" -o Vtb_canc "${sources[@]}" > "$build/build.log" 2>&1 \
        || { tail -30 "$build/build.log"; echo "FAIL: $unit testbench did not build"; exit 1; }
fi

echo "run: $unit $mode seed $seed"
set +e
"$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" "+mode=$mode" "+seed=$seed" "${@:4}" | tee "$build/$mode.log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
    echo "FAIL: $unit $mode exited with status $status"
    exit 1
fi
grep -q "^PASS: " "$build/$mode.log"
