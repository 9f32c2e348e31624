#!/usr/bin/env bash
# ============================================================================
# pnr.sh : ASAP7 place and route of one top at both corners
# ============================================================================
# Usage: pnr.sh TOP [large|small] [full|reduced]
set -euo pipefail

top=${1:?usage: pnr.sh TOP [large|small] [full|reduced]}
build=${2:-large}
size=${3:-full}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
nickname=${top}_${build}
[ "$size" = full ] || nickname=${nickname}_${size}
work=$root/build/flow/$nickname

if [ ! -f "$flow_home/Makefile" ]; then
  echo "pnr: no OpenROAD flow at $flow_home" >&2
  exit 1
fi

export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

mkdir -p "$work"
flow=(make --no-print-directory -C "$work" -f "$flow_home/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top" BUILD="$build" SIZE="$size"
  WORK_HOME="$work" FLOW_HOME="$flow_home" NUM_CORES="${NUM_CORES:-$(nproc)}")

"${flow[@]}" finish

"${flow[@]}" run RUN_SCRIPT="$root/syn/report.tcl" MRX_STAGE=final \
  RUN_LOG_NAME_STEM=mrx_final_report > /dev/null

# Router violations left after the last detailed-route iteration
metrics=$work/logs/asap7/$nickname/base/5_2_route.json
drc=$(python3 -c 'import json, sys
print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$metrics")

summary=$work/reports/asap7/$nickname/base/mrx_final_summary.txt
if [ ! -s "$summary" ]; then
  echo "pnr: no summary written for $nickname" >&2
  exit 1
fi
cat "$summary"
printf '%-28s %s\n' "router DRC violations" "$drc"

# Port clock reference chosen after CTS (syn/post_cts.tcl)
port_clock=$work/reports/asap7/$nickname/base/mrx_port_clock.txt
if [ ! -s "$port_clock" ]; then
  echo "pnr: no port clock report written for $nickname" >&2
  exit 1
fi
cat "$port_clock"

# The row of the sign-off layout table. A run in a plain copy of the tree,
# outside git, names its commit in MRX_COMMIT.
echo
python3 "$root/scripts/pnr_report.py" "$top" "$build" "$size" --work "$work" --header \
  ${MRX_COMMIT:+--commit "$MRX_COMMIT"}

# Sign-off needs every net routed and constrained, no violation and no
# negative slack
status=0
[ "$drc" = 0 ] || status=1
grep -q '^unrouted nets  *0$' "$summary" || status=1
grep -q '^check_setup report lines  *0$' "$summary" || status=1
if awk '/slack \(ps\)/ && $NF < 0 { found = 1 } END { exit !found }' "$summary"; then
  status=1
fi
[ $status = 0 ] && echo "pnr: $nickname meets sign-off" || echo "pnr: $nickname FAILS sign-off"
exit $status
