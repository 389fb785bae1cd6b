#!/usr/bin/env bash
# Prove the unrolled DFE against the serial DFE with SymbiYosys
set -uo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
work="${FORMAL_BUILD_DIR:-$root/build/eq}/formal_dfe"

mkdir -p "$(dirname "$work")"
for tool in sby yosys bitwuzla; do
    if ! command -v "$tool" > /dev/null 2>&1; then
        echo "dfe formal: $tool not found"
        echo "dfe formal: FAIL"
        exit 1
    fi
done

# Fail a proof that runs past ten minutes
echo "dfe formal: running SymbiYosys in $work"
cd "$root/dv/formal/dfe"
timeout 600 sby -f -d "$work" dfe.sby
status=$?
result="$(cat "$work/status" 2>/dev/null || true)"
echo "dfe formal: sby exit $status, status '$result'"
if [ "$status" -eq 0 ] && [ "${result%% *}" = "PASS" ]; then
    echo "dfe formal: PASS"
    exit 0
fi
echo "dfe formal: FAIL"
exit 1
