#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys structural checks of every top in both builds
# ============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
status=0

for top in "$@"; do
  for build in large small; do
    mapfile -t lines < <("$root/scripts/design_files.sh" "$top" "$build")
    chparams=""
    for flag in ${lines[0]}; do
      value=${flag#-G}
      chparams="$chparams -set ${value%%=*} ${value#*=}"
    done
    script=$(mktemp /tmp/mrx_elab.XXXXXX.ys)
    {
      echo "read_verilog -I$root/rtl/common ${lines[*]:1}"
      [ -n "$chparams" ] && echo "chparam$chparams $top"
      echo "hierarchy -check -top $top"
      echo "proc"
      # The clock gate holds the only intended latch
      echo "select -assert-none */t:\$dlatch */t:\$adlatch %u */t:\$dlatchsr %u mrx_clock_gate/* %d"
      echo "select -assert-none */w:* a:init %i"
      echo "flatten"
      echo "opt_clean"
      echo "check -assert"
    } > "$script"
    if yosys -q -l "$script.log" -s "$script" > /dev/null 2>&1; then
      echo "elab: $top ($build) clean"
    else
      echo "elab: $top ($build) FAILED"
      grep -E "ERROR|Warning|Assertion" "$script.log" | head -20
      status=1
    fi
    rm -f "$script" "$script.log"
  done
done

exit $status
