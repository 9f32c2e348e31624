#!/usr/bin/env bash
# ============================================================================
# gls.sh : Icarus reset check of a gate netlist from unknown state
# ============================================================================
# Usage: gls.sh TOP [large|small] [synth|final]
set -euo pipefail

top=${1:?usage: gls.sh TOP [large|small] [synth|final]}
build=${2:-large}
stage=${3:-synth}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
results=$root/build/flow/${top}_${build}/results/asap7/${top}_${build}/base
cells=$flow_home/platforms/asap7/verilog/stdcell
bench=$root/syn/${top}_gls_tb.v

case $stage in
  synth) netlist=$results/1_2_yosys.v ;;
  final) netlist=$results/6_final.v ;;
  *) echo "gls: unknown stage $stage" >&2; exit 1 ;;
esac
case $build in
  large) num_ant=4 ;;
  small) num_ant=2 ;;
  *) echo "gls: unknown build $build" >&2; exit 1 ;;
esac

for file in "$netlist" "$bench" "$cells/empty.v"; do
  if [ ! -f "$file" ]; then
    echo "gls: missing $file" >&2
    exit 1
  fi
done

sim=$root/build/flow/${top}_${build}/gls_${stage}
mkdir -p "$sim"

iverilog -g2012 -o "$sim/tb.vvp" -s "${top}_gls_tb" \
  -P "${top}_gls_tb.NUM_ANT=$num_ant" -I "$root/rtl/common" \
  "$bench" "$netlist" "$root"/syn/macros/*.v "$cells"/*RVT*.v "$cells/empty.v"

vvp -n "$sim/tb.vvp" | tee "$sim/gls.log"
grep -q '^gls: PASS' "$sim/gls.log"
