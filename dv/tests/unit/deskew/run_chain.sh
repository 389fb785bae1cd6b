#!/usr/bin/env bash
# Build and run the transmitter to deskew chain
set -euo pipefail

seed="${1:-1}"

cd "$(dirname "$0")/../../../.."
out="build/txdsk/chain"
mkdir -p "$out"

sources=(rtl/alp_tx.v rtl/alp_tx_prbs_masks.vh rtl/alp_deskew_frame.v rtl/alp_deskew.v rtl/alp_defines.vh
    dv/checkers/alp_tx_check.sv dv/checkers/alp_deskew_check.sv dv/tests/unit/deskew/tb_txdsk_chain.sv)
binary="$out/obj/Vtb_txdsk_chain"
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
    echo "run_chain: building"
    verilator --binary -j 2 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique -O2 -Irtl \
        --top-module tb_txdsk_chain --Mdir "$out/obj" -o Vtb_txdsk_chain \
        rtl/alp_tx.v rtl/alp_deskew_frame.v rtl/alp_deskew.v dv/checkers/alp_tx_check.sv \
        dv/checkers/alp_deskew_check.sv dv/tests/unit/deskew/tb_txdsk_chain.sv > "$out/build.log" 2>&1 \
        || { cat "$out/build.log"; echo "run_chain: build failed"; echo "FAIL"; exit 1; }
    touch "$binary"
fi

echo "run_chain: running, seed $seed"
"$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$out/chain.log"
if grep -qi "assert\|%error" "$out/chain.log"; then
    echo "run_chain: assertion or error in the simulation"
    echo "FAIL"
    exit 1
fi
if ! grep -q "^PASS$" "$out/chain.log"; then
    echo "run_chain: no PASS line from the testbench"
    exit 1
fi
