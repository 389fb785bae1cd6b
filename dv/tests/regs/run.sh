#!/usr/bin/env bash
# Build the register testbench for one build and run one test
set -euo pipefail

build="$1"
test="$2"
seed="${3:-1}"

cd "$(dirname "$0")/../../.."
out="${TB_BUILD_DIR:-build/regs}/tb_$build${ALP_REGS_FLIST:+_custom}"
flist="${ALP_REGS_FLIST:-rtl/alp_build_$build.f}"
mkdir -p "$out/gen"

echo "regs: generating the header sequence"
python3 dv/tests/regs/gen_header_seq.py sw/alp_regs.h "$out/gen/regs_header_seq.svh.new"
if ! cmp -s "$out/gen/regs_header_seq.svh.new" "$out/gen/regs_header_seq.svh"; then
    mv "$out/gen/regs_header_seq.svh.new" "$out/gen/regs_header_seq.svh"
else
    rm "$out/gen/regs_header_seq.svh.new"
fi

# Rebuild when the testbench, a checker, the file list or a file that it names is newer than the binary
mapfile -t listed < <(grep -v '^+' "$flist")
include_dir="$(grep '^+incdir+' "$flist" | head -1 | cut -d+ -f3)"
sources=("$out/gen/regs_header_seq.svh" dv/tests/regs/tb_regs.sv dv/checkers/alp_coef_ctl_check.sv
         dv/checkers/alp_apb_check.sv dv/checkers/alp_regs_check.sv dv/checkers/alp_snapshot_check.sv "$flist" "${listed[@]}"
         "${include_dir:-rtl}"/*.vh)
binary="$out/obj/Vtb_regs"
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
    echo "regs: building build $build from $flist"
    rm -rf "$out/obj"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-initial unique --x-assign unique -O1 --build-jobs 2 -CFLAGS -O0 -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW=" \
        -Irtl -I"$out/gen" -f "$flist" \
        dv/checkers/alp_apb_check.sv dv/checkers/alp_regs_check.sv dv/checkers/alp_coef_ctl_check.sv \
        dv/checkers/alp_snapshot_check.sv \
        dv/tests/regs/tb_regs.sv \
        --top-module tb_regs --Mdir "$out/obj" -o Vtb_regs > "$out/build.log" 2>&1 \
        || { tail -30 "$out/build.log"; echo "regs: build failed"; echo "FAIL"; exit 1; }
fi

log="$out/$test.log"
echo "regs: running $test on build $build, seed $seed"
set +e
"$binary" +test="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ] || ! grep -q "^PASS: $test\$" "$log"; then
    echo "regs: $test failed"
    echo "FAIL"
    exit 1
fi
