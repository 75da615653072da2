#!/usr/bin/env python3
"""Build and run the whole test suite of Nuthatch-NPU.

The suite has three parts:

* top-level tests, dv/tests/test_*.py, one pyuvm test per module, on the
  configuration wrappers nh_npu_smallcell and nh_npu_macrocell, built once per
  configuration from the design file list plus every checker of dv/assertions;
* unit test benches, dv/tests/unit/<unit>/unit.toml (top level, sources,
  include folders, one parameter table per configuration), each built once per
  configuration it lists, with every test_*.py of its folder;
* the pytest suites dv/model/test_model.py, dv/model/test_fp.py,
  dv/model/test_vec.py, dv/model/test_imp_model.py, dv/model/test_attn_model.py,
  dv/model/test_ext_model.py, dv/model/test_attn_mm_model.py,
  dv/model/test_vec_att_model.py, dv/model/test_attn_compose_model.py,
  dv/model/test_attn_compose_nibble_model.py, dv/model/test_attn_many_model.py,
  dv/model/test_attn_stream_model.py, dv/model/test_int4_model.py,
  dv/model/test_fp8_model.py, dv/model/test_fp8_out_model.py,
  dv/model/test_ecc_model.py, dv/model/test_mass_model.py and
  dv/checks/test_*.py.

A test module names its configurations with a module-level tuple
CONFIGS = ("smallcell", "macrocell") or a single CONFIG = "macrocell";
top-level tests default to smallcell, unit tests to every configuration of
their unit.toml. A module may set TIMEOUT_S, its wall-clock limit in seconds
(default 900, 1,500 for a top-level test on the macrocell), EXPECT_LOG, a
text its simulation log must contain to pass (a checker's self-test names the
assertion it expects to fire), and PLUSARGS, a tuple of plusargs given to
its simulations (a test that corrupts a copy of the lockstep pair on purpose
turns off the checker rule that the copies agree).

A top-level module may also set PARTS, a tuple of part names (or
tuple(SOME_DICT) of a module-level dict literal), and define combine(): its
independent measurements then run as separate simulator processes, one per
part and configuration (same seed, so the same stimulus; NH_PART names the
part and NH_PART_FILE the file for its figures), scheduled like any test
(report line MODULE[PART]), and when every part has ended, the module's
line is its combine step: it fails when a part failed or left no figures,
and otherwise runs combine({part: figures}) in a fresh process, which
prints the module's TARGET lines and returns the failures (dv/env/nh_parts.py).
A part's wall-clock limit is the module's TIMEOUT_S.

A module with PARTS may also set PARTS_OF, the name of another top-level
module whose parts of those names measure what it needs (the same command
from the same seed): the runner then runs those parts once, as parts of the
other module (report line OTHER[PART]), and the module's line is only its
combine step over their figures, run when they have ended, beside the other
module's own. A part shared so is a failure unless every module it serves
lists it in dv/known_failures.txt.

Every build has assertions on, X values randomized on a fixed seed per
configuration, and runs with --jobs make jobs. The macrocell top level is
Verilated hierarchically: each block of dv/env/nh_hier.vlt (the PE pair) is
Verilated and compiled once, as a library that every instance of it uses
(--flat builds it without blocks, every instance in the top model's own
code, as the smallcell top level, the unit benches and every coverage build
are always built).
Unit bench builds compile through ccache when it is on the path
(BUILD_ROOT/ccache, or CCACHE_DIR), so that Verilator's run-time library
is compiled once per set of options; --ccache (the mutant runs) puts every
build through it, Verilated from the root with relative file names.
Each top-level configuration and each unit configuration is built once and
shared by all its tests. Each test runs in its own simulator process on
fixed seeds. Builds run two at a time, the two top levels first and then
the unit benches, each group by its build time plus its longest test,
largest first (the macrocell top level starts at once beside the
smallcell), while the tests of finished builds already run, --jobs at a
time, longest first. Expected times are
those of the previous run, kept in the build folder (a failed run does not
lower a test's expected time: it may have stopped early); where the build
folder has none (a clean clone), those of dv/test_times.txt, which
--save-times writes from a full run (a partial run with --save-times
replaces the lines of the tests that ran to their end and of the builds it
built). A test with no expected time counts as 30 s.

The runner prints one line per test and configuration (PASS, FAIL, or KNOWN
for a failure listed in dv/known_failures.txt), a line counting the listed
known failures that ran and still fail, one line per listed test that now
passes, and a closing line 'N passed, N failed', where failed counts every
failure not listed. It exits non-zero when that count is above zero. A test
that crashes, times out, reports no result or cannot be built is a failure.

Known-failure lines are 'ID reason' or 'ID:CONFIG reason', where ID is the
top-level module name (test_regs), unit/module for a unit test
(dma/test_dma_poison) or the path of a pytest suite (dv/model/test_model.py).

With --coverage (builds and logs in build/coverage unless --build-root says
otherwise), every build that contains RTL is compiled with Verilator's line
and user coverage (--coverage-line --coverage-user, no toggle coverage, the
exclusions of dv/coverage/nh_coverage.vlt), and each of its tests writes
coverage.dat in its test folder. The protocol-checker self-tests, whose
sources hold no RTL, are built and run as usual: they drive the checkers
directly, so their cover points say nothing of the design. After the suite,
dv/coverage/nh_coverage.py merges the data of the tests that passed, per
configuration and for both, and prints the line and branch coverage of each
rtl/ folder and in total against the 90% goal, and the cover points of
dv/assertions hit and not hit. A test that failed, timed out or is a listed
known failure contributes no data. Each coverage build records the SHA-256
of every file under rtl/ before it compiles, and builds that saw different
contents of a file are not merged. In this mode the exit status says whether
the coverage was measured (2 when verilator_coverage is missing, a passing
test left no coverage.dat, the RTL changed between builds or a database
cannot be read), not whether every test passed: the closing line still
counts the failures, and make test is their gate.

With --coverage-in CONFIG (make test-coverage, continuous integration) the
suite runs as make test does, and its exit status counts the failures, but
the builds of that configuration that contain RTL are the coverage builds
described above, used by the tests themselves, so that the coverage comes
from the suite's own run. After the suite the data of those tests are
merged and reported as with --coverage (in BUILD_ROOT/report), and the
totals of lines and branches are checked against the 90% goal. Exit status:
1 when a test failed, plus 2 when the coverage cannot be measured, plus 4
when a total is below the goal; the last line says "coverage (CONFIG): PASS"
or FAIL.
"""

import argparse
import ast
import hashlib
import heapq
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
import tomllib
import zlib
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent
ROOT = DV_DIR.parent
TESTS_DIR = DV_DIR / "tests"
UNIT_DIR = TESTS_DIR / "unit"
PYTEST_SUITES = ("dv/model/test_model.py", "dv/model/test_fp.py", "dv/model/test_vec.py",
                 "dv/model/test_imp_model.py", "dv/model/test_attn_model.py",
                 "dv/model/test_ext_model.py", "dv/model/test_attn_mm_model.py",
                 "dv/model/test_vec_att_model.py", "dv/model/test_attn_compose_model.py",
                 "dv/model/test_attn_compose_nibble_model.py",
                 "dv/model/test_attn_many_model.py", "dv/model/test_attn_stream_model.py",
                 "dv/model/test_int4_model.py",
                 "dv/model/test_fp8_model.py", "dv/model/test_fp8_out_model.py",
                 "dv/model/test_ecc_model.py", "dv/model/test_mass_model.py",
                 "dv/checks/test_*.py")
KNOWN_FILE = DV_DIR / "known_failures.txt"
TIMES_FILE = DV_DIR / "test_times.txt"
# Builds at a time: the macrocell model's build is the longest, and its
# tests the longest, so it starts at once beside the smallcell build.
BUILD_THREADS = 2
DEFAULT_FILELIST = ROOT / "rtl" / "nh_npu.f"
BUILD_ROOT = ROOT / "build" / "dv"
COVERAGE_ROOT = ROOT / "build" / "coverage"
COVERAGE_DIR = DV_DIR / "coverage"
CONFIGS = ("smallcell", "macrocell")
TOPLEVEL = {cfg: f"nh_npu_{cfg}" for cfg in CONFIGS}
# Fixed seeds: Verilator's initial-state randomization per configuration and the
# cocotb seed per test (derived from the test name, so adding a test changes no
# other test's seed).
VERILATOR_SEED = {"smallcell": 1711, "macrocell": 2903}
# Wall-clock guards: they only stop a hung simulation; every test ends on
# its own cycle watchdog first. The smallcell guard leaves room for the
# longest smallcell tests (about 300 s alone) on a machine that is also
# building the macrocell model. The macrocell model (32 vector lanes with
# the function evaluation unit, 256 PE pairs) simulates several times
# slower per cycle than the smallcell: its tests get a longer guard.
DEFAULT_TIMEOUT_S = 900
MACRO_DEFAULT_TIMEOUT_S = 1500
PYTEST_TIMEOUT_S = 300
BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    # Clock-gated registers (nh_cg_reg) simulate as their cycle-equivalent
    # enable registers: Verilator runs every gated clock as a trigger of its
    # own (about 5,600 in the macrocell's MAC array).
    "+define+NH_CG_REG_SIM_ENABLE",
]
TOP_PUBLIC_ARGS = [
    "--no-public-flat-rw",
    str(DV_DIR / "env" / "nh_public.vlt"),
]
# Hierarchical Verilation of the macrocell's top level: the hierarchical
# blocks of dv/env/nh_hier.vlt (the PE pair) are each Verilated and compiled
# once and instantiated by every position that uses them, instead of each of
# the 256 PE pairs being optimized into the top model's code on its own
# (most of that model's C++ and of its Verilation time). Each call into a
# block costs simulation time, so the smallcell (eight pairs) is built
# without blocks; --flat builds the macrocell so too.
HIER_CONFIGS = ("macrocell",)
TOP_HIER_ARGS = [
    "--hierarchical",
    str(DV_DIR / "env" / "nh_hier.vlt"),
    # Without a parameter file Verilator 5.052 does not substitute a
    # parameterized block's library in the top model's Verilation, and
    # flattens the block there as before (see the file's comment).
    "--hierarchical-params-file",
    str(DV_DIR / "env" / "nh_hier_params.vlt"),
]
# Line points (blocks, case items) with the if/else and ?: branch points, and
# the cover property statements; toggle coverage is left off. The bound
# checkers of dv/assertions get no line or branch points
# (nh_coverage_checkers.vlt, before the sources): the report counts those of
# rtl/ and the checkers' cover points only, which stay (doc/coverage.rst).
COVERAGE_ARGS = [
    "--coverage-line",
    "--coverage-user",
    str(COVERAGE_DIR / "nh_coverage_checkers.vlt"),
    str(COVERAGE_DIR / "nh_coverage.vlt"),
]
# C++ of the coverage builds. Each coverage point adds a counter increment, a
# store, to the model's long evaluation functions (about 10,000 lines each),
# and gcc's value numbering (its redundancy elimination at -Os) walks the
# stores before each load it examines, up to 1,000 alias queries per access:
# that walk took most of a coverage build's compile time (doc/coverage.rst,
# "Build time"). A limit of 20 queries leaves every optimization on; the
# counts are the simulation's and do not depend on it. One C++ file per
# compiler run (no output groups) lets the make jobs share the files evenly.
COVERAGE_CXX_ARGS = [
    "-CFLAGS", "--param=sccvn-max-alias-queries-per-access=20",
    "--output-groups", "0",
]


# ---------------------------------------------------------------- discovery
def parse_filelist(path):
    """Return (sources, include dirs) of a Verilator-style file list."""
    sources = []
    includes = []
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            for inc in line[len("+incdir+"):].split("+"):
                if inc:
                    includes.append(str((ROOT / inc).resolve()))
        elif line.startswith("-f "):
            sub_src, sub_inc = parse_filelist(ROOT / line[3:].strip())
            sources += sub_src
            includes += sub_inc
        elif line.startswith("-") or line.startswith("+"):
            continue
        else:
            sources.append(str((ROOT / line).resolve()))
    return sources, includes


def assertion_sources(folder):
    """Every checker, with the bind files last so the checkers they name exist."""
    files = sorted(Path(folder).glob("*.sv"))
    binds = [f for f in files if f.name.endswith("_binds.sv")]
    checkers = [f for f in files if f not in binds]
    return [str(f) for f in checkers + binds]


def module_settings(path):
    """CONFIG, CONFIGS, TIMEOUT_S, EXPECT_LOG, PLUSARGS, PARTS and PARTS_OF assignments
    of a test module, read without importing it (PARTS may also be a tuple()
    of a dict's keys)."""
    found = {}
    for node in ast.parse(path.read_text()).body:
        if not isinstance(node, ast.Assign):
            continue
        for tgt in node.targets:
            if isinstance(tgt, ast.Name) and tgt.id in ("CONFIG", "CONFIGS", "TIMEOUT_S",
                                                         "EXPECT_LOG", "PLUSARGS", "PARTS",
                                                         "PARTS_OF"):
                try:
                    found[tgt.id] = ast.literal_eval(node.value)
                except ValueError:
                    found[tgt.id] = None
                if (tgt.id == "PARTS" and found[tgt.id] is None
                        and isinstance(node.value, ast.Call)
                        and isinstance(node.value.func, ast.Name)
                        and node.value.func.id == "tuple" and len(node.value.args) == 1
                        and isinstance(node.value.args[0], ast.Name)):
                    found[tgt.id] = tuple(dict_keys(path, node.value.args[0].id) or ())
    return found


def dict_keys(path, name):
    """Keys of the module-level dict literal ``name`` of a test module, or
    None."""
    for node in ast.parse(path.read_text()).body:
        if (isinstance(node, ast.Assign) and len(node.targets) == 1
                and isinstance(node.targets[0], ast.Name) and node.targets[0].id == name
                and isinstance(node.value, ast.Dict)):
            try:
                return [ast.literal_eval(k) for k in node.value.keys]
            except ValueError:
                return None
    return None


def test_configs(settings, default):
    """The configurations a module asks for (a list, possibly with names that
    are not configurations: the caller reports those)."""
    if "CONFIGS" in settings:
        value = settings["CONFIGS"]
        return [value] if isinstance(value, str) else list(value or ())
    if "CONFIG" in settings:
        return [settings["CONFIG"]]
    return list(default)


def read_known():
    """Known failures: 'ID[:CONFIG] reason' per line, '#' starts a comment."""
    known = {}
    if KNOWN_FILE.exists():
        for raw in KNOWN_FILE.read_text().splitlines():
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


class Build:
    """One simulator build: a configuration of the top level or of a unit."""

    def __init__(self, key, cfg, toplevel, sources, includes, parameters, build_dir, log_dir):
        self.key = key
        self.cfg = cfg
        self.toplevel = toplevel
        self.sources = sources
        self.includes = includes
        self.parameters = parameters
        self.build_dir = Path(build_dir)
        self.log_dir = Path(log_dir)
        self.secs = 0.0
        self.ok = False
        self.message = "not built"
        self.coverage = False

    def exists(self):
        return (self.build_dir / self.toplevel).exists()


class Item:
    """One line of the report: a test module on one configuration, or a
    pytest suite."""

    def __init__(self, ident, kind, cfg, build=None, spec=None, timeout=DEFAULT_TIMEOUT_S,
                 error=None):
        self.ident = ident
        self.kind = kind
        self.cfg = cfg
        self.build = build
        self.spec = spec
        self.timeout = timeout
        self.error = error
        self.status = None
        self.secs = 0.0
        self.cpu = 0.0
        self.detail = ""
        self.results_lines = []
        # A part of a module with PARTS: its name and the combine items it
        # serves (its module's, and those of modules with PARTS_OF naming
        # it); a combine item: its parts, its module and whether it has been
        # queued.
        self.part = None
        self.parents = []
        self.parts = []
        self.module = None
        self.tests_dir = None
        self.queued = False

    @property
    def label(self):
        return f"{self.ident}:{self.cfg}" if self.cfg else self.ident


def sim_spec(module, cfg, toplevel, tests_dir, build, test_dir):
    return {
        "module": module,
        "cfg": cfg,
        "toplevel": toplevel,
        "tests_dir": str(tests_dir),
        "build_dir": str(build.build_dir),
        "test_dir": str(test_dir),
        "results": str(Path(test_dir) / "results.xml"),
        "log": str(Path(test_dir) / "sim.log"),
        "seed": zlib.crc32(module.encode()) & 0x7FFFFFFF,
        "vseed": VERILATOR_SEED[cfg],
        "coverage": None,
    }


def has_rtl(sources):
    rtl = (ROOT / "rtl").resolve()
    return any(Path(s).resolve().is_relative_to(rtl) for s in sources)


def rtl_digest():
    """SHA-256 of every file under rtl/, as a build is about to read them."""
    return {path.relative_to(ROOT).as_posix(): hashlib.sha256(path.read_bytes()).hexdigest()
            for path in sorted((ROOT / "rtl").rglob("*")) if path.is_file()}


def enable_coverage(builds, items, configs=CONFIGS):
    """Coverage builds for every build with RTL of the configurations
    ``configs``, a coverage file per test of them."""
    for build in builds:
        build.coverage = has_rtl(build.sources) and build.cfg in configs
    for item in items:
        if item.spec is not None and item.build is not None and item.build.coverage:
            item.spec["coverage"] = str(Path(item.spec["test_dir"]) / "coverage.dat")


def discover(args, build_root):
    """(builds, items) of the tests the arguments select."""
    builds = {}
    items = []
    wanted = CONFIGS if args.config == "all" else (args.config,)

    def selected(ident):
        return not args.patterns or any(p in ident for p in args.patterns)

    # Top-level tests.
    tests_dir = Path(args.tests_dir).resolve()
    top_sources = None
    # (module, configuration, part) -> part item; modules whose PARTS_OF
    # names another module, with their settings and timeout, resolved once
    # every selected module has its items.
    part_index = {}
    borrowers = []
    for path in sorted(tests_dir.glob("test_*.py")):
        name = path.stem
        if not selected(name):
            continue
        settings = module_settings(path)
        timeout = int(settings.get("TIMEOUT_S") or DEFAULT_TIMEOUT_S)
        for cfg in test_configs(settings, ("smallcell",)):
            if cfg not in CONFIGS:
                items.append(Item(name, "top", str(cfg), error=f"unknown configuration {cfg!r}"))
                continue
            if cfg not in wanted:
                continue
            key = ("top", cfg)
            if key not in builds:
                if top_sources is None:
                    top_sources = parse_filelist(args.filelist)
                    top_sources = (top_sources[0] + assertion_sources(args.assertions),
                                   top_sources[1])
                builds[key] = Build(key, cfg, TOPLEVEL[cfg], top_sources[0], top_sources[1],
                                    {}, build_root / cfg / "sim_build", build_root / cfg)
            cfg_timeout = timeout
            if cfg == "macrocell" and not settings.get("TIMEOUT_S"):
                cfg_timeout = MACRO_DEFAULT_TIMEOUT_S
            parts = settings.get("PARTS")
            if "PARTS" in settings and (not parts or not all(isinstance(p, str)
                                                             for p in parts)):
                items.append(Item(name, "top", cfg, error=f"PARTS unreadable: {parts!r}"))
                continue
            if parts and settings.get("PARTS_OF"):
                borrowers.append((name, cfg, builds[key], settings))
                continue
            if parts:
                found = part_items(name, cfg, tests_dir, builds[key], build_root, parts,
                                   settings, cfg_timeout)
                for item in found:
                    if item.part is not None:
                        part_index[(name, cfg, item.part)] = item
                items += found
                continue
            spec = sim_spec(name, cfg, TOPLEVEL[cfg], tests_dir, builds[key],
                            build_root / cfg / name)
            spec["expect_log"] = settings.get("EXPECT_LOG")
            spec["plusargs"] = list(settings.get("PLUSARGS") or ())
            items.append(Item(name, "top", cfg, builds[key], spec, cfg_timeout))

    for name, cfg, build, settings in borrowers:
        items += borrowed_parts(name, cfg, tests_dir, build, build_root, settings, part_index,
                                cfg == "macrocell")

    # Unit test benches.
    for toml_path in sorted(UNIT_DIR.glob("*/unit.toml")) if not args.no_units else []:
        unit = toml_path.parent.name
        folder = toml_path.parent
        try:
            desc = tomllib.loads(toml_path.read_text())
            toplevel = desc["toplevel"]
            sources = [str((ROOT / s).resolve()) for s in desc["sources"]]
            includes = [str((ROOT / s).resolve()) for s in desc.get("includes", [])]
            params = desc.get("parameters", {})
        except (OSError, KeyError, tomllib.TOMLDecodeError) as err:
            items.append(Item(f"{unit}/unit.toml", "unit", None,
                              error=f"unreadable: {type(err).__name__} {err}"))
            continue
        unit_cfgs = [c for c in CONFIGS if c in params]
        for path in sorted(folder.glob("test_*.py")):
            ident = f"{unit}/{path.stem}"
            if not selected(ident):
                continue
            settings = module_settings(path)
            timeout = int(settings.get("TIMEOUT_S") or DEFAULT_TIMEOUT_S)
            for cfg in test_configs(settings, unit_cfgs):
                if cfg not in unit_cfgs:
                    items.append(Item(ident, "unit", str(cfg),
                                      error=f"configuration {cfg!r} not in {unit}/unit.toml"))
                    continue
                if cfg not in wanted:
                    continue
                key = (f"unit/{unit}", cfg)
                if key not in builds:
                    base = build_root / "unit" / unit / cfg
                    builds[key] = Build(key, cfg, toplevel, sources, includes, params[cfg],
                                        base / "sim_build", base)
                spec = sim_spec(path.stem, cfg, toplevel, folder, builds[key],
                                build_root / "unit" / unit / cfg / path.stem)
                spec["expect_log"] = settings.get("EXPECT_LOG")
                spec["plusargs"] = list(settings.get("PLUSARGS") or ())
                items.append(Item(ident, "unit", cfg, builds[key], spec, timeout))

    # Pytest suites (no configuration).
    if not args.no_pytest:
        for pattern in PYTEST_SUITES:
            for path in sorted(ROOT.glob(pattern)):
                ident = str(path.relative_to(ROOT))
                if selected(ident):
                    items.append(Item(ident, "pytest", None, timeout=PYTEST_TIMEOUT_S))

    return list(builds.values()), items


def part_items(name, cfg, tests_dir, build, build_root, parts, settings, timeout,
               with_combine=True):
    """One simulator item per part of a module with PARTS (same module seed,
    so the same stimulus; NH_PART names the part) and the module's combine
    item, which runs when every part has ended (without it: the part items
    alone, for a module that another one's PARTS_OF names)."""
    combine = Item(name, "combine", cfg, build, None, PYTEST_TIMEOUT_S)
    combine.spec_dir = build_root / cfg / name
    combine.module = name
    combine.tests_dir = tests_dir
    found = []
    for part in parts:
        spec = sim_spec(name, cfg, TOPLEVEL[cfg], tests_dir, build,
                        build_root / cfg / name / part)
        spec["expect_log"] = settings.get("EXPECT_LOG")
        spec["plusargs"] = list(settings.get("PLUSARGS") or ())
        spec["part"] = part
        spec["part_file"] = str(build_root / cfg / name / part / "part.json")
        item = Item(f"{name}[{part}]", "top", cfg, build, spec, timeout)
        item.part = part
        if with_combine:
            item.parents.append(combine)
        combine.parts.append(item)
        found.append(item)
    return found + [combine] if with_combine else found


def borrowed_parts(name, cfg, tests_dir, build, build_root, settings, part_index, macro):
    """The combine item of a module whose PARTS_OF names another module,
    over that module's parts of the same names (created here, without the
    other module's combine item, when it is not selected), and those new
    part items."""
    other = settings["PARTS_OF"]
    parts = settings["PARTS"]
    path = tests_dir / f"{other}.py"
    if not isinstance(other, str) or not path.is_file():
        return [Item(name, "top", cfg, error=f"PARTS_OF names no test module: {other!r}")]
    other_settings = module_settings(path)
    missing = [p for p in parts if p not in (other_settings.get("PARTS") or ())]
    if missing:
        return [Item(name, "top", cfg, error=f"{other} has no part(s) {', '.join(missing)}")]
    if cfg not in test_configs(other_settings, ("smallcell",)):
        return [Item(name, "top", cfg, error=f"{other} does not run on {cfg}")]
    new = []
    if any((other, cfg, p) not in part_index for p in parts):
        timeout = int(other_settings.get("TIMEOUT_S") or DEFAULT_TIMEOUT_S)
        if macro and not other_settings.get("TIMEOUT_S"):
            timeout = MACRO_DEFAULT_TIMEOUT_S
        wanted = tuple(p for p in parts if (other, cfg, p) not in part_index)
        for item in part_items(other, cfg, tests_dir, build, build_root, wanted,
                               other_settings, timeout, with_combine=False):
            part_index[(other, cfg, item.part)] = item
            new.append(item)
    combine = Item(name, "combine", cfg, build, None, PYTEST_TIMEOUT_S)
    combine.spec_dir = build_root / cfg / name
    combine.module = name
    combine.tests_dir = tests_dir
    for part in parts:
        item = part_index[(other, cfg, part)]
        item.parents.append(combine)
        combine.parts.append(item)
    return new + [combine]


def build_order(builds, items, durations):
    """The two top-level builds first (they hold most tests and the longest
    ones), then the unit builds; within each, by the expected chain, longest
    first: the build's own time plus its longest test, so that the build
    whose tests end last starts first and the tail of the run is the tests
    of small builds. Without expected times the smallcell top level comes
    first (most tests start early)."""
    longest = {}
    for item in items:
        if item.build is not None:
            t = durations.get(item.label, 0.0)
            longest[id(item.build)] = max(longest.get(id(item.build), 0.0), t)

    def key(b):
        chain = durations.get(f"build:{b.key[0]}:{b.cfg}", 0.0) + longest.get(id(b), 0.0)
        first = b.key == ("top", CONFIGS[0])
        return (b.key[0] != "top", -chain, not first, b.key[0], b.cfg)
    return sorted(builds, key=key)


def read_times(path):
    """Expected CPU seconds per test label and build ('LABEL SECONDS' per
    line, '#' starts a comment)."""
    times = {}
    try:
        text = Path(path).read_text()
    except OSError:
        return times
    for raw in text.splitlines():
        line = raw.split("#")[0].strip()
        if not line:
            continue
        label, _, secs = line.rpartition(" ")
        try:
            times[label.strip()] = float(secs)
        except ValueError:
            continue
    return times


def write_times(path, durations):
    """dv/test_times.txt from the durations of a run."""
    lines = ["# Expected times of the suite: CPU seconds of each test (MODULE:CONFIG,",
             "# unit/MODULE:CONFIG or the pytest suite's path) and wall seconds of each",
             "# build (build:KIND:CONFIG), written by",
             "# 'python3 dv/run_tests.py --config all --save-times' from a full run; a",
             "# run with -k or one configuration and --save-times replaces the lines of",
             "# the tests that ran to their end and of the builds it built.",
             "# The runner orders builds and tests by them on a clean clone (a build",
             "# folder's durations.json takes precedence); they change no result."]
    for label in sorted(durations):
        lines.append(f"{label} {durations[label]:.1f}")
    Path(path).write_text("\n".join(lines) + "\n")


# ---------------------------------------------------------------- building
def root_relative(path):
    """``path`` relative to the repository root when it lies under it."""
    resolved = Path(path).resolve()
    try:
        return resolved.relative_to(ROOT).as_posix()
    except ValueError:
        return str(resolved)


def shared_sources(build, args):
    """(sources, includes, build arguments) of a build whose C++ is to be
    shared between copies of the repository: every source and include folder
    under the root is named relative to it in a file list, and every file
    argument under the root likewise. Verilator writes the file names into
    the generated code (assertion and $stop messages), so only then is the
    C++ of an unchanged module the same in two copies."""
    names = [f"+incdir+{root_relative(i)}" for i in build.includes]
    names += [root_relative(s) for s in build.sources]
    file_list = build.log_dir / "sources.f"
    file_list.write_text("\n".join(names) + "\n")
    rel_args = [root_relative(a) if Path(a).is_absolute() and Path(a).is_file() else a
                for a in args]
    return [], [], rel_args + ["-f", str(file_list)]


def cache_env(build_root):
    """Environment of a build compiled through ccache (Verilator's makefile
    puts OBJCACHE before each compiler call), or None without ccache. The
    cache is CCACHE_DIR when set (the mutant runs share one), else the build
    root's."""
    if not shutil.which("ccache"):
        return None
    return {"OBJCACHE": "ccache",
            "CCACHE_DIR": os.environ.get("CCACHE_DIR") or str(Path(build_root) / "ccache")}


def build_one(build, jobs, flat=False, ccache=False, build_root=BUILD_ROOT):
    """Build one configuration; sets build.ok and build.message.

    Unit benches compile through ccache when it is on the path: the
    Verilator run-time library (verilated.cpp and its companions, about 37 s
    of CPU per build) is then compiled once per set of options for all of
    them. With ``ccache`` (the mutant runs) every build does, Verilated from
    the repository root with relative file names and one C++ file per
    compiler run (no output groups), and compiled at -O1: another copy of
    the repository whose RTL differs in one module then compiles only the
    files that module changed."""
    import cocotb_tools.runner as cr

    extra = COVERAGE_ARGS + COVERAGE_CXX_ARGS if build.coverage else []
    if build.key[0] == "top":
        # Only the signals the testbench touches are public (the wrapper,
        # nh_npu_top and the bound protocol checkers): with every signal
        # public, as cocotb's runner asks, the macrocell's symbol table alone
        # is hundreds of megabytes of C++. Unit benches keep every signal
        # public.
        extra = extra + TOP_PUBLIC_ARGS
        if build.cfg in HIER_CONFIGS and not flat and not build.coverage:
            # -j sets the threads of a Verilation and the make jobs, but the
            # block and top-model Verilations that --hierarchical starts
            # are not given it: they get the threads by --verilate-jobs.
            # Coverage builds have no blocks: a block library's coverage
            # counters come out wrong (a smallcell coverage build with the
            # PE pair as a block counted billions of hits on lines of
            # nh_pe_bf16 that the same test never reaches without blocks).
            extra = extra + TOP_HIER_ARGS + ["--verilate-jobs", str(jobs)]
    cr.MAX_PARALLEL_BUILD_JOBS = jobs
    build.log_dir.mkdir(parents=True, exist_ok=True)
    if build.coverage:
        # The RTL this build compiles, so that the report can tell whether
        # every merged build saw the same sources.
        (build.log_dir / "rtl_sources.json").write_text(json.dumps(rtl_digest(), indent=0))
    log_file = build.log_dir / "build.log"
    args = BUILD_ARGS + extra + ["-j", str(jobs)]
    sources, includes, cwd = build.sources, build.includes, None
    if ccache:
        sources, includes, args = shared_sources(build, args + ["--output-groups", "0"])
        cwd = ROOT
    runner = cr.get_runner("verilator")
    env = cache_env(build_root) if ccache or build.key[0] != "top" else None
    if env:
        # The runner copies os.environ into its own environment as build()
        # starts; the cache variables are added to that copy, not to
        # os.environ, which the other build thread's runner reads too.
        set_env = runner._set_env_build

        def set_env_cached():
            set_env()
            runner.env.update(env)

        runner._set_env_build = set_env_cached
    if ccache:
        # The mutant runs compile the evaluation code at -O1 instead of -Os:
        # about a third of the compiler time, at the same test speed on the
        # smallcell (doc/mutants.rst, "Run time"). Added to the make command,
        # it sets only the fast-path files' level (the others stay -O0).
        build_command = runner._build_command

        def build_command_o1():
            return [cmd + ["OPT_FAST=-O1"] if Path(cmd[0]).name == "make" else cmd
                    for cmd in build_command()]

        runner._build_command = build_command_o1
    try:
        runner.build(
            sources=sources,
            includes=includes,
            parameters=build.parameters,
            hdl_toplevel=build.toplevel,
            build_dir=build.build_dir,
            build_args=args,
            timescale=("1ps", "1ps"),
            always=True,
            log_file=log_file,
            cwd=cwd,
        )
    except (subprocess.CalledProcessError, SystemExit, Exception) as err:  # noqa: BLE001
        build.ok, build.message = False, f"build failed ({type(err).__name__}); see {log_file}"
        return
    build.ok, build.message = True, "built"


# ---------------------------------------------------------------- running
def child_main(spec):
    """Run one test module in this process (called in a fresh subprocess)."""
    import cocotb_tools.runner as cr

    runner = cr.get_runner("verilator")
    plusargs = [
        f"+verilator+seed+{spec['vseed']}",
        "+verilator+rand+reset+2",
    ]
    if spec.get("coverage"):
        # Written when the simulation ends (a simulation stopped by an
        # assertion aborts and writes none).
        plusargs.append(f"+verilator+coverage+file+{spec['coverage']}")
    plusargs += [str(p) for p in spec.get("plusargs") or ()]
    # The runner passes this process's sys.path to the simulator as PYTHONPATH.
    sys.path[0:0] = [str(spec["tests_dir"]), str(DV_DIR)]
    env = {
        "NH_CONFIG": spec["cfg"],
        "PYTHONWARNINGS": "ignore::DeprecationWarning",
        "NH_ROOT": str(ROOT),
        # String hashing fixed too, so that set and dict orders (and with
        # them the order in which coroutines start) repeat from run to run.
        "PYTHONHASHSEED": "0",
    }
    if spec.get("part"):
        env["NH_PART"] = spec["part"]
        env["NH_PART_FILE"] = spec["part_file"]
    # cocotb's runner lets this process's environment override extra_env:
    # the same values are set here (and a part's names removed for a run
    # without parts), so that a variable left in the caller's shell cannot
    # change a test's configuration, part or hash seed.
    for name in ("NH_PART", "NH_PART_FILE"):
        os.environ.pop(name, None)
    os.environ.update(env)
    runner.test(
        test_module=spec["module"],
        hdl_toplevel=spec["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=spec["build_dir"],
        test_dir=spec["test_dir"],
        results_xml=spec["results"],
        seed=spec["seed"],
        plusargs=plusargs,
        extra_env=env,
        timescale=("1ps", "1ps"),
        log_file=spec["log"],
    )


def results_of(xml_path):
    """(tests, failures) from a JUnit results file, None if unreadable."""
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


class Children:
    """Process groups of the running tests, killed when the runner is stopped."""

    def __init__(self):
        self.lock = threading.Lock()
        self.pids = set()

    def add(self, pid):
        with self.lock:
            self.pids.add(pid)

    def remove(self, pid):
        with self.lock:
            self.pids.discard(pid)

    def kill_all(self):
        with self.lock:
            for pid in self.pids:
                try:
                    os.killpg(pid, signal.SIGKILL)
                except OSError:
                    pass


CHILDREN = Children()


def run_process(cmd, log_path, timeout_s, cwd=None):
    """Run ``cmd`` in its own process group; return (exit code or None on
    time-out, wall seconds, CPU seconds of the process and its children)."""
    start = time.time()
    with open(log_path, "w") as out:
        proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                start_new_session=True)
        CHILDREN.add(proc.pid)
        code = None
        try:
            while True:
                pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
                if pid:
                    code = os.waitstatus_to_exitcode(status)
                    break
                if time.time() - start > timeout_s:
                    os.killpg(proc.pid, signal.SIGKILL)
                    _, _, usage = os.wait4(proc.pid, 0)
                    break
                time.sleep(0.1)
        finally:
            # Reaped here, so the Popen object must not wait for it again.
            proc.returncode = -1 if code is None else code
            CHILDREN.remove(proc.pid)
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def run_sim(item):
    spec = item.spec
    test_dir = Path(spec["test_dir"])
    test_dir.mkdir(parents=True, exist_ok=True)
    for stale in (spec["results"], spec.get("coverage"), spec.get("part_file")):
        try:
            if stale:
                os.unlink(stale)
        except OSError:
            pass
    cmd = [sys.executable, str(Path(__file__).resolve()), "--child", json.dumps(spec)]
    code, item.secs, item.cpu = run_process(cmd, test_dir / "runner.log", item.timeout)
    if code is None:
        return "FAIL", f"timed out after {item.timeout} s; see {spec['log']}"
    res = results_of(spec["results"])
    item.results_lines = result_lines(spec["log"])
    if res is None:
        return "FAIL", f"no result (exit {code}); see {spec['log']}"
    tests, failed = res
    if tests == 0:
        return "FAIL", "no test ran"
    expect = spec.get("expect_log")
    if expect:
        # A test that expects the simulator to stop (a checker firing) passes
        # when cocotb counts it as passed and the log holds the expected text;
        # the simulator's exit code is then that of the stop.
        try:
            text = Path(spec["log"]).read_text(errors="replace")
        except OSError:
            text = ""
        if failed:
            return "FAIL", f"{failed} of {tests} failed; see {spec['log']}"
        if expect not in text:
            return "FAIL", f"'{expect}' not in the log; see {spec['log']}"
        return "PASS", ""
    if failed or code != 0:
        return "FAIL", f"{failed} of {tests} failed; see {spec['log']}"
    return "PASS", ""


def run_pytest(item, build_root):
    out_dir = build_root / "pytest" / Path(item.ident).with_suffix("").as_posix().replace("/", "_")
    out_dir.mkdir(parents=True, exist_ok=True)
    xml = out_dir / "results.xml"
    try:
        os.unlink(xml)
    except OSError:
        pass
    log = out_dir / "pytest.log"
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
           f"--junitxml={xml}", str(ROOT / item.ident)]
    code, item.secs, item.cpu = run_process(cmd, log, item.timeout, cwd=str(ROOT))
    if code is None:
        return "FAIL", f"timed out after {item.timeout} s; see {log}"
    res = results_of(xml)
    if res is None:
        return "FAIL", f"no result (exit {code}); see {log}"
    tests, failed = res
    if tests == 0:
        return "FAIL", f"no test ran; see {log}"
    if failed or code != 0:
        return "FAIL", f"{failed} of {tests} failed; see {log}"
    return "PASS", f"{tests} tests"


def run_combine(item):
    """The combine step of a module with PARTS: every part must have passed
    and left its figures; the module's combine() then decides."""
    failed = [p.part for p in item.parts if p.status != "PASS"]
    if failed:
        return "FAIL", f"part(s) {', '.join(failed)} did not pass"
    missing = [p.part for p in item.parts if not Path(p.spec["part_file"]).is_file()]
    if missing:
        return "FAIL", f"part(s) {', '.join(missing)} left no figures"
    out_dir = Path(item.spec_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    result = out_dir / "combine.json"
    try:
        os.unlink(result)
    except OSError:
        pass
    job = {"module": item.module, "tests_dir": str(item.tests_dir), "cfg": item.cfg,
           "parts": {p.part: p.spec["part_file"] for p in item.parts},
           "result": str(result)}
    log = out_dir / "combine.log"
    cmd = [sys.executable, str(Path(__file__).resolve()), "--combine", json.dumps(job)]
    code, item.secs, item.cpu = run_process(cmd, log, item.timeout, cwd=str(ROOT))
    item.results_lines = result_lines(log)
    if code is None:
        return "FAIL", f"combine timed out after {item.timeout} s; see {log}"
    try:
        failures = json.loads(result.read_text())["failures"]
    except (OSError, ValueError, KeyError, TypeError):
        return "FAIL", f"combine left no result (exit {code}); see {log}"
    if failures or code != 0:
        return "FAIL", f"{'; '.join(failures) or 'combine failed'}; see {log}"
    return "PASS", f"{len(item.parts)} parts"


def combine_main(job):
    """Run a module's combine() on its parts' figures (called in a fresh
    subprocess); writes {"failures": [...]} to the result file."""
    sys.path[0:0] = [str(job["tests_dir"]), str(DV_DIR)]
    os.environ["NH_CONFIG"] = job["cfg"]
    import importlib

    from env import nh_parts

    module = importlib.import_module(job["module"])
    figures = nh_parts.read(job["parts"])
    missing = [p for p in module.PARTS if p not in figures]
    if missing:
        failures = [f"no figures of part(s) {', '.join(missing)}"]
    else:
        failures = [str(f) for f in module.combine(figures)]
    for f in failures:
        print(f"combine: {f}")
    Path(job["result"]).write_text(json.dumps({"failures": failures}))


def run_item(item, build_root):
    if item.error:
        return "FAIL", item.error
    if item.kind == "pytest":
        return run_pytest(item, build_root)
    if item.kind == "combine":
        return run_combine(item)
    if not item.build.ok:
        return "FAIL", f"cannot build {item.build.key[0]} {item.cfg}: {item.build.message}"
    return run_sim(item)


class Scheduler:
    """Builds in order on one thread; tests on ``jobs`` worker threads, each
    test once its build is done, the longest expected first."""

    def __init__(self, builds, items, args, build_root, durations, report):
        self.builds = builds
        self.items = items
        self.args = args
        self.build_root = build_root
        self.durations = durations
        self.report = report
        self.cond = threading.Condition()
        self.ready = []
        self.waiting = len(items)
        self.seq = 0

    def _push(self, item):
        expected = self.durations.get(item.label, 30.0)
        if item.kind == "combine":
            # Ready only when its parts have ended: first in line then.
            expected = float("inf")
        heapq.heappush(self.ready, (-expected, self.seq, item))
        self.seq += 1

    def _release(self, build):
        with self.cond:
            for item in self.items:
                if item.build is build and item.kind != "combine":
                    self._push(item)
            self.cond.notify_all()

    def _build_loop(self, pending, lock):
        while True:
            with lock:
                if not pending:
                    return
                build = pending.pop(0)
            try:
                if self.args.no_build and build.exists():
                    build.ok, build.message = True, "reused"
                else:
                    t0 = time.time()
                    build_one(build, self.args.jobs, self.args.flat, self.args.ccache,
                              self.build_root)
                    build.secs = time.time() - t0
                    self.report(f"BUILD {build.key[0]} {build.cfg}: {build.message} "
                                f"({build.secs:.0f} s)")
            finally:
                # Whatever happened, its tests are released so that none
                # waits forever (a build that did not finish is reported as
                # not built).
                self._release(build)

    def _worker(self):
        while True:
            with self.cond:
                while not self.ready and self.waiting > 0:
                    self.cond.wait()
                if self.waiting == 0:
                    return
                _, _, item = heapq.heappop(self.ready)
                self.waiting -= 1
            item.status, item.detail = run_item(item, self.build_root)
            self.report(item)
            with self.cond:
                # A module's combine step runs once every part has ended
                # (passed or not: it reports the failed ones), queued once
                # (two parts may end at the same time).
                for parent in item.parents:
                    if not parent.queued and all(p.status is not None for p in parent.parts):
                        parent.queued = True
                        self._push(parent)
                self.cond.notify_all()

    def run(self):
        with self.cond:
            for item in self.items:
                if item.build is None:
                    self._push(item)
        workers = [threading.Thread(target=self._worker, daemon=True)
                   for _ in range(max(1, self.args.jobs))]
        pending = list(self.builds)
        lock = threading.Lock()
        builders = [threading.Thread(target=self._build_loop, args=(pending, lock), daemon=True)
                    for _ in range(BUILD_THREADS)]
        for b in builders:
            b.start()
        for w in workers:
            w.start()
        for b in builders:
            b.join()
        # Continuous integration starts the macrocell elaboration beside the
        # remaining tests once no build is running (.ci/run).
        built = sum(1 for b in self.builds if b.ok)
        self.report(f"BUILDS done: {built} of {len(self.builds)} built")
        for w in workers:
            w.join()


# ---------------------------------------------------------------- main
def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--config", choices=CONFIGS + ("all",), default="all")
    ap.add_argument("-k", dest="patterns", action="append", default=None,
                    help="run only tests whose name (unit/module for unit tests, the path "
                    "for pytest suites) contains this pattern; may be given more than "
                    "once (a test is run when its name contains any of them)")
    ap.add_argument("--jobs", type=int, default=2,
                    help="make jobs per build and tests run at once (default 2)")
    ap.add_argument("--filelist", default=str(DEFAULT_FILELIST),
                    help="design file list (default rtl/nh_npu.f)")
    ap.add_argument("--tests-dir", default=str(TESTS_DIR),
                    help="folder of the top-level tests (default dv/tests)")
    ap.add_argument("--build-root", default=None,
                    help="folder of the builds and test logs (default build/dv, "
                    "build/coverage with --coverage)")
    ap.add_argument("--assertions", default=str(DV_DIR / "assertions"),
                    help="folder of the bound checkers of the top level (default dv/assertions)")
    ap.add_argument("--no-build", action="store_true",
                    help="reuse the existing builds where they exist")
    ap.add_argument("--build-only", action="store_true",
                    help="build what the selected tests need (one build at a time, --jobs "
                    "make jobs) and run no test: a large build under a memory lock, its "
                    "tests later with --no-build; exit status 1 when a build failed")
    ap.add_argument("--flat", action="store_true",
                    help="build the macrocell top level without hierarchical Verilation "
                    "(dv/env/nh_hier.vlt)")
    ap.add_argument("--ccache", action="store_true",
                    help="Verilate from the repository root with relative file names and "
                    "compile every build through ccache (CCACHE_DIR, default BUILD_ROOT/"
                    "ccache) at -O1, so that copies of the repository share the objects "
                    "of unchanged files (the mutant runs); without ccache on the path the "
                    "builds compile without it (unit benches use ccache without this "
                    "option)")
    ap.add_argument("--no-units", action="store_true", help="leave out the unit test benches")
    ap.add_argument("--no-pytest", action="store_true", help="leave out the pytest suites")
    ap.add_argument("--coverage", action="store_true",
                    help="build with line and user coverage, then merge and print the line, "
                    "branch and cover-point coverage; the exit status then says only whether "
                    "the coverage could be measured")
    ap.add_argument("--coverage-in", action="append", choices=CONFIGS, default=None,
                    help="the suite as without it (its exit status counts the failures), "
                    "but the builds of this configuration (top level and unit benches) are "
                    "coverage builds, used by their tests, so the coverage comes from the "
                    "suite's own run; after it the coverage of those tests is merged, "
                    "printed and checked against the 90%% goal of lines and branches "
                    "(exit status: 1 for failed tests, plus 2 when the coverage cannot be "
                    "measured, plus 4 when a total is below the goal); may be repeated")
    ap.add_argument("--save-times", action="store_true",
                    help="after a full run (--config all, no -k), write its CPU times to "
                    "dv/test_times.txt, the expected times of a clean clone; after a "
                    "partial run, replace the lines of the tests that passed or failed "
                    "as listed in dv/known_failures.txt and of the builds it built")
    ap.add_argument("--child", default=None, help=argparse.SUPPRESS)
    ap.add_argument("--combine", default=None, help=argparse.SUPPRESS)
    args = ap.parse_args()

    if args.child is not None:
        child_main(json.loads(args.child))
        return 0
    if args.combine is not None:
        combine_main(json.loads(args.combine))
        return 0

    def stop(signum, _frame):
        # A terminated runner (a CI run's overall limit) takes its tests'
        # simulators, each in a session of its own, with it.
        CHILDREN.kill_all()
        os._exit(128 + signum)

    signal.signal(signal.SIGTERM, stop)
    if args.build_root is None:
        args.build_root = str(COVERAGE_ROOT if args.coverage else BUILD_ROOT)
    build_root = Path(args.build_root).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    coverage_tool_error = None
    if args.coverage_in:
        if args.coverage:
            print("--coverage-in and --coverage exclude each other")
            return 2
        sys.path.insert(0, str(COVERAGE_DIR))
        import nh_coverage
        # The suite runs whatever the tool's state: its failures still count.
        try:
            nh_coverage.check_tool()
        except nh_coverage.CoverageError as err:
            coverage_tool_error = str(err)
            print(f"coverage cannot be measured: {err}")
    if args.coverage:
        sys.path.insert(0, str(COVERAGE_DIR))
        import nh_coverage
        # Checked before the suite runs, not after twenty minutes of it.
        try:
            nh_coverage.check_tool()
        except nh_coverage.CoverageError as err:
            print(f"coverage cannot be measured: {err}")
            return 2
    if args.ccache and not shutil.which("ccache"):
        print("ccache is not on PATH: the builds compile without it")
    known = read_known()
    builds, items = discover(args, build_root)
    if args.coverage:
        enable_coverage(builds, items)
    elif args.coverage_in:
        enable_coverage(builds, items, tuple(args.coverage_in))
    durations_file = build_root / "durations.json"
    durations = read_times(TIMES_FILE)
    try:
        durations.update(json.loads(durations_file.read_text()))
    except (OSError, ValueError):
        pass
    # A test without an expected time is started among the shortest; if it
    # is long, it ends the run late. Named here so that its time gets saved.
    unknown = sorted(i.label for i in items if i.kind != "combine" and i.label not in durations)
    if unknown:
        print(f"expected times: {len(unknown)} test(s) without one, counted as 30 s "
              f"(--save-times records them): {', '.join(unknown[:8])}"
              + (", ..." if len(unknown) > 8 else ""), flush=True)

    lock = threading.Lock()
    counts = {"passed": 0, "failed": 0, "known": 0}
    now_passing = []

    def known_reason(item):
        for key in (item.label, item.ident):
            if key in known:
                return key, known[key]
        # A part is a listed failure when every module it serves is listed
        # (a part shared with a module that is not listed must pass).
        found = [known_reason(parent) for parent in item.parents]
        if found and all(key for key, _ in found):
            return found[0]
        return None, None

    def report(entry):
        with lock:
            if isinstance(entry, str):
                print(entry, flush=True)
                return
            item = entry
            key, reason = known_reason(item)
            label = item.status
            detail = item.detail
            if item.status == "FAIL" and key:
                label = "KNOWN"
                counts["known"] += 1
                detail = f"{detail}; known: {reason}"
            elif item.status == "FAIL":
                counts["failed"] += 1
            else:
                counts["passed"] += 1
                if key:
                    now_passing.append(key)
            extra = f": {detail}" if detail else ""
            print(f"{label} {item.cfg or 'pytest'} {item.ident} ({item.secs:.0f} s, CPU "
                  f"{item.cpu:.0f} s){extra}",
                  flush=True)
            for line in item.results_lines:
                print(f"    {line}", flush=True)

    t0 = time.time()
    builds = build_order(builds, items, durations)
    if args.build_only:
        return build_only(builds, args, build_root)
    sched = Scheduler(builds, items, args, build_root, durations, report)
    try:
        sched.run()
    except KeyboardInterrupt:
        CHILDREN.kill_all()
        raise

    # A failed test may have stopped early: its time does not lower the
    # expected one (the next run would start it late, and it may then run
    # to its end).
    ended = {}
    for item in items:
        if item.status is not None and item.secs > 0:
            secs = round(item.cpu or item.secs, 1)
            if item.status != "PASS":
                secs = max(secs, durations.get(item.label, 0.0))
            durations[item.label] = secs
            if item.status == "PASS" or known_reason(item)[0]:
                ended[item.label] = secs
    for build in builds:
        if build.ok and build.secs > 0:
            durations[f"build:{build.key[0]}:{build.cfg}"] = round(build.secs, 1)
            ended[f"build:{build.key[0]}:{build.cfg}"] = round(build.secs, 1)
    try:
        durations_file.write_text(json.dumps(durations, indent=1, sort_keys=True))
    except OSError:
        pass
    if args.save_times and not args.coverage and not args.coverage_in:
        if not args.patterns and args.config == "all":
            write_times(TIMES_FILE, durations)
        else:
            saved = read_times(TIMES_FILE)
            saved.update(ended)
            write_times(TIMES_FILE, saved)

    idents = {i.ident for i in items} | {i.label for i in items}
    print(f"known failures: {counts['known']} (listed in dv/known_failures.txt, run and "
          "still failing)")
    for key in sorted(set(now_passing)):
        print(f"known failure now passes, remove it from dv/known_failures.txt: {key}")
    if not args.patterns and args.config == "all":
        all_ids = idents
        for key in sorted(known):
            if key not in all_ids:
                print(f"dv/known_failures.txt names no test of the suite: {key}")
    # CPU seconds of every process the runner started: the builds' compilers
    # and the tests' simulators (a measure that does not depend on the load
    # of the machine; divided by the cores it estimates the suite's time).
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu_all = children.ru_utime + children.ru_stime
    cpu_tests = sum(i.cpu for i in items)
    print(f"suite time {time.time() - t0:.0f} s with {args.jobs} jobs; CPU {cpu_all:.0f} s "
          f"(builds {cpu_all - cpu_tests:.0f} s, tests {cpu_tests:.0f} s)")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    if args.coverage:
        return coverage_report(items, build_root, nh_coverage)
    rc = 1 if counts["failed"] > 0 else 0
    if args.coverage_in:
        if coverage_tool_error is not None:
            print(f"coverage: FAIL (cannot be measured: {coverage_tool_error})")
            return rc | 2
        results = {}
        cov_rc = coverage_report(items, build_root, nh_coverage, results)
        if cov_rc:
            print("coverage: FAIL (cannot be measured, see above)")
            return rc | 2
        # Every configuration asked for must have a report; the checked one
        # is all of them merged.
        want = "both" if len(set(args.coverage_in)) > 1 else args.coverage_in[0]
        missing = [c for c in set(args.coverage_in) | {want} if c not in results]
        if missing:
            print(f"coverage: FAIL (no report of {', '.join(sorted(missing))})")
            return rc | 2
        failures = nh_coverage.goal_failures(results[want])
        for f in failures:
            print(f"coverage: {f}")
        print(f"coverage ({want}): {'FAIL' if failures else 'PASS'}")
        return rc | (4 if failures else 0)
    return rc


def build_only(builds, args, build_root):
    """--build-only: each build in turn; a line per build with its wall and
    compiler CPU seconds; 1 when one failed."""
    failed = 0
    for build in builds:
        before = resource.getrusage(resource.RUSAGE_CHILDREN)
        t0 = time.time()
        build_one(build, args.jobs, args.flat, args.ccache, build_root)
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = (after.ru_utime + after.ru_stime) - (before.ru_utime + before.ru_stime)
        print(f"BUILD {build.key[0]} {build.cfg}: {build.message} ({time.time() - t0:.0f} s, "
              f"CPU {cpu:.0f} s)", flush=True)
        failed += not build.ok
    return 1 if failed else 0


def coverage_report(items, build_root, nh_coverage, results=None):
    """Merge the coverage of the passing tests and print it; 0 when the
    coverage was measured, 2 when it could not be. ``results`` (a dict), when
    given, receives the Result of each data set reported."""
    sets = {cfg: ([], []) for cfg in CONFIGS}
    missing = []
    left_out = []
    digests = {}
    for item in items:
        path = item.spec.get("coverage") if item.spec else None
        if not path:
            continue
        if item.status != "PASS":
            left_out.append(item.label)
            continue
        if not Path(path).is_file():
            # A test that passes by stopping the simulation on a checker
            # (EXPECT_LOG) ends in an abort, which writes no data.
            if not item.spec.get("expect_log"):
                missing.append(item.label)
            continue
        sets[item.cfg][0].append(path)
        if item.kind == "top":
            sets[item.cfg][1].append(path)
        digests[f"{item.build.key[0]} {item.cfg}"] = item.build.log_dir / "rtl_sources.json"
    print(f"coverage: data of {sum(len(v[0]) for v in sets.values())} passing test runs; "
          f"{len(left_out)} failing test runs left out"
          + (f" ({', '.join(sorted(left_out))})" if left_out else ""))
    if missing:
        print(f"coverage cannot be measured: no coverage.dat from {', '.join(missing)}")
        return 2
    try:
        snapshots = {name: json.loads(path.read_text()) for name, path in digests.items()}
        found = nh_coverage.report(sets, build_root / "report", snapshots)
        if results is not None:
            results.update(found)
    except (OSError, ValueError) as err:
        print(f"coverage cannot be measured: unreadable source digest: {err}")
        return 2
    except nh_coverage.CoverageError as err:
        print(f"coverage cannot be measured: {err}")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
