#!/usr/bin/env bash
# Build and run one deskew scenario
set -euo pipefail

scenario="$1"
build="${2:-g}"
seed="${3:-1}"

cd "$(dirname "$0")/../../../.."
out="build/txdsk/deskew_$build"
mkdir -p "$out"

define=0
if [ "$build" = "t" ]; then
    define=1
fi

sources=(rtl/alp_deskew.v rtl/alp_deskew_frame.v rtl/alp_defines.vh dv/checkers/alp_deskew_check.sv dv/tests/unit/deskew/tb_alp_deskew.sv)
binary="$out/obj/Vtb_alp_deskew"
stale=0
if [ ! -x "$binary" ]; then
    stale=1
else
    for file in "${sources[@]}"; do
        if [ "$file" -nt "$binary" ]; then
            stale=1
        fi
    done
fi

if [ "$stale" -ne 0 ]; then
    echo "run_deskew: building build $build"
    verilator --binary -j 2 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique -O2 \
        -Irtl +define+ALP_BUILD_T_DEFAULT=$define \
        --top-module tb_alp_deskew --Mdir "$out/obj" -o Vtb_alp_deskew \
        rtl/alp_deskew_frame.v rtl/alp_deskew.v dv/checkers/alp_deskew_check.sv dv/tests/unit/deskew/tb_alp_deskew.sv > "$out/build.log" 2>&1 \
        || { cat "$out/build.log"; echo "run_deskew: build failed"; echo "FAIL"; exit 1; }
    touch "$binary"
fi

echo "run_deskew: running scenario $scenario, seed $seed"
"$binary" +scenario="$scenario" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    | tee "$out/$scenario.log"
if grep -qi "assert\|%error" "$out/$scenario.log"; then
    echo "run_deskew: assertion or error in the simulation"
    echo "FAIL"
    exit 1
fi
if ! grep -q "^PASS$" "$out/$scenario.log"; then
    echo "run_deskew: no PASS line from the testbench"
    exit 1
fi
