#!/usr/bin/env bash
# Build a testbench once and run it
set -euo pipefail

cd "$(dirname "$0")/../.."
target="$1"
shift

case "$target" in
  afe)
    top=alp_afe_model_test
    sources="dv/tb/alp_channel_pkg.sv dv/tb/alp_afe_model.sv dv/tests/top/alp_afe_model_test.sv"
    c_sources="dv/tb/alp_channel_dpi.c"
    ;;
  top | probe)
    top=alp_tb_top
    sources="$(sed -e '/^+/d' rtl/alp_build_g.f | tr '\n' ' ') dv/tb/alp_channel_pkg.sv dv/tb/alp_probe_pkg.sv"
    sources="$sources $(ls dv/checkers/*.sv | tr '\n' ' ') $(ls dv/tb/alp_*.sv | grep -v '_pkg.sv' | tr '\n' ' ')"
    c_sources="dv/tb/alp_channel_dpi.c dv/tb/alp_probe_dpi.c"
    ;;
  *)
    echo "run: unknown testbench $target"
    exit 1
    ;;
esac

build="${TB_BUILD_DIR:-build/tb}/$target"
mkdir -p "$build"
defines=""
if [ "$target" = probe ]; then
  defines="+define+ALP_PROBE"
fi
flags="$defines --binary --timing --assert --x-initial unique --x-assign unique --timescale-override 1fs/1fs -Wno-fatal -Wno-lint -Wno-style -O3 -CFLAGS -O2 --top-module $top +incdir+rtl +incdir+dv/tb +incdir+dv/tests/top -j ${TB_JOBS:-2}"
shopt -s nullglob
headers="$(echo dv/tests/top/*.svh dv/tb/*.svh rtl/*.vh)"
stamp="$( (cat $sources $headers $c_sources; echo "$flags") | sha1sum | cut -d' ' -f1)"

# Rebuild only when a source or a flag changed
if [ ! -x "$build/V$top" ] || [ "$(cat "$build/stamp" 2>/dev/null)" != "$stamp" ]; then
  echo "run: building $target in $build"
  rm -f "$build/stamp"
  verilator $flags --Mdir "$build" -o "V$top" $sources $c_sources -LDFLAGS -lm > "$build/build.log" 2>&1 || {
    tail -40 "$build/build.log"
    echo "FAIL: testbench $target does not build"
    exit 1
  }
  echo "$stamp" > "$build/stamp"
fi

# Run and require the closing PASS line
log="$(mktemp)"
trap 'rm -f "$log"' EXIT
set +e
"$build/V$top" +verilator+rand+reset+2 +verilator+error+limit+1000 "$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  echo "FAIL: simulator exited with status $status"
  exit 1
fi
if grep -q '%Error' "$log"; then
  echo "FAIL: $(grep -c '%Error' "$log") assertion or simulator errors"
  exit 1
fi
if ! tail -5 "$log" | grep -q '^PASS'; then
  echo "FAIL: no PASS line"
  exit 1
fi
