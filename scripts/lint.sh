#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator and slang lint of every top in both builds
# ============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
status=0

for top in "$@"; do
  for build in large small; do
    mapfile -t lines < <("$root/scripts/design_files.sh" "$top" "$build")
    flags=${lines[0]}
    files=("${lines[@]:1}")

    if ! verilator --lint-only -Wall -Wno-DECLFILENAME -I"$root/rtl/common" \
      $flags --top-module "$top" "${files[@]}"; then
      echo "lint: verilator failed on $top ($build)"
      status=1
    fi

    if ! slang --quiet -I "$root/rtl/common" ${flags//-G/-G } --top "$top" "${files[@]}"; then
      echo "lint: slang failed on $top ($build)"
      status=1
    fi
    echo "lint: $top ($build) done"
  done
done

exit $status
