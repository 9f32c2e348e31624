#!/usr/bin/env bash
# ============================================================================
# gls.sh : Icarus reset check of a gate netlist from unknown state
# ============================================================================
# Usage: gls.sh TOP [large|small] [full|reduced]
#
# Simulates the netlist of TOP with the ASAP7 RVT cell models and the macro
# models of syn/macros in the generic bench syn/mrx_gls_tb.v. The bench's
# port handling (gls_ports.vh) is written here from the port list of the
# netlist's top module. Every input is held idle (zero), both resets are held
# for 16 pclk cycles, and the check fails if any control output is unknown in
# the 64 clk cycles after reset.
#
# Control outputs are all outputs except status words (sts_*, which are
# reported when unknown but do not fail the check) and payload. Payload is
# an output that begins with the prefix of an output qualifier
# (<prefix>_valid, _tvalid, _en or _pready, such as cp_fft_valid for
# cp_fft_data or sched_rd_en for sched_rd_addr; for an AXI channel
# <prefix>_awvalid, _wvalid or _arvalid, the prefix <prefix>_aw, _w or _ar),
# and read data (names ending in rd_data or rdata), which answers a read
# enable that is an input of the unit. Qualifiers and configuration words
# (cfg_*) are always control outputs.
#
# The second check puts the netlist in place of the unit's RTL inside mrx_top
# and runs the top-level test end_to_end of dv/top/test_top.py at 128 points
# in Verilator (every LLR equal to the bit-true model), with the platform's
# combinational cell models, the two-state sequential models of
# syn/asap7_seq_models.v and the macro models of syn/macros. A generated
# wrapper keeps the unit's parameterized port list, and the bound checkers of
# the unit's modules are left out, since they look inside the RTL. Only the
# RTL's signals are public to the bench, so Verilator can fold the netlist,
# and the model is compiled at -O1 rather than -Os, a shorter compile for a
# slightly slower run.
#
# Both checks read a copy of the netlist without physical-only cells and
# supply pins (VDD, VSS), and name the netlist they were given.
#
# Environment:
#   STAGE    synth (1_2_yosys.v) or final (6_final.v); by default the final
#            netlist where the layout has written one, else the synthesis one
#   WORK     flow directory to read (default build/flow/<nickname>), for a
#            run made in another clone
#   GLS_NO_RESET=1  never assert the resets, a probe that must FAIL
#   GLS_TOP=0       skip the top-level test (default 1 for the unit tops)
set -euo pipefail

top=${1:?usage: gls.sh TOP [large|small] [full|reduced]}
build=${2:-large}
size=${3:-full}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
nickname=${top}_${build}
[ "$size" = full ] || nickname=${nickname}_${size}
work=${WORK:-$root/build/flow/$nickname}
results=$work/results/asap7/$nickname/base
cells=$flow_home/platforms/asap7/verilog/stdcell
bench=$root/syn/mrx_gls_tb.v

stage=${STAGE:-}
if [ -z "$stage" ]; then
  if [ -f "$results/6_final.v" ]; then stage=final; else stage=synth; fi
fi
case $stage in
  synth) netlist=$results/1_2_yosys.v ;;
  final) netlist=$results/6_final.v ;;
  *) echo "gls: unknown stage $stage" >&2; exit 1 ;;
esac

for file in "$netlist" "$bench" "$cells/empty.v"; do
  if [ ! -f "$file" ]; then
    echo "gls: missing $file" >&2
    exit 1
  fi
done

sim=$root/build/gls/${nickname}_${stage}
mkdir -p "$sim"
echo "gls: $top ($build, $size) on $netlist"

# ----------------------------------------------------------------------------
# Netlist for simulation
# ----------------------------------------------------------------------------
# Physical-only cells (the masters of empty.v: taps, fillers, decaps) have no
# function and are dropped, and so are supply ports and pins (VDD, VSS), which
# the cell models do not have. Both checks read the copy written here.
python3 - "$netlist" "$top" "$cells/empty.v" "$sim/netlist.v" <<'CLEAN'
import re
import sys

netlist, top, empty, out = sys.argv[1:]
text = open(netlist).read()
physical = re.findall(r"^\s*module\s+(\w+)", open(empty).read(), re.M)
supplies = ("VDD", "VSS")

text, cells = re.subn(r"^\s*(?:" + "|".join(physical) + r")\s+\S+\s*(?:\([^;]*\))?\s*;[ \t]*\n", "", text, flags=re.M)
text, pins = re.subn(r"\.(?:" + "|".join(supplies) + r")\s*\(\s*\w*\s*\)\s*,?\s*", "", text)
if pins:
    # A supply pin that was the last connection leaves a comma before ")"
    text = re.sub(r",(\s*\)\s*;)", r"\1", text)
text, declarations = re.subn(r"^\s*(?:input|output|inout|wire|supply0|supply1)\s+(?:" + "|".join(supplies) + r")\s*;[ \t]*\n", "", text, flags=re.M)

header = re.search(r"^(\s*module\s+" + re.escape(top) + r"\s*\()([^;]*?)(\)\s*;)", text, re.M)
if not header:
    sys.exit(f"gls: no module {top} in {netlist}")
ports = [port.strip() for port in header.group(2).split(",")]
kept = [port for port in ports if port not in supplies]
if len(kept) < len(ports):
    text = text[:header.start(2)] + ",\n    ".join(kept) + text[header.end(2):]

open(out, "w").write(text)
print(f"gls: removed {cells} physical-only cells, {pins} supply pins, "
      f"{len(ports) - len(kept)} supply ports and {declarations} supply declarations")
CLEAN
original=$netlist
netlist=$sim/netlist.v

# ----------------------------------------------------------------------------
# Port handling of the bench from the netlist's port list
# ----------------------------------------------------------------------------
python3 - "$netlist" "$top" "$sim/gls_ports.vh" <<'PORTS'
import re
import sys

netlist, top, out = sys.argv[1:]
text = open(netlist).read()
match = re.search(r"^module\s+" + re.escape(top) + r"\b.*?^endmodule", text, re.M | re.S)
if not match:
    sys.exit(f"gls: no module {top} in {netlist}")
body = match.group(0)

ports = []  # (direction, width, name) in declaration order
for decl in re.finditer(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?"
                        r"(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s*)?([^;]+);", body, re.M):
    direction, msb, lsb, names = decl.groups()
    width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
    for name in names.split(","):
        name = name.strip()
        if name:
            ports.append((direction, width, name))
if not ports:
    sys.exit(f"gls: no ports found for {top} in {netlist}")
if any(direction == "inout" for direction, _, _ in ports):
    sys.exit(f"gls: {top} has inout ports, which the bench does not drive")

driven = {"clk": "clk", "pclk": "pclk", "rst_n": "rst_n", "presetn": "presetn"}
outputs = [(width, name) for direction, width, name in ports if direction == "output"]
names = {name for _, name in outputs}

# A qualifier is <prefix>_valid, _tvalid, _en or _pready, or an AXI
# channel's <prefix>_awvalid, _wvalid or _arvalid, whose payload is
# <prefix>_aw*, _w* or _ar*
qualifiers = ("valid", "tvalid", "en", "pready")
prefixes = set()
for name in names:
    head, _, tail = name.rpartition("_")
    if head and tail in qualifiers:
        prefixes.add(head + "_")
    channel = re.fullmatch(r"(aw|w|ar)valid", tail)
    if head and channel:
        prefixes.add(head + "_" + channel.group(1))

def qualifier(name):
    head, _, tail = name.rpartition("_")
    return bool(head) and (tail in qualifiers or re.fullmatch(r"(aw|w|ar)valid", tail) is not None)

def payload(name):
    # Configuration and status words are never payload
    if qualifier(name) or name.startswith(("cfg_", "sts_")):
        return False
    if re.search(r"(rd_data|rdata)$", name):
        return True
    return any(name.startswith(prefix) for prefix in prefixes)

# Status words (sts_*) hold the values of the last event for software and
# are reported when unknown, without failing the check
status = [(width, name) for width, name in outputs if not payload(name) and name.startswith("sts_")]
control = [(width, name) for width, name in outputs if not payload(name) and not name.startswith("sts_")]
skipped = [name for width, name in outputs if payload(name)]
if not control:
    sys.exit(f"gls: {top} has no control output to check")

lines = ["// Written by scripts/gls.sh from " + netlist]
for width, name in outputs:
    lines.append(f"  wire [{width - 1}:0] {name};")
connections = []
for direction, width, name in ports:
    if direction == "output":
        connections.append(f"      .{name}({name})")
    elif name in driven:
        connections.append(f"      .{name}({driven[name]})")
    else:
        connections.append(f"      .{name}({width}'d0)")
lines.append(f"  {top} dut (")
lines.append(",\n".join(connections))
lines.append("  );")
total = sum(width for width, _ in control)
lines.append(f"  localparam integer CONTROL_W = {total};")
lines.append("  wire [CONTROL_W-1:0] control = {" + ", ".join(name for _, name in control) + "};")
lines.append("  task report_unknown;")
lines.append("    begin")
for width, name in control:
    lines.append(f"      if (^{name} === 1'bx) $display(\"gls:   {name} = %b\", {name});")
lines.append("    end")
lines.append("  endtask")
lines.append("  task report_status;")
lines.append("    begin")
for width, name in status:
    lines.append(f"      if (^{name} === 1'bx) $display(\"gls: note, status word {name} unknown: %b\", {name});")
lines.append("    end")
lines.append("  endtask")
open(out, "w").write("\n".join(lines) + "\n")

print(f"gls: {len(control)} control outputs ({total} bits) checked, {len(status)} status words "
      f"reported, {len(skipped)} payload outputs not checked" + (": " + " ".join(sorted(skipped)) if skipped else ""))
PORTS

defines=()
[ "${GLS_NO_RESET:-0}" = 1 ] && defines+=(-DMRX_GLS_NO_RESET) && echo "gls: probe with the resets never asserted"
iverilog -g2012 -o "$sim/tb.vvp" -s mrx_gls_tb "${defines[@]}" -I "$sim" -I "$root/rtl/common" \
  "$bench" "$netlist" "$root"/syn/macros/*.v "$cells"/*RVT*.v "$cells/empty.v"

vvp -n "$sim/tb.vvp" | tee "$sim/gls.log"
grep -q '^gls: PASS' "$sim/gls.log"

# ----------------------------------------------------------------------------
# Top-level test with the netlist in place of the unit's RTL
# ----------------------------------------------------------------------------
if [ "${GLS_TOP:-1}" = 0 ] || [ "$top" = mrx_top ]; then
  exit 0
fi
# A reduced netlist has the small build's parameters, so it runs in that build
top_build=$build
[ "$size" = reduced ] && top_build=small
echo "gls: test_top end_to_end (128 points, $top_build build of mrx_top) with $top as $original"
if ! python3 - "$root" "$top" "$top_build" "$netlist" "$sim" "$cells" <<'TOP'
import os
import re
import sys
from pathlib import Path

root, unit, build, netlist, sim, cells = sys.argv[1:]
root, sim, cells = Path(root), Path(sim), Path(cells)
sys.path[:0] = [str(root / "dv"), str(root / "dv" / "top"), str(root / "dv" / "lib")]
import mrx_runner  # noqa: E402
import top_env  # noqa: E402
import test_top  # noqa: E402

short = unit[len("mrx_"):]
unit_files = [path for path in mrx_runner.filelist(f"{short}/{short}.f")
              if path not in set(mrx_runner.filelist("common/common.f"))]
unit_modules = set()
for path in unit_files:
    unit_modules.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))

# The netlist's top module is renamed, and a wrapper with the RTL's header
# (parameters and port list) instantiates it, so mrx_top binds as before
gates = re.sub(r"^module\s+" + unit + r"\b", f"module {unit}_gates", Path(netlist).read_text(), count=1, flags=re.M)
(sim / f"{unit}_gates.v").write_text(gates)
rtl = (root / "rtl" / short / f"{unit}.v").read_text()
header = re.search(r"^module\s+" + unit + r"\b.*?^\);", rtl, re.M | re.S)
if not header:
    sys.exit(f"gls: no header of {unit} in rtl/{short}/{unit}.v")
# Outputs the RTL declares as reg are driven by the instance here
wrapper = re.sub(r"\boutput\s+reg\b", "output wire", header.group(0))
(sim / f"{unit}_wrapper.v").write_text(
    "`include \"mrx_defs.vh\"\n" + wrapper + f"\n  {unit}_gates u_gates (.*);\nendmodule\n")

models = [cells / name for name in sorted(os.listdir(cells))
          if "RVT" in name and "SEQ" not in name]
sources = [path for path in top_env.sources() if path not in unit_files]
sources += [sim / f"{unit}_wrapper.v", sim / f"{unit}_gates.v", root / "syn" / "asap7_seq_models.v"]
sources += sorted((root / "syn" / "macros").glob("*.v")) + models
checkers = [path for path in top_env.checkers()
            if not set(re.findall(r"^\s*bind\s+(\w+)", Path(path).read_text(), re.M)) & unit_modules]

# Only the RTL's signals are made public for the bench. Public nets of the
# netlist would each be kept as a variable of their own and listed for VPI,
# which stretches the C++ compile of a flattened netlist to hours.
public = {unit}
for path in [path for path in top_env.sources() if path not in unit_files] + checkers:
    public.update(re.findall(r"^\s*module\s+(\w+)", Path(path).read_text(), re.M))
(sim / "public.vlt").write_text("`verilator_config\n" + "".join(
    f'public_flat_rw -module "{name}" -var "*"\n' for name in sorted(public)))
sources.insert(0, sim / "public.vlt")

os.environ.setdefault("MRX_RUN_DIR", str(sim / "top_runs"))
parameters = mrx_runner.LARGE if build == "large" else mrx_runner.SMALL
path = os.pathsep.join(str(folder) for folder in (root / "dv", root / "dv" / "top", root / "dv" / "lib"))
results = mrx_runner.run(
    toplevel="mrx_top",
    sources=sources,
    test_module=test_top,
    build_name=f"gls_top_{build}_{unit}",
    parameters=parameters,
    checkers=checkers,
    testcase="end_to_end",
    extra_env={"MRX_FFT_LOG2": "7", "PYTHONPATH": path},
    extra_args=["-Wno-SPECIFYIGN", "-Wno-MULTIDRIVEN", "-Wno-COMBDLY", "--no-public-flat-rw"],
    make_options={"OPT_FAST": "-O1"},
)
print(f"gls: top-level results in {results}")

# Outside pytest the runner returns without reading the results, so they are read here
from cocotb_tools.check_results import get_results  # noqa: E402

tests, failed = get_results(Path(results))
if tests != 1 or failed:
    sys.exit(f"gls: end_to_end failed ({failed} of {tests} tests failed)")
TOP
then
  echo "gls: FAIL, test_top end_to_end with the $top netlist"
  exit 1
fi
echo "gls: PASS, test_top end_to_end with the $top netlist ($original)"
