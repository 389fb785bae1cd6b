#!/usr/bin/env bash
# Prove the timing code step property with SymbiYosys
set -uo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
work="${TB_BUILD_DIR:-$root/build/afetim}/formal_timing"

mkdir -p "$(dirname "$work")"
echo "timing formal: running SymbiYosys in $work"
cd "$root/dv/formal/timing"
sby -f -d "$work" timing.sby
status=$?
result="$(cat "$work/status" 2>/dev/null || true)"
echo "timing formal: sby exit $status, status '$result'"
if [ "$status" -eq 0 ] && [ "${result%% *}" = "PASS" ]; then
    echo "timing formal: PASS"
    exit 0
fi
echo "timing formal: FAIL"
exit 1
