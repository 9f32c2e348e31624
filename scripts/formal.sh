#!/usr/bin/env bash
# ============================================================================
# formal.sh : run every SymbiYosys proof and report each result
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
work=${MRX_BUILD:-$root/build}/formal
mkdir -p "$work"
passed=0
failed=0

mapfile -t proofs < <(find "$root/dv/formal" -name '*.sby' | sort)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proofs found"
  exit 1
fi

for proof in "${proofs[@]}"; do
  name=$(basename "$(dirname "$proof")")_$(basename "$proof" .sby)
  if (cd "$(dirname "$proof")" && timeout 900 sby -f -d "$work/$name" "$(basename "$proof")" > "$work/$name.log" 2>&1) \
    && grep -q "DONE (PASS" "$work/$name.log"; then
    echo "formal: $name PASS"
    passed=$((passed + 1))
  else
    echo "formal: $name FAIL (see $work/$name.log)"
    tail -5 "$work/$name.log"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
