#!/usr/bin/env bash
# Plant one fault in a copy of the sources and check that a proof finds it
set -uo pipefail

usage="usage: fault.sh PROOF NAME FILE OLD NEW"
proof="${1:?$usage}"
name="${2:?$usage}"
file="${3:?$usage}"
old="${4:?$usage}"
new="${5:?$usage}"

root="$(cd "$(dirname "$0")/../.." && pwd)"
copy="${FORMAL_BUILD_DIR:-$root/build/formal}/fault_$name"

# Copy the sources that the proofs read, with the same layout
echo "fault $name: copying the sources to $copy"
rm -rf "$copy"
mkdir -p "$copy/dv/formal"
cp -r "$root/rtl" "$copy/rtl"
cp -r "$root/dv/checkers" "$copy/dv/checkers"
cp -r "$root/dv/formal/$proof" "$copy/dv/formal/$proof"

# Replace the line, which must occur exactly once
if ! python3 - "$copy/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit("text found %d times, not once" % text.count(old))
open(path, "w").write(text.replace(old, new))
PY
then
    echo "fault $name: could not plant the fault in $file"
    echo "fault $name: FAIL"
    exit 1
fi
echo "fault $name: $file: '$old' -> '$new'"

# Expect the proof to report a counterexample
cd "$copy/dv/formal/$proof"
timeout 600 sby -f -d "$copy/run" "$proof.sby"
status=$?
result="$(cat "$copy/run/status" 2>/dev/null || true)"
echo "fault $name: sby exit $status, status '$result'"
if [ "${result%% *}" = "FAIL" ] && ls "$copy"/run/engine_*/trace*.vcd > /dev/null 2>&1; then
    echo "fault $name: the proof fails on the fault"
    echo "fault $name: PASS"
    exit 0
fi
echo "fault $name: the proof did not find the fault"
echo "fault $name: FAIL"
exit 1
