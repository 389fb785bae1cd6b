#!/usr/bin/env bash
# Build and run one transmitter scenario, then check its dump
set -euo pipefail

scenario="$1"
build="${2:-g}"
seed="${3:-1}"
shift 3 || true
check_args=("$@")

cd "$(dirname "$0")/../../../.."
out="build/txdsk/tx_$build"
mkdir -p "$out"

define=0
if [ "$build" = "t" ]; then
    define=1
fi

sources=(rtl/alp_tx.v rtl/alp_tx_prbs_masks.vh rtl/alp_defines.vh dv/checkers/alp_tx_check.sv dv/tests/unit/tx/tb_alp_tx.sv)
binary="$out/obj/Vtb_alp_tx"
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
    echo "run_tx: building build $build"
    verilator --binary -j 2 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique -O2 \
        -Irtl +define+ALP_BUILD_T_DEFAULT=$define \
        --top-module tb_alp_tx --Mdir "$out/obj" -o Vtb_alp_tx \
        rtl/alp_tx.v dv/checkers/alp_tx_check.sv dv/tests/unit/tx/tb_alp_tx.sv > "$out/build.log" 2>&1 \
        || { cat "$out/build.log"; echo "run_tx: build failed"; echo "FAIL"; exit 1; }
    touch "$binary"
fi

dump="$out/$scenario.dump"
echo "run_tx: running scenario $scenario, seed $seed"
"$binary" +scenario="$scenario" +seed="$seed" +dump="$dump" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$out/$scenario.log"
if ! grep -q "simulation done" "$out/$scenario.log"; then
    echo "run_tx: simulation did not finish"
    echo "FAIL"
    exit 1
fi
if grep -qi "assert\|error" "$out/$scenario.log"; then
    echo "run_tx: assertion or error in the simulation"
    echo "FAIL"
    exit 1
fi

echo "run_tx: checking the dump"
python3 dv/tests/unit/tx/check_tx.py "$dump" "${check_args[@]}"
