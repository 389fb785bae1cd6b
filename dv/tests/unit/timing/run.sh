#!/usr/bin/env bash
# Build and run one timing recovery test: run.sh <test> <top> <seed> [verilator options] [-- plusargs]
set -euo pipefail

test="$1"
top="$2"
seed="$3"
shift 3
root="$(cd "$(dirname "$0")/../../../.." && pwd)"

options=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
    options+=("$1")
    shift
done
[ $# -gt 0 ] && shift

# The tilt export test runs the FFE, the others the timing unit with its checker
if [ "$top" = "tb_ffe_tilt" ]; then
    sources=(
        rtl/alp_clock_gate.v
        rtl/alp_coef_bank.v
        rtl/alp_ffe_clamp.v
        rtl/alp_ffe_tree.v
        rtl/alp_ffe.v
        "dv/tests/unit/timing/$top.sv"
    )
else
    sources=(
        rtl/alp_afe_clamp.v
        rtl/alp_timing_product.v
        rtl/alp_timing.v
        dv/checkers/alp_timing_check.sv
        "dv/tests/unit/timing/$top.sv"
    )
fi

cd "$root"

# Share one build between the tests of a testbench; rebuild when a source is newer
key="$(echo "$top ${options[*]:-}" | md5sum | cut -c1-8)"
build_root="${TB_BUILD_DIR:-$root/build/afetim}"
build="$build_root/$top-$key"
stale=1
if [ -x "$build/sim" ]; then
    stale=0
    for file in "${sources[@]}" rtl/alp_defines.vh "$0"; do
        if [ "$file" -nt "$build/sim" ]; then
            stale=1
        fi
    done
fi

if [ "$stale" -eq 1 ]; then
    echo "run: building $test ($top)"
    rm -rf "$build"
    mkdir -p "$build_root"
    verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique \
        +incdir+rtl --top-module "$top" -Mdir "$build" -o sim "${options[@]}" "${sources[@]}" > "$build.build.log" 2>&1 ||
        { cat "$build.build.log"; echo "FAIL: $test does not build"; exit 1; }
else
    echo "run: $test reuses the build in $build"
fi

echo "run: simulating $test with seed $seed"
"$build/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@"
