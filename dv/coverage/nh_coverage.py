#!/usr/bin/env python3
"""Merge and report the Verilator coverage of a test-suite run.

dv/run_tests.py --coverage builds every simulator that contains RTL with
--coverage-line and --coverage-user (no toggle coverage), and each test that
passes leaves a coverage.dat; the runner then calls report() with the list of
those files per configuration. This module also runs alone, on the data of
an earlier run:

    python3 dv/coverage/nh_coverage.py --build-root build/coverage

What is measured, per configuration (smallcell, macrocell) and for both
merged, from the coverage points that Verilator puts in the files under rtl/
(--coverage-line; toggle coverage is off):

* lines: the source lines that carry a coverage point (a statement block, an
  if or else arm, a case item, a ?: operator). A line is covered when every
  point on it was hit. This is the figure that verilator_coverage --annotate
  prints as "lines with all attached points covered".
* branches: every point that marks one arm of a decision: both arms of each
  if (an if without else still has its not-taken point) and of each ?:
  operator, each case item including default, and each else-if arm.
  Verilator files the first two as branch points and the others as line
  points; both kinds are counted here.
* cover points: the SystemVerilog cover property statements of the checkers
  in dv/assertions (Verilator's user points, --coverage-user), and which of
  them were hit.

A point is hit when its count is at least one. Points are counted once per
source location: Verilator keeps a separate point per parameterization of a
module (pages such as v_line/nh_dma_rd and v_line/nh_dma_rd__pi5), and those
are folded into one before verilator_coverage reports on them, so that a
source arm counts as covered when any instance of any parameterization ran
it. The counts must equal verilator_coverage's own (--report summary for
the point types, the annotation summary for the lines) on the folded
databases, or the report fails.

The runner records the SHA-256 of every file under rtl/ as each coverage
build starts; builds that compiled different contents of a file cannot be
merged (their points sit at other lines), and the report then fails. A file
that changed after the builds is named, as its annotation no longer lines up.

Exclusions are Verilator coverage_off rules in dv/coverage/nh_coverage.vlt,
each with its reason; an excluded line has no point in the database.

Outputs, under <build root>/report/<smallcell|macrocell|both>/: merged.dat
(every point of the merged runs), rtl.dat (the folded points of rtl/ that
the line and branch figures count), covers.dat (the folded cover points),
rtl.info (rtl.dat as lcov data), annotate/ (each RTL source with its counts;
'%' marks a line none of whose points was hit, '~' a line with some point
not hit), summary.txt (the printed report), points.txt (each cover point
and its count) and inputs.txt (the merged files, to report again).
"""

import argparse
import hashlib
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
ASSERT_DIR = ROOT / "dv" / "assertions"
TOOL = "verilator_coverage"
GOAL_PCT = 90.0
HEADER = "# SystemC::Coverage-3"
KEY_SEP = "\x01"
VAL_SEP = "\x02"
# The verilator_coverage --report summary line of one coverage type, and the
# line figure of its --annotate summary.
SUMMARY_RE = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
ANNOTATE_RE = re.compile(r"lines with all attached points covered\s*:\s*[\d.]+%\s*"
                         r"\(\s*(\d+)\s*/\s*(\d+)\s*\)")
RECORD_RE = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    """The coverage could not be measured (missing tool, data or format)."""


def check_tool():
    """verilator_coverage on the path, of the same release as the verilator
    that builds the simulators (another release may read the data
    differently)."""
    if shutil.which(TOOL) is None:
        raise CoverageError(f"{TOOL} is not on PATH")
    if shutil.which("verilator") is not None:
        versions = []
        for tool in (TOOL, "verilator"):
            proc = subprocess.run([tool, "--version"], capture_output=True, text=True)
            versions.append(" ".join(proc.stdout.split()[:2]))
        if versions[0] != versions[1]:
            raise CoverageError(f"{TOOL} is {versions[0]} but verilator is {versions[1]}")


def run_tool(args):
    cmd = [TOOL] + [str(a) for a in args]
    proc = subprocess.run(cmd, capture_output=True, text=True)
    if proc.returncode != 0:
        raise CoverageError(f"{' '.join(cmd[:3])} ... failed (exit {proc.returncode}): "
                            f"{proc.stderr.strip()[-400:]}")
    return proc.stdout


def merge(inputs, out):
    """Merge coverage databases into one file with verilator_coverage."""
    for path in inputs:
        if not Path(path).is_file():
            raise CoverageError(f"missing coverage data {path}")
    out.parent.mkdir(parents=True, exist_ok=True)
    run_tool(["--write", out] + list(inputs))
    if not out.is_file():
        raise CoverageError(f"{TOOL} wrote no {out}")


def read_points(path):
    """(keys dict, count) of every record of a coverage database."""
    text = Path(path).read_text(errors="strict")
    lines = text.splitlines()
    if not lines or not lines[0].startswith(HEADER):
        raise CoverageError(f"{path}: not a Verilator coverage database")
    points = []
    for num, line in enumerate(lines[1:], start=2):
        if not line or line.startswith("#"):
            continue
        match = RECORD_RE.match(line)
        if not match:
            raise CoverageError(f"{path}:{num}: unparsable record")
        keys = {}
        for field in match.group(1).split(KEY_SEP)[1:]:
            name, sep, value = field.partition(VAL_SEP)
            if not sep:
                raise CoverageError(f"{path}:{num}: unparsable key {field!r}")
            keys[name] = value
        for need in ("f", "l", "t", "page"):
            if need not in keys:
                raise CoverageError(f"{path}:{num}: record without key {need!r}")
        points.append((keys, int(match.group(2))))
    return points


def rel_path(name):
    path = Path(name)
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return path.as_posix()


def fold(points):
    """(RTL line and branch points, dv/assertions cover points), one per
    source location: the page's parameterization suffix is dropped and the
    counts of the folded points are added."""
    rtl = _fold(p for p in points
                if rel_path(p[0]["f"]).startswith("rtl/") and p[0]["t"] in ("line", "branch"))
    covers = _fold(p for p in points
                   if rel_path(p[0]["f"]).startswith("dv/assertions/") and p[0]["t"] == "user")
    return rtl, covers


def _fold(points):
    folded = {}
    order = []
    for keys, count in points:
        page_kind, _, module = keys["page"].partition("/")
        new = dict(keys)
        new["page"] = f"{page_kind}/{module.split('__')[0]}"
        ident = tuple((k, v) for k, v in new.items() if k != "h")
        if ident in folded:
            folded[ident][1] += count
        else:
            folded[ident] = [new, count]
            order.append(ident)
    return [(folded[i][0], folded[i][1]) for i in order]


def write_points(path, points):
    with open(path, "w") as out:
        out.write(HEADER + "\n")
        for keys, count in points:
            fields = "".join(f"{KEY_SEP}{k}{VAL_SEP}{v}" for k, v in keys.items())
            out.write(f"C '{fields}' {count}\n")


def tool_summary(path):
    """{type: (hit, total)} from verilator_coverage --report summary."""
    text = run_tool(["--report", "summary", path])
    found = {}
    for line in text.splitlines():
        if line.strip().startswith("Hierarchy"):
            break
        match = SUMMARY_RE.match(line)
        if match:
            found[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if not found:
        raise CoverageError(f"{TOOL} --report summary printed no figure for {path}")
    return found


def annotate_lines(path, out_dir):
    """(hit, total) source lines from verilator_coverage --annotate."""
    shutil.rmtree(out_dir, ignore_errors=True)
    text = run_tool(["--annotate", out_dir, "--annotate-min", "1", "--annotate-all", path])
    match = ANNOTATE_RE.search(text)
    if not match:
        raise CoverageError(f"{TOOL} --annotate printed no line figure for {path}")
    return int(match.group(1)), int(match.group(2))


def point_lines(keys):
    """The source lines a point is attached to: its statement ranges (key S,
    such as 50-52,56) and its own line, as verilator_coverage attaches them."""
    lines = {int(keys["l"])}
    for part in keys.get("S", "").split(","):
        if part:
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(rel):
    parts = rel.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 else parts[0]


def source_covers():
    """(file, line, label) of every cover property in dv/assertions, so that
    a checker that no build instantiates is listed too."""
    found = []
    for path in sorted(ASSERT_DIR.glob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        label = None
        for num, raw in enumerate(path.read_text().splitlines(), start=1):
            line = raw.split("//")[0]
            match = re.match(r"^\s*(\w+)\s*:\s*(.*)$", line)
            if match and not match.group(2).strip():
                label = match.group(1)
                continue
            if re.search(r"\bcover\s+property\b", line):
                same = re.match(r"^\s*(\w+)\s*:\s*cover\b", line)
                found.append((rel, num, same.group(1) if same else label))
            if line.strip():
                label = None
    return found


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit:>5}/{total:<5}{pct(hit, total):6.1f}%"


FIGURES = ("lines", "branches", "line", "branch")


class Result:
    """The figures of one merged data set: per rtl/ folder, source lines and
    branch arms (the reported figures), and Verilator's line and branch
    point types (to compare with verilator_coverage's own counts)."""

    def __init__(self, name, runs, rtl_points, cover_points):
        self.name = name
        self.runs = runs
        self.units = {}
        self.per_file = {}
        self.covers = {}
        self.files = set()
        line_hit = {}
        for keys, count in cover_points:
            self.covers[(rel_path(keys["f"]), int(keys["l"]))] = (keys.get("o", "?"), count)
        for keys, count in rtl_points:
            rel = rel_path(keys["f"])
            self.files.add(rel)
            unit = self.units.setdefault(unit_of(rel), {f: [0, 0] for f in FIGURES})
            per_file = self.per_file.setdefault(rel, {f: [0, 0] for f in FIGURES})
            kinds = [keys["t"]]
            if keys["t"] == "branch" or keys.get("o") != "block":
                kinds.append("branches")
            for kind in kinds:
                for acc in (unit, per_file):
                    acc[kind][1] += 1
                    acc[kind][0] += 1 if count > 0 else 0
            for line in point_lines(keys):
                where = (rel, line)
                line_hit[where] = line_hit.get(where, True) and count > 0
        for (rel, _), hit in line_hit.items():
            for acc in (self.units[unit_of(rel)], self.per_file[rel]):
                acc["lines"][1] += 1
                acc["lines"][0] += 1 if hit else 0

    def total(self, kind):
        hit = sum(u[kind][0] for u in self.units.values())
        return hit, sum(u[kind][1] for u in self.units.values())

    def cover_total(self):
        return sum(1 for _, c in self.covers.values() if c > 0), len(self.covers)


def analyse(name, inputs, top_inputs, out_dir):
    """Merge, fold, cross-check, annotate; returns (Result, Result of the
    top-level tests alone or None)."""
    if not inputs:
        raise CoverageError(f"{name}: no coverage data to merge")
    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"
    merge(inputs, merged)
    rtl_points, cover_points = fold(read_points(merged))
    if not rtl_points:
        raise CoverageError(f"{name}: the merged data hold no point of {ROOT / 'rtl'} "
                            "(data of another tree?)")
    rtl = out_dir / "rtl.dat"
    covers = out_dir / "covers.dat"
    write_points(rtl, rtl_points)
    write_points(covers, cover_points)
    result = Result(name, len(inputs), rtl_points, cover_points)
    # The counts must be verilator_coverage's own on the folded databases.
    summary = tool_summary(rtl)
    checks = [("line", result.total("line"), summary.get("line", (0, 0))),
              ("branch", result.total("branch"), summary.get("branch", (0, 0))),
              ("lines", result.total("lines"), annotate_lines(rtl, out_dir / "annotate"))]
    if cover_points:
        checks.append(("user", result.cover_total(), tool_summary(covers).get("user", (0, 0))))
    for kind, mine, theirs in checks:
        if tuple(mine) != tuple(theirs):
            raise CoverageError(f"{name}: {kind} {mine[0]}/{mine[1]} counted here but "
                                f"{theirs[0]}/{theirs[1]} by {TOOL}")
    run_tool(["--write-info", out_dir / "rtl.info", rtl])
    top = None
    if top_inputs and len(top_inputs) != len(inputs):
        top_merged = out_dir / "top_merged.dat"
        merge(top_inputs, top_merged)
        top = Result(name, len(top_inputs), *fold(read_points(top_merged)))
    elif top_inputs:
        top = result
    return result, top


def table(result, top, listed):
    """The report lines of one data set."""
    out = [f"coverage {result.name}: {result.runs} passing test runs merged; goal "
           f"{GOAL_PCT:.0f}% of the lines and of the branches of rtl/ (checked by "
           "run_tests.py --coverage-in, not by make coverage)"]
    cols = ["lines", "branches"] + (["lines, top", "branches, top"] if top else [])
    out.append(f"  {'folder':<13}" + "".join(f" {c:<18}" for c in cols))
    for unit in sorted(result.units) + ["total"]:
        text = f"  {unit:<13}"
        for res in [result] + ([top] if top else []):
            for kind in ("lines", "branches"):
                if unit == "total":
                    text += " " + figure(*res.total(kind))
                elif unit in res.units:
                    text += " " + figure(*res.units[unit][kind])
                else:
                    text += f" {'-':<18}"
        out.append(text)
    if top:
        out.append(f"  (top: the {top.runs} top-level test runs alone, without the unit "
                   "test benches)")
    for kind in ("lines", "branches"):
        hit, total = result.total(kind)
        verdict = "meets" if pct(hit, total) >= GOAL_PCT else "is below"
        out.append(f"  {kind}: {pct(hit, total):.1f}% measured, {verdict} the "
                   f"{GOAL_PCT:.0f}% goal")
    # Files (modules) under the goal in either figure, with both figures.
    low = [rel for rel in sorted(result.per_file)
           if any(result.per_file[rel][k][1] and pct(*result.per_file[rel][k]) < GOAL_PCT
                  for k in ("lines", "branches"))]
    out.append(f"  rtl files below the {GOAL_PCT:.0f}% goal in lines or branches: {len(low)}")
    for rel in low:
        out.append(f"    {rel:<36} lines {figure(*result.per_file[rel]['lines'])}  "
                   f"branches {figure(*result.per_file[rel]['branches'])}")
    line_pts = result.total("line")
    branch_pts = result.total("branch")
    out.append(f"  the same points as Verilator files them: line points {line_pts[0]}/"
               f"{line_pts[1]} (blocks, case items, else-if arms), branch points "
               f"{branch_pts[0]}/{branch_pts[1]} (if/else and ?: arms)")
    hit, total = result.cover_total()
    absent = [c for c in listed if (c[0], c[1]) not in result.covers]
    out.append(f"  cover points: {hit} of {total} hit, {total - hit} not hit; "
               + (f"{len(absent)} of the {len(listed)} of dv/assertions in no build"
                  if absent else f"all {len(listed)} of dv/assertions are in a build"))
    for (rel, line), (label, count) in sorted(result.covers.items()):
        if count == 0:
            out.append(f"    not hit: {Path(rel).stem}.{label} ({rel}:{line})")
    for rel, line, label in absent:
        out.append(f"    in no build: {Path(rel).stem}.{label} ({rel}:{line})")
    # A file without a point is in neither figure: only continuous assignments
    # without ?:, or a module that no build of the set instantiates.
    bare = sorted(rel_path(f) for f in (ROOT / "rtl").rglob("*.v*")
                  if rel_path(f) not in result.files)
    out.append(f"  rtl files with no coverage point (in neither figure): {len(bare)}")
    for rel in bare:
        out.append(f"    {rel}")
    return out


def agreed_sources(snapshots):
    """One digest of rtl/ from the digests of the merged builds; the builds
    must have compiled the same contents of every file, or their points
    (placed by line and column) would mix two revisions of a source."""
    agreed = {}
    differ = set()
    for digest in snapshots.values():
        for rel, sha in digest.items():
            if agreed.setdefault(rel, sha) != sha:
                differ.add(rel)
    if differ:
        raise CoverageError("the RTL changed between the builds of the run, so their points "
                            f"do not match: {', '.join(sorted(differ))}")
    return agreed


def edited_since(agreed):
    """rtl files whose contents differ from those the builds compiled."""
    edited = []
    for rel, sha in sorted(agreed.items()):
        path = ROOT / rel
        if not path.is_file() or hashlib.sha256(path.read_bytes()).hexdigest() != sha:
            edited.append(rel)
    return edited


def report(sets, out_root, snapshots=None, emit=print):
    """sets: {name: (inputs, top-level inputs)}; snapshots: {build: {rtl
    file: SHA-256}} of the builds that made the inputs, or None when not
    known. Prints and writes the report of each set and of all sets merged.
    Returns {set name: Result} of every data set reported ("both" for all
    sets merged when there are several). Raises CoverageError."""
    check_tool()
    listed = source_covers()
    out_root = Path(out_root)
    out_root.mkdir(parents=True, exist_ok=True)
    digest_file = out_root / "rtl_sources.json"
    if snapshots is not None:
        agreed = agreed_sources(snapshots)
        digest_file.write_text(json.dumps(agreed, indent=0))
    elif digest_file.is_file():
        agreed = json.loads(digest_file.read_text())
    else:
        agreed = None
    all_inputs = []
    all_top = []
    order = [n for n in sets if sets[n][0]]
    if not order:
        raise CoverageError("no coverage data: no test with coverage passed")
    for name in order:
        all_inputs += sets[name][0]
        all_top += sets[name][1]
    jobs = [(n, sets[n][0], sets[n][1]) for n in order]
    if len(order) > 1:
        jobs.append(("both", all_inputs, all_top))
    # The annotation reads the sources as they are now: a source edited after
    # the run no longer lines up with the counts of its points.
    if agreed is None:
        emit("coverage: no digest of the compiled RTL; the annotation is not checked "
             "against the sources")
    else:
        edited = edited_since(agreed)
        if edited:
            emit(f"coverage: {len(edited)} rtl files changed since the coverage builds; "
                 f"their annotation does not line up: {', '.join(edited)}")
    results = {}
    for name, inputs, top_inputs in jobs:
        out_dir = out_root / name
        # The input list, so that this report can be rebuilt from the same data.
        out_dir.mkdir(parents=True, exist_ok=True)
        (out_dir / "inputs.txt").write_text(
            "".join(f"{'top' if p in top_inputs else 'unit'} {p}\n" for p in inputs))
        result, top = analyse(name, inputs, top_inputs, out_dir)
        results[name] = result
        lines = table(result, top, listed)
        (out_dir / "summary.txt").write_text("\n".join(lines) + "\n")
        (out_dir / "points.txt").write_text("".join(
            f"{count} {Path(rel).stem}.{label} {rel}:{line}\n"
            for (rel, line), (label, count) in sorted(result.covers.items())))
        for line in lines:
            emit(line)
        emit(f"  annotated sources: {out_dir / 'annotate'}")
    return results


def goal_failures(result):
    """The figures of ``result`` below the goal (the total of lines and of
    branches of rtl/), as messages; empty when both meet it."""
    failures = []
    for kind in ("lines", "branches"):
        hit, total = result.total(kind)
        if not total:
            failures.append(f"{result.name}: no {kind} of rtl/ measured")
        elif pct(hit, total) < GOAL_PCT:
            failures.append(f"{result.name}: {kind} {pct(hit, total):.1f}% "
                            f"({hit}/{total}), below the {GOAL_PCT:.0f}% goal")
    return failures


def main():
    ap = argparse.ArgumentParser(description="Report the coverage of an earlier "
                                 "dv/run_tests.py --coverage run from its input lists.")
    ap.add_argument("--build-root", default=str(ROOT / "build" / "coverage"))
    args = ap.parse_args()
    out_root = Path(args.build_root).resolve() / "report"
    sets = {}
    for name in ("smallcell", "macrocell"):
        listing = out_root / name / "inputs.txt"
        if listing.is_file():
            inputs = []
            top = []
            for line in listing.read_text().splitlines():
                kind, _, path = line.partition(" ")
                inputs.append(path)
                if kind == "top":
                    top.append(path)
            sets[name] = (inputs, top)
    try:
        report(sets, out_root)
    except CoverageError as err:
        print(f"coverage cannot be measured: {err}")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
