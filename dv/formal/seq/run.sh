#!/usr/bin/env bash
# Prove bounded progress of the sequencer with SymbiYosys
set -uo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
work="${FORMAL_BUILD_DIR:-$root/build/formal}/seq"

mkdir -p "$(dirname "$work")"
for tool in sby yosys yosys-abc; do
    if ! command -v "$tool" > /dev/null 2>&1; then
        echo "seq formal: $tool not found"
        echo "seq formal: FAIL"
        exit 1
    fi
done

# Fail a proof that runs past forty minutes. Its run time on one machine has ranged from 6 to
# over 20 minutes, because the engines race.
echo "seq formal: running SymbiYosys in $work"
cd "$root/dv/formal/seq"
timeout 2400 sby -f -d "$work" seq.sby
status=$?
result="$(cat "$work/status" 2>/dev/null || true)"
echo "seq formal: sby exit $status, status '$result'"
if [ "$status" -eq 0 ] && [ "${result%% *}" = "PASS" ]; then
    echo "seq formal: PASS"
    exit 0
fi
echo "seq formal: FAIL"
exit 1
