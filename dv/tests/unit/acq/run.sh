#!/usr/bin/env bash
# Build and run the equalizer acquisition unit test with Verilator
set -euo pipefail

test_name="${1:-seq_acq}"
seed="${2:-1}"
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
build="${TB_BUILD_DIR:-$root/build/acq}/$test_name"
rtl="$root/rtl"

cd "$root"
mkdir -p "$build"

echo "$test_name: building in $build"
verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_seq_acq -Mdir "$build" -o tb_seq_acq \
    +incdir+"$rtl" \
    "$rtl/alp_seq_acq.v" dv/checkers/alp_seq_acq_check.sv \
    dv/tests/unit/acq/tb_seq_acq.sv > "$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    echo "$test_name: FAIL (build)"
    exit 1
}

echo "$test_name: running with seed $seed"
"$build/tb_seq_acq" +verilator+rand+reset+2 +verilator+seed+"$seed"
