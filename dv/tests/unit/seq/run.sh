#!/usr/bin/env bash
# Build the sequencer unit testbench once and run one of its tests
set -euo pipefail

test_name=${1:?usage: run.sh TEST [SEED]}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../../../.." && pwd)
build="${TB_BUILD_DIR:-$root/build/seqdiag}/seq"
sources=(
    "$root/rtl/alp_seq_out.v"
    "$root/rtl/alp_seq_timer.v"
    "$root/rtl/alp_seq_link.v"
    "$root/rtl/alp_seq_fsm.v"
    "$root/rtl/alp_seq_acq.v"
    "$root/rtl/alp_seq.v"
    "$root/dv/checkers/alp_seq_acq_check.sv"
    "$root/dv/checkers/alp_seq_check.sv"
    "$root/dv/checkers/alp_seq_progress_check.sv"
    "$root/dv/tests/unit/seq/seq_end.sv"
    "$root/dv/tests/unit/seq/tb_seq.sv"
)

# Rebuild when a source is newer than the binary
rebuild=0
if [[ ! -x "$build/tb_seq" ]]; then
    rebuild=1
else
    for file in "${sources[@]}" "$root/rtl/alp_defines.vh" "$root/rtl/alp_seq_states.vh"; do
        [[ "$file" -nt "$build/tb_seq" ]] && rebuild=1
    done
fi
if [[ $rebuild -eq 1 ]]; then
    echo "run.sh: building the sequencer testbench in $build"
    mkdir -p "$build"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique \
        -I"$root/rtl" -I"$root/dv/checkers" \
        --top-module tb_seq -Mdir "$build/obj" -o "$build/tb_seq" \
        "${sources[@]}" > "$build/build.log" 2>&1 || { tail -30 "$build/build.log"; echo "FAIL $test_name: build"; exit 1; }
fi

echo "run.sh: running $test_name with seed $seed"
log="$build/$test_name.log"
"$build/tb_seq" +test="$test_name" +verilator+rand+reset+2 +verilator+seed+"$seed" 2>&1 | tee "$log"
if grep -q "^PASS $test_name" "$log" && ! grep -q "%Error" "$log"; then
    exit 0
fi
exit 1
