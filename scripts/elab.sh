#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys structural checks of every top in both builds
# ============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
jobs=${JOBS:-$(nproc)}
logs=$(mktemp -d /tmp/mrx_elab.XXXXXX)
trap 'rm -rf "$logs"' EXIT

elab_one() {
  local top=$1 build=$2
  mapfile -t lines < <("$root/scripts/design_files.sh" "$top" "$build")
  chparams=""
  for flag in ${lines[0]}; do
    value=${flag#-G}
    chparams="$chparams -set ${value%%=*} ${value#*=}"
  done
  script="$logs/$top.$build.ys"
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
    return 1
  fi
}

# One job per top and build, in the order given
for top in "$@"; do
  for build in large small; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
    (
      set +e
      elab_one "$top" "$build" > "$logs/$top.$build.log" 2>&1
      echo $? > "$logs/$top.$build.rc"
    ) &
  done
done
wait

# A job that left no exit status failed
status=0
for top in "$@"; do
  for build in large small; do
    cat "$logs/$top.$build.log" 2> /dev/null || true
    if [ "$(cat "$logs/$top.$build.rc" 2> /dev/null)" != "0" ]; then
      [ -f "$logs/$top.$build.rc" ] || echo "elab: $top ($build) left no result"
      status=1
    fi
  done
done

exit $status
