#!/usr/bin/env python3
"""Build and run the top-level test suite of Nuthatch-NPU.

Each configuration (nh_npu_smallcell, nh_npu_macrocell) is built once with
Verilator through cocotb's Python runner, from the design file list plus every
SystemVerilog checker in dv/assertions, with assertions on, X values randomized
on a fixed seed and two build jobs. Every test module dv/tests/test_*.py (one
pyuvm test each) then runs in its own simulator process on fixed seeds, with a
wall-clock limit. The runner prints one line per test (PASS, FAIL or KNOWN),
a line counting the known failures listed in dv/known_failures.txt, the listed
known failures that now pass, and a closing line 'N passed, N failed', where
failed counts every failure not listed. It exits non-zero when that count is
above zero. A test that crashes, times out, reports no result or cannot be
built is a failure.

A test module selects its configuration with a module-level assignment
CONFIG = "macrocell" (default: smallcell).
"""

import argparse
import ast
import json
import os
import re
import signal
import subprocess
import sys
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
ROOT = DV_DIR.parent
TESTS_DIR = DV_DIR / "tests"
KNOWN_FILE = DV_DIR / "known_failures.txt"
DEFAULT_FILELIST = ROOT / "rtl" / "nh_npu.f"
BUILD_ROOT = ROOT / "build" / "dv"
CONFIGS = ("smallcell", "macrocell")
TOPLEVEL = {cfg: f"nh_npu_{cfg}" for cfg in CONFIGS}
# Fixed seeds: Verilator's initial-state randomization per configuration and the
# cocotb seed per test (derived from the test name, so adding a test changes no
# other test's seed).
VERILATOR_SEED = {"smallcell": 1711, "macrocell": 2903}
DEFAULT_TIMEOUT_S = 420


def parse_filelist(path):
    """Return (sources, include dirs) of a Verilator-style file list."""
    sources = []
    includes = []
    base = ROOT
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            for inc in line[len("+incdir+"):].split("+"):
                if inc:
                    includes.append(str((base / inc).resolve()))
        elif line.startswith("-f "):
            sub_src, sub_inc = parse_filelist(base / line[3:].strip())
            sources += sub_src
            includes += sub_inc
        elif line.startswith("-") or line.startswith("+"):
            continue
        else:
            sources.append(str((base / line).resolve()))
    return sources, includes


def assertion_sources(folder):
    """Every checker, with the bind files last so the checkers they name exist."""
    files = sorted(Path(folder).glob("*.sv"))
    binds = [f for f in files if f.name.endswith("_binds.sv")]
    checkers = [f for f in files if f not in binds]
    return [str(f) for f in checkers + binds]


def test_config(path):
    """CONFIG assignment of a test module, read without importing it."""
    tree = ast.parse(path.read_text())
    for node in tree.body:
        if isinstance(node, ast.Assign):
            for tgt in node.targets:
                if isinstance(tgt, ast.Name) and tgt.id == "CONFIG":
                    if isinstance(node.value, ast.Constant):
                        return str(node.value.value)
    return "smallcell"


def read_known():
    """Known failures: 'test_name reason' per line, '#' starts a comment."""
    known = {}
    if KNOWN_FILE.exists():
        for raw in KNOWN_FILE.read_text().splitlines():
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def build_config(cfg, filelist, assertions, jobs, log_dir, build_root):
    """Build one configuration; return (ok, message)."""
    import cocotb_tools.runner as cr

    cr.MAX_PARALLEL_BUILD_JOBS = jobs
    try:
        sources, includes = parse_filelist(filelist)
    except OSError as err:
        return False, f"file list unreadable: {err}"
    sources += assertion_sources(assertions)
    build_dir = build_root / cfg / "sim_build"
    log_dir.mkdir(parents=True, exist_ok=True)
    log_file = log_dir / "build.log"
    runner = cr.get_runner("verilator")
    args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-j", str(jobs),
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O2",
    ]
    try:
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=TOPLEVEL[cfg],
            build_dir=build_dir,
            build_args=args,
            timescale=("1ps", "1ps"),
            always=True,
            log_file=log_file,
        )
    except (subprocess.CalledProcessError, SystemExit, Exception) as err:  # noqa: BLE001
        return False, f"build failed ({type(err).__name__}); see {log_file}"
    return True, "built"


def child_main(spec):
    """Run one test module in this process (called in a fresh subprocess)."""
    import cocotb_tools.runner as cr

    runner = cr.get_runner("verilator")
    # The runner passes this process's sys.path to the simulator as PYTHONPATH.
    sys.path[0:0] = [str(spec["tests_dir"]), str(DV_DIR)]
    env = {
        "NH_CONFIG": spec["cfg"],
        "PYTHONWARNINGS": "ignore::DeprecationWarning",
        "NH_ROOT": str(ROOT),
    }
    runner.test(
        test_module=spec["module"],
        hdl_toplevel=spec["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=spec["build_dir"],
        test_dir=spec["test_dir"],
        results_xml=spec["results"],
        seed=spec["seed"],
        plusargs=[
            f"+verilator+seed+{spec['vseed']}",
            "+verilator+rand+reset+2",
        ],
        extra_env=env,
        timescale=("1ps", "1ps"),
        log_file=spec["log"],
    )


def results_of(xml_path):
    """(tests, failures) from a cocotb results file, None if unreadable."""
    try:
        text = Path(xml_path).read_text()
    except OSError:
        return None
    cases = re.findall(r"<testcase\b.*?(?:/>|</testcase>)", text, re.S)
    failed = sum(1 for c in cases if "<failure" in c or "<error" in c)
    return len(cases), failed


def result_lines(log_path):
    """Measured results a test printed ('... TARGET: ...' lines)."""
    try:
        text = Path(log_path).read_text(errors="replace")
    except OSError:
        return []
    return [line.strip() for line in text.splitlines() if re.match(r"^[A-Z ]+TARGET: ", line)]


def run_one(spec, timeout_s):
    """Run one test in a subprocess; return (status, seconds, detail)."""
    start = time.time()
    Path(spec["test_dir"]).mkdir(parents=True, exist_ok=True)
    try:
        os.unlink(spec["results"])
    except OSError:
        pass
    cmd = [sys.executable, str(Path(__file__).resolve()), "--child", json.dumps(spec)]
    with open(Path(spec["test_dir"]) / "runner.log", "w") as out:
        proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=timeout_s)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "FAIL", time.time() - start, f"timed out after {timeout_s} s"
    secs = time.time() - start
    res = results_of(spec["results"])
    if res is None:
        return "FAIL", secs, f"no result (exit {proc.returncode}); see {spec['log']}"
    tests, failed = res
    spec["results_lines"] = result_lines(spec["log"])
    if tests == 0:
        return "FAIL", secs, "no test ran"
    if failed or proc.returncode != 0:
        return "FAIL", secs, f"{failed} of {tests} failed; see {spec['log']}"
    return "PASS", secs, ""


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=CONFIGS + ("all",), default="all")
    ap.add_argument("-k", dest="pattern", default=None,
                    help="run only tests whose name contains this pattern")
    ap.add_argument("--jobs", type=int, default=2,
                    help="build jobs and tests run at once (default 2)")
    ap.add_argument("--filelist", default=str(DEFAULT_FILELIST),
                    help="design file list (default rtl/nh_npu.f)")
    ap.add_argument("--tests-dir", default=str(TESTS_DIR))
    ap.add_argument("--build-root", default=str(BUILD_ROOT),
                    help="folder of the builds and test logs (default build/dv)")
    ap.add_argument("--assertions", default=str(DV_DIR / "assertions"),
                    help="folder of the bound checkers (default dv/assertions)")
    ap.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT_S,
                    help="wall-clock limit per test, seconds")
    ap.add_argument("--no-build", action="store_true",
                    help="reuse the existing builds")
    ap.add_argument("--child", default=None, help=argparse.SUPPRESS)
    args = ap.parse_args()

    if args.child is not None:
        child_main(json.loads(args.child))
        return 0

    tests_dir = Path(args.tests_dir).resolve()
    known = read_known()
    tests = []
    for path in sorted(tests_dir.glob("test_*.py")):
        name = path.stem
        if args.pattern and args.pattern not in name:
            continue
        cfg = test_config(path)
        if args.config != "all" and cfg != args.config:
            continue
        tests.append((name, cfg))
    configs = sorted({cfg for _, cfg in tests}, key=CONFIGS.index)

    build_root = Path(args.build_root).resolve()
    built = {}
    for cfg in configs:
        log_dir = build_root / cfg
        if args.no_build and (build_root / cfg / "sim_build" / TOPLEVEL[cfg]).exists():
            built[cfg] = (True, "reused")
        else:
            t0 = time.time()
            built[cfg] = build_config(cfg, args.filelist, args.assertions, args.jobs, log_dir,
                                       build_root)
            print(f"BUILD {cfg}: {built[cfg][1]} ({time.time() - t0:.0f} s)", flush=True)

    specs = []
    for name, cfg in tests:
        test_dir = build_root / cfg / name
        specs.append({
            "module": name,
            "cfg": cfg,
            "toplevel": TOPLEVEL[cfg],
            "tests_dir": str(tests_dir),
            "build_dir": str(build_root / cfg / "sim_build"),
            "test_dir": str(test_dir),
            "results": str(test_dir / "results.xml"),
            "log": str(test_dir / "sim.log"),
            "seed": zlib.crc32(name.encode()) & 0x7FFFFFFF,
            "vseed": VERILATOR_SEED[cfg],
        })

    def job(spec):
        ok, msg = built[spec["cfg"]]
        if not ok:
            return spec, ("FAIL", 0.0, f"cannot build {spec['cfg']}: {msg}")
        return spec, run_one(spec, args.timeout)

    passed = failed = known_failed = 0
    now_passing = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for spec, (status, secs, detail) in pool.map(job, specs):
            name = spec["module"]
            label = status
            if status == "FAIL" and name in known:
                label = "KNOWN"
                known_failed += 1
                detail = f"{detail}; known: {known[name]}"
            elif status == "FAIL":
                failed += 1
            else:
                passed += 1
                if name in known:
                    now_passing.append(name)
            extra = f": {detail}" if detail else ""
            print(f"{label} {spec['cfg']} {name} ({secs:.0f} s){extra}", flush=True)
            for line in spec.get("results_lines", []):
                print(f"    {line}", flush=True)

    print(f"known failures: {known_failed} (listed in dv/known_failures.txt)")
    for name in now_passing:
        print(f"known failure now passes, remove it from dv/known_failures.txt: {name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed > 0 else 0


if __name__ == "__main__":
    sys.exit(main())
