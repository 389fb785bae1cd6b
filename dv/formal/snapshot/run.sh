#!/usr/bin/env bash
# Prove snapshot consistency of the canceller banks with SymbiYosys
set -uo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
work="${FORMAL_BUILD_DIR:-$root/build/formal}/snapshot"

mkdir -p "$(dirname "$work")"
for tool in sby yosys yices-smt2; do
    if ! command -v "$tool" > /dev/null 2>&1; then
        echo "snapshot formal: $tool not found"
        echo "snapshot formal: FAIL"
        exit 1
    fi
done

# Fail a proof that runs past ten minutes
echo "snapshot formal: running SymbiYosys in $work"
cd "$root/dv/formal/snapshot"
timeout 600 sby -f -d "$work" snapshot.sby
status=$?
result="$(cat "$work/status" 2>/dev/null || true)"
echo "snapshot formal: sby exit $status, status '$result'"
if [ "$status" -eq 0 ] && [ "${result%% *}" = "PASS" ]; then
    echo "snapshot formal: PASS"
    exit 0
fi
echo "snapshot formal: FAIL"
exit 1
