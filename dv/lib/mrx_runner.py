# ============================================================================
# mrx_runner.py : Verilator build and cocotb run for unit and top tests
# ============================================================================

import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import time
import zlib
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("MRX_RTL", REPO / "rtl"))
BUILD = Path(os.environ.get("MRX_BUILD", REPO / "build"))

# The Verilator runtime is the same in every model, so its objects come from
# one compiler cache for every build, mutated copies included
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")

# Models whose C++ is compiled at -O2 instead of Verilator's -Os. The mrx_top
# models run for most of the test time, which repays their longer compile.
# The set is keyed on the build name, so every caller of a name builds and
# shares the same model. The evaluation code and the Verilator runtime are
# raised, and the construction code, which runs once, stays at -O0.
OPTIMIZED_BUILDS = ("top_large", "top_small")

# Every signal is readable through VPI, and only the inputs of the toplevel
# are writable. cocotb's own build marks every signal writable, which makes
# each evaluation recompute all combinational logic of the model in case a
# signal was written from outside.
PUBLIC_READ = "public_flat_rd -module \"*\" -var \"*\"\n"

LARGE = {"NUM_ANT": 4, "NUM_LAYER": 2, "FFT_LOG2_MAX": 12}
SMALL = {"NUM_ANT": 2, "NUM_LAYER": 1, "FFT_LOG2_MAX": 11}


class VerilatorRunner(cocotb_runner.Verilator):
    """cocotb's Verilator runner with variables of the model's makefile on
    its make command, and without its --public-flat-rw where a control file
    sets the access of the signals instead."""

    def __init__(self, make_options=None, access=None):
        super().__init__()
        self.make_options = make_options or {}
        self.access = access

    def _build_command(self):
        verilate, make = super()._build_command()
        if self.access is not None:
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
        make = make + [f"{name}={value}" for name, value in sorted(self.make_options.items())]
        return [verilate, make]


def input_ports(toplevel, sources):
    """Names of the input and inout ports of toplevel, from the declarations
    in its module, ANSI or not. None if no source holds the module."""
    for path in sources:
        if path.suffix not in (".v", ".sv"):
            continue
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
        match = re.search(rf"^\s*module\s+{toplevel}\b(.*?)^\s*endmodule", text, re.M | re.S)
        if not match:
            continue
        names = []
        for line in match.group(1).splitlines():
            declaration = re.match(r"\s*(?:input|inout)\b(.*)", line)
            if not declaration:
                continue
            rest = re.sub(r"\[[^\]]*\]|\b(?:wire|reg|logic|var|tri|signed|unsigned)\b", " ", declaration.group(1))
            for piece in re.split(r"[,;)]", rest):
                name = re.match(r"\s*([A-Za-z_]\w*)", piece)
                if name:
                    names.append(name.group(1))
        return names
    return None


def access_file(toplevel, sources, build_dir):
    """Verilator control file that makes every signal readable and the inputs
    of toplevel writable. None if the inputs cannot be read from the sources."""
    names = input_ports(toplevel, sources)
    if not names:
        return None
    path = build_dir / "mrx_access.vlt"
    lines = ["`verilator_config\n", PUBLIC_READ]
    lines += [f"public_flat_rw -module \"{toplevel}\" -var \"{name}\"\n" for name in names]
    text = "".join(lines)
    if not path.exists() or path.read_text() != text:
        path.write_text(text)
    return path


def check_inputs_writable(build_dir, access):
    """Fail the build when an input of the model is missing from its control
    file, because a VPI write to it would be dropped without an error."""
    if access is None:
        return
    header = (build_dir / "Vtop.h").read_text()
    inputs = set(re.findall(r"VL_IN(?:OUT)?\w*\(&(\w+),", header))
    writable = set(re.findall(r"-var \"(\w+)\"", access.read_text()))
    missing = sorted(inputs - writable)
    if missing:
        raise RuntimeError(f"inputs left read-only in {build_dir}: {', '.join(missing)}")


def build_jobs():
    """Compiler jobs of one model build. A pytest-xdist worker builds with
    one, as the workers already fill the cores, and so many compilers at once
    would also exhaust the memory."""
    if "PYTEST_XDIST_WORKER" in os.environ:
        return 1
    return min(4, os.cpu_count() or 1)


def resolve(path):
    """Absolute path of a source; rtl/ paths follow MRX_RTL so a mutated copy can stand in."""
    path = Path(path)
    if path.is_absolute():
        return path
    if path.parts and path.parts[0] == "rtl":
        return RTL.joinpath(*path.parts[1:])
    return REPO / path


def coverage_enabled(toplevel, sources):
    """Whether the model of toplevel carries line and branch coverage.
    MRX_COVERAGE=units, as make test sets it, instruments every model but
    mrx_top, and MRX_COVERAGE=1 every model. A netlist model is never
    instrumented, because its gates are not rtl/ lines and the RTL it keeps
    runs in the same bench on the RTL. Each instrumented run leaves its own
    data file."""
    mode = os.environ.get("MRX_COVERAGE", "")
    if mode in ("", "0"):
        return False
    if any(BUILD / "netlist" in Path(source).parents for source in sources):
        return False
    return mode != "units" or toplevel != "mrx_top"


def coverage_file(build_name):
    """A data file of its own for every run, so parallel runs never share one."""
    folder = BUILD / "coverage" / "dat"
    folder.mkdir(parents=True, exist_ok=True)
    test = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    tag = hashlib.sha256(f"{test} {os.getpid()} {time.time_ns()}".encode()).hexdigest()[:12]
    return folder / f"{build_name}_{tag}.dat"


def default_seed(build_name):
    """Repeatable seed of a build, a hash of its name."""
    return zlib.crc32(build_name.encode()) & 0x7FFFFFFF


def run_env(test_module, seed):
    """Environment of a cocotb run: the library and the test's own folder on the path."""
    test_dir = Path(test_module.__file__).parent if hasattr(test_module, "__file__") else REPO
    return {
        "PYTHONPATH": os.pathsep.join([str(REPO / "dv" / "lib"), str(test_dir), os.environ.get("PYTHONPATH", "")]),
        "MRX_SEED": str(seed),
    }


def testcases(path):
    """Names of the cocotb tests of a test file, in file order."""
    return re.findall(r"^@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", Path(path).read_text(), re.M)


def filelist(name):
    """Source paths of an rtl/*.f list, relative entries taken from rtl/."""
    paths = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir") or line.startswith("-"):
            continue
        paths.append(RTL / line)
    return paths


def build(toplevel, sources, build_name, parameters=None, checkers=(), extra_args=(), defines=None, make_options=None):
    """Build toplevel with Verilator (assertions on, random initial state)
    under build/sim/build_name, unless the same sources and options were
    built there already. Returns the build folder.

    sources and checkers are paths relative to the repository root or absolute.
    make_options sets variables of the model's makefile, such as OPT_FAST.
    """
    build_dir = BUILD / "sim" / build_name
    srcs = [resolve(s) for s in sources] + [resolve(c) for c in checkers]
    args = [
        "--assert",
        "--x-initial",
        "unique",
        "--x-assign",
        "unique",
        "-Wno-fatal",
        "-Wno-WIDTH",
        "-Wno-UNUSED",
        "-Wno-PINCONNECTEMPTY",
        "-Wno-TIMESCALEMOD",
        "--timescale",
        "1ns/1ps",
        "-O2",
        # Verilator 5.052 multiplies two 9- to 16-bit array elements in C++
        # int without a cast, and GCC folds later tests of the product on the
        # strength of the signed overflow being undefined. Wrapping keeps the
        # model to the RTL.
        "-CFLAGS",
        "-fwrapv",
    ]
    args += list(extra_args)
    if coverage_enabled(toplevel, srcs):
        args += ["--coverage-line"]
    if build_name in OPTIMIZED_BUILDS:
        make_options = dict(make_options or {}, OPT_FAST="-O2", OPT_GLOBAL="-O2")
    jobs = os.environ.get("MRX_BUILD_JOBS", str(build_jobs()))
    build_dir.mkdir(parents=True, exist_ok=True)
    access = access_file(toplevel, srcs, build_dir)
    if access is not None:
        srcs.append(access)
    digest = hashlib.sha256()
    for path in srcs + sorted((RTL / "common").glob("*.vh")):
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    digest.update(repr((toplevel, sorted((parameters or {}).items()), sorted((defines or {}).items()), args)).encode())
    if make_options:
        digest.update(repr(sorted(make_options.items())).encode())
    stamp = build_dir / ".mrx_stamp"
    # One build per build_name at a time, and only when a source changed
    with open(build_dir / ".mrx_lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not stamp.exists() or stamp.read_text() != digest.hexdigest():
            stamp.unlink(missing_ok=True)
            began = time.monotonic()
            cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(jobs)
            VerilatorRunner(make_options, access).build(
                sources=srcs,
                includes=[RTL / "common"],
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                defines=defines or {},
                build_args=args + ["-j", jobs],
                build_dir=build_dir,
                always=True,
                timescale=("1ns", "1ps"),
            )
            check_inputs_writable(build_dir, access)
            stamp.write_text(digest.hexdigest())
            # Every build is logged, so a model built twice in one run shows up
            with open(BUILD / "sim" / "builds.log", "a") as log:
                log.write(f"{build_name} {digest.hexdigest()[:12]} {time.monotonic() - began:.0f} s\n")
    return build_dir


def run(
    toplevel,
    sources,
    test_module,
    build_name,
    parameters=None,
    checkers=(),
    testcase=None,
    seed=None,
    extra_args=(),
    extra_env=None,
    defines=None,
    make_options=None,
):
    """Build toplevel (see build) and run test_module on it.

    The seed defaults to a hash of build_name so every run is repeatable.
    """
    build_dir = build(toplevel, sources, build_name, parameters, checkers, extra_args, defines, make_options)
    if seed is None:
        seed = default_seed(build_name)
    runner = get_runner("verilator")
    module_name = test_module.__name__ if hasattr(test_module, "__name__") else test_module
    env = run_env(test_module, seed)
    if extra_env:
        env.update(extra_env)
    label = testcase if isinstance(testcase, str) else ",".join(testcase or ["all"])
    if len(label) > 40:
        label = hashlib.sha256(label.encode()).hexdigest()[:12]
    runs = Path(os.environ["MRX_RUN_DIR"]) / build_name if "MRX_RUN_DIR" in os.environ else build_dir
    run_dir = runs / f"run_{label}_{os.getpid()}"
    run_dir.mkdir(parents=True, exist_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed or 1}"]
    if coverage_enabled(toplevel, [resolve(s) for s in sources]):
        plusargs.append(f"+verilator+coverage+file+{coverage_file(build_name)}")
    return runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=module_name.split(".")[-1],
        testcase=testcase,
        build_dir=build_dir,
        test_dir=run_dir,
        seed=seed,
        plusargs=plusargs,
        extra_env=env,
    )


def netlist(toplevel, sources, name, blackboxes=()):
    """Synthesize toplevel with Yosys's generic flow into a flat Verilog
    netlist under build/netlist and return its path. Modules in blackboxes
    stay instances in the netlist, so their RTL must be simulated beside it.
    The sources read are listed in name.sources next to the netlist."""
    folder = BUILD / "netlist"
    folder.mkdir(parents=True, exist_ok=True)
    srcs = [resolve(s) for s in sources]
    boxes = [resolve(s) for s in blackboxes]
    path = folder / f"{name}.v"
    script = [f"read_verilog -lib -I{RTL / 'common'} {box}" for box in boxes]
    script += [
        f"read_verilog -I{RTL / 'common'} {' '.join(str(s) for s in srcs)}",
        f"synth -flatten -top {toplevel}",
        "opt_clean -purge",
        f"write_verilog -noattr {path}",
    ]
    subprocess.run(["yosys", "-q", "-p", "; ".join(script)], check=True, env=dict(os.environ, TMPDIR="/tmp"))
    (folder / f"{name}.sources").write_text("".join(f"{s}\n" for s in srcs + boxes))
    return path


def run_icarus(toplevel, sources, test_module, build_name, parameters=None, testcase=None, defines=None):
    """Build toplevel with Icarus Verilog and run test_module (gate-level and race checks)."""
    build_dir = BUILD / "sim" / build_name
    srcs = [resolve(s) for s in sources]
    runner = get_runner("icarus")
    runner.build(
        sources=srcs,
        includes=[RTL / "common"],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    env = run_env(test_module, default_seed(build_name))
    return runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module.__name__.split(".")[-1],
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env=env,
    )
