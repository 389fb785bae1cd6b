#!/usr/bin/env bash
# Prove the deskew FIFO properties with SymbiYosys
set -uo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
work="$root/build/txdsk/formal_deskew"

mkdir -p "$root/build/txdsk"
echo "deskew formal: running SymbiYosys in $work"
cd "$root/dv/formal/deskew"
sby -f -d "$work" deskew.sby
status=$?
result="$(cat "$work/status" 2>/dev/null || true)"
echo "deskew formal: sby exit $status, status '$result'"
if [ "$status" -eq 0 ] && [ "${result%% *}" = "PASS" ]; then
    echo "deskew formal: PASS"
    exit 0
fi
echo "deskew formal: FAIL"
exit 1
