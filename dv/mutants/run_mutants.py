#!/usr/bin/env python3
"""Mutation testing of Nuthatch-NPU: deliberate one-line RTL faults, each
applied to a copy of the design and run against the test that should catch it.

  run_mutants.py list              print every logic line of rtl/**/*.v as
                                   'path:line:text' (the population of the draw)
  run_mutants.py run [IDS...]      apply and run the mutants of mutants.tsv
                                   (all, or the IDS given) and write each
                                   result back into the table
  run_mutants.py check            check that every old text matches exactly
                                   once in the repository's RTL
  run_mutants.py baseline          run every named test once on one unmutated
                                   copy (a test that fails there kills nothing)
  run_mutants.py summary           count the results of the table
  run_mutants.py ci [IDS...]       the continuous-integration form: check that
                                   every mutant in use still applies, run the
                                   IDS given (all in use without IDS), write
                                   nothing back, and fail unless each of them
                                   is killed (or proved equivalent) in this
                                   run and each named test passes on the
                                   unmutated design

For each mutant the repository's rtl/ and dv/ are copied to
build/mutants/<id>/, the old text is replaced by the new text in the copy
(the old text must match exactly one place of the file, whole lines
compared without their indentation; a '\\n' in the table separates lines of
a fragment), and the copy's own dv/run_tests.py builds and runs the one
named test on the named configuration, so that unit test benches, whose
sources are relative to the repository root, read the mutated copy too.

Every build goes through ccache (the runner's --ccache: sources named
relative to the copy's root, one C++ file per compiler run, the cache in
build/mutants/ccache), so a mutant recompiles only the generated files that
its one changed line alters; the rest come from the cache. The cache is
filled by the baseline runs: before the mutants of a build (the smallcell top
level, or one unit bench) start, an unmutated copy builds it once and runs
every test the table names for it (run and ci). A named test that fails
there kills nothing, and run and ci then fail.

Results: 'killed' (the test failed: assertion, checker, scoreboard or the
testbench's cycle watchdog), 'survived' (the test passed), 'build error'
and 'timeout' (the build failed or the wall-clock limit ran out: neither is
a kill), 'line changed' (the old text is no longer in the file), and
'equivalent' for a survivor whose eqy proof dv/mutants/eqy/<id>.eqy shows
the mutant equivalent to the design. 'run' runs every mutant of the table
but those that are 'line changed' or 'waived', unless named on the command
line.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ("id", "file", "old", "new", "kind", "config", "test", "result", "note")
# Wall-clock limit of one mutant (copy, build and test), in seconds. A
# smallcell top-level build at one make job takes 16 minutes on a loaded
# machine and more than 30 under heavier load, so the limit leaves room for
# it; the runner's own per-test limit (TIMEOUT_S of the test module) applies
# inside and is unchanged.
MUTANT_LIMIT_S = 3600
KEEP_RESULTS = ("waived",)
# The compiler cache of every mutant and baseline build: one cache serves all
# copies, so only the C++ files that a mutant's line changes are compiled.
CCACHE_DIR = WORK / "ccache"
# Make jobs of a baseline build (it compiles the whole model into the cache);
# a mutant's build compiles a few files and uses one.
BASE_BUILD_JOBS = 3
# Process groups of the runs in progress (each runner and eqy in a session
# of its own): a terminated script terminates them, and a runner then stops
# its simulators.
RUNNING = set()

# ---------------------------------------------------------------- population
DECL = re.compile(r"^(input|output|inout|parameter|localparam|reg|wire|integer|genvar|real|"
                  r"function|endfunction|task|endtask)\b")
KEYWORD_ONLY = re.compile(r"^(begin|end|else|endcase|generate|endgenerate|endmodule)\b")
INSTANCE = (re.compile(r"^\w+\s*#\s*\($"), re.compile(r"^\)\s*\w+\s*\($"),
            re.compile(r"^\w+\s+\w+\s*\($"))
SIGNAL_NAME = re.compile(r"\b[a-z][a-z0-9_]*\b")
KEYWORDS = re.compile(r"\b(if|else|case|casez|begin|end|assign|default)\b")


def logic_lines(path):
    """(line number, text) of each logic line: a statement, condition, case
    item or continuous assignment (a net declared with an assignment counts)
    that names at least one signal. Left out: comments, blank and
    preprocessor lines, module headers and port lists, declarations,
    begin/end lines, always/for/initial headers, generate conditions
    (labelled g_*), instance headers and port connections, and elaboration
    checks."""
    out = []
    in_comment = False
    in_header = False
    for num, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw
        if in_comment:
            if "*/" not in line:
                continue
            in_comment = False
            line = line.split("*/", 1)[1]
        if "/*" in line:
            pre, post = line.split("/*", 1)
            in_comment = "*/" not in post
            line = pre
        code = line.split("//", 1)[0].strip()
        if not code or code.startswith("`"):
            continue
        if code.startswith("module"):
            in_header = True
        if in_header:
            in_header = not code.endswith(");")
            continue
        if DECL.match(code) and not (code.startswith("wire") and "=" in code):
            continue
        if KEYWORD_ONLY.match(code) and not re.search(r"\bif\b|=", code):
            continue
        if re.match(r"^(always|initial|for)\b", code) or code.startswith("default: begin"):
            continue
        if re.search(r"begin\s*:\s*g_\w+$", code):
            continue
        if re.search(r"\$(fatal|error|display|warning|info)\b", code):
            continue
        if any(p.match(code) for p in INSTANCE) or code.startswith(".") or code in (");", ")"):
            continue
        if not SIGNAL_NAME.search(KEYWORDS.sub("", code)):
            continue
        out.append((num, raw.strip()))
    return out


def cmd_list(_args):
    for path in sorted((ROOT / "rtl").glob("**/*.v")):
        for num, text in logic_lines(path):
            print(f"{path.relative_to(ROOT)}:{num}:{text}")
    return 0


# ---------------------------------------------------------------- table
def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    head = [raw for raw in TABLE.read_text().splitlines() if raw.startswith("#")]
    lines = head + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    tmp = TABLE.with_suffix(".tmp")
    tmp.write_text("\n".join(lines) + "\n")
    tmp.replace(TABLE)


def fragment(text):
    return [part.strip() for part in text.split("\\n")]


def matches(lines, want):
    return [i for i in range(len(lines) - len(want) + 1)
            if [lines[i + j].strip() for j in range(len(want))] == want]


def apply_edit_count(path, old):
    return len(matches(path.read_text().splitlines(), fragment(old)))


def apply_edit(path, old, new):
    """Replace the one run of whole lines equal to ``old`` (indentation
    ignored) by ``new``, keeping the first line's indentation. Returns the
    number of matches of ``old`` (the file is written only when it is 1)."""
    lines = path.read_text().splitlines(keepends=True)
    want = fragment(old)
    hits = matches(lines, want)
    if len(hits) != 1:
        return len(hits)
    i = hits[0]
    indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
    repl = [indent + part + "\n" for part in fragment(new)]
    lines[i:i + len(want)] = repl
    path.write_text("".join(lines))
    return 1


# ---------------------------------------------------------------- running
def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for sub in ("rtl", "dv"):
        shutil.copytree(ROOT / sub, dest / sub, ignore=ignore)


def build_key(row):
    """The build a mutant's test runs on: (configuration, 'top' or the unit)."""
    test = row["test"]
    return row["config"], test.split("/")[0] if "/" in test else "top"


def run_runner(copy, cfg, tests, log_path, jobs=1, build_root=None):
    """Run the copy's runner on the tests (one build: the top level or one
    unit bench); ({test: result line}, timed out). A test whose line is
    missing or repeated, or any other test's line, gives 'SETUP ...'."""
    unit = "/" in tests[0]
    cmd = [sys.executable, str(copy / "dv" / "run_tests.py"), "--config", cfg,
           "--jobs", str(jobs), "--no-pytest", "--ccache",
           "--build-root", str(build_root or copy / "build")]
    for test in tests:
        cmd += ["-k", test]
    if not unit:
        cmd.append("--no-units")
    env = dict(os.environ, CCACHE_DIR=str(CCACHE_DIR))
    with open(log_path, "w") as log:
        proc = subprocess.Popen(cmd, cwd=str(copy), stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True, env=env)
        RUNNING.add(proc.pid)
        try:
            proc.wait(timeout=MUTANT_LIMIT_S)
        except subprocess.TimeoutExpired:
            # TERM first: the runner stops its simulators, then the group goes.
            os.killpg(proc.pid, signal.SIGTERM)
            time.sleep(2)
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return {}, True
        finally:
            RUNNING.discard(proc.pid)
    lines = [ln for ln in Path(log_path).read_text(errors="replace").splitlines()
             if re.match(r"^(PASS|FAIL|KNOWN) ", ln)]
    found = {}
    used = set()
    for test in tests:
        results = [ln for ln in lines if re.match(rf"^(PASS|FAIL|KNOWN) {cfg} {re.escape(test)} ",
                                                  ln)]
        used.update(results)
        found[test] = results[0] if len(results) == 1 else f"SETUP {len(results)} results of {test}"
    others = [ln for ln in lines if ln not in used]
    if others:
        found = {t: f"SETUP {len(others)} results of other tests" for t in tests}
    return found, False


def classify(line, timed_out):
    if timed_out:
        return "timeout"
    if line.startswith("SETUP"):
        return "setup error"
    if line.startswith("PASS"):
        return "survived"
    if "cannot build" in line:
        return "build error"
    if "timed out after" in line:
        return "timeout"
    if line.startswith("KNOWN"):
        return "setup error"
    return "killed"


def run_mutant(row):
    copy = WORK / row["id"]
    t0 = time.time()
    copy_tree(copy)
    hits = apply_edit(copy / row["file"], row["old"], row["new"])
    if hits != 1:
        result = "line changed" if hits == 0 else f"old text matches {hits} times"
        return row, result, "", time.time() - t0
    found, timed_out = run_runner(copy, row["config"], [row["test"]], copy / "runner.log")
    line = found.get(row["test"])
    # The simulator builds take about 200 MB each; the logs stay.
    for build in sorted((copy / "build").glob("**/sim_build")):
        shutil.rmtree(build, ignore_errors=True)
    result = classify(line or "", timed_out)
    line = line or "wall-clock limit"
    proof = HERE / "eqy" / f"{row['id']}.eqy"
    if result == "survived" and proof.exists():
        if prove_equivalent(copy, proof):
            result = "equivalent"
            line += "; eqy: equivalent"
        else:
            line += f"; eqy did not prove equivalence, see {copy / 'eqy' / 'work'}"
    return row, result, line, time.time() - t0


def prove_equivalent(copy, proof):
    """Run the mutant's eqy proof: gold/ is an unmutated copy of rtl/, gate/
    the mutant copy. True when eqy proves the two designs equivalent."""
    work = copy / "eqy"
    if work.exists():
        shutil.rmtree(work)
    (work / "gold").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    (work / "gate").symlink_to(copy)
    with open(work / "eqy.log", "w") as log:
        proc = subprocess.Popen(["eqy", "-j", "2", "-d", "work", str(proof)], cwd=str(work),
                                stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        RUNNING.add(proc.pid)
        try:
            code = proc.wait(timeout=MUTANT_LIMIT_S)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return False
        finally:
            RUNNING.discard(proc.pid)
    text = (work / "eqy.log").read_text(errors="replace")
    return code == 0 and "Successfully proved designs equivalent" in text


class Baseline:
    """The unmutated build of one key (configuration and top level or unit):
    built once, which fills the cache, and every test the table names for it
    run on it."""

    def __init__(self, key, tests):
        self.key = key
        self.tests = tests
        self.built = threading.Event()
        self.results = {}
        self.secs = 0.0

    def failures(self):
        """The named tests that do not pass on the unmutated design."""
        return [t for t in self.tests if self.results.get(t, "").split(" ")[0] != "passes"]


def run_baseline(base, copy):
    """Build the key's unmutated copy and run its named tests. The mutants of
    the key may start as soon as the build is in the cache: the runner
    prints its BUILD line when the build ends, before the tests."""
    cfg, name = base.key
    log_path = copy / f"runner_{cfg}_{name}.log"
    t0 = time.time()
    done = threading.Event()

    def watch():
        while not done.wait(2):
            try:
                text = log_path.read_text(errors="replace")
            except OSError:
                continue
            if re.search(r"^BUILD ", text, re.M):
                base.built.set()
                return

    watcher = threading.Thread(target=watch, daemon=True)
    watcher.start()
    try:
        found, timed_out = run_runner(copy, cfg, base.tests, log_path, jobs=BASE_BUILD_JOBS,
                                      build_root=copy / "build" / cfg / name)
    finally:
        done.set()
        base.built.set()
    for test in base.tests:
        line = found.get(test) or ""
        result = classify(line, timed_out)
        base.results[test] = ("passes" if result == "survived" else result) + \
            (f"  {line}" if line else "  wall-clock limit")
    base.secs = time.time() - t0


def schedule(rows, bases, jobs, report):
    """Run the baselines and the mutants on ``jobs`` worker threads. A
    mutant starts once its key's baseline build is done (so that its build
    finds the unchanged files in the cache); until then the workers take
    other work. ``report`` is called with each finished task."""
    copy = WORK / "base"
    copy_tree(copy)
    # Top-level mutants (a Verilation and often a whole compile each) go
    # before the unit-bench ones, which are short and fill the slots while
    # the top-level baseline builds and at the end of the run.
    ordered = sorted(rows, key=lambda r: build_key(r)[1] != "top")
    tasks = [("base", b) for b in bases.values()] + [("mutant", r) for r in ordered]
    cond = threading.Condition()

    def ready(task):
        kind, what = task
        return kind == "base" or bases[build_key(what)].built.is_set()

    def worker():
        while True:
            with cond:
                while True:
                    if not tasks:
                        return
                    task = next((t for t in tasks if ready(t)), None)
                    if task is not None:
                        tasks.remove(task)
                        break
                    cond.wait(timeout=2)
            kind, what = task
            if kind == "base":
                run_baseline(what, copy)
                report(kind, what)
            else:
                report(kind, run_mutant(what))
            with cond:
                cond.notify_all()

    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, jobs))]
    for t in threads:
        t.start()
    for t in threads:
        t.join()
    for build in sorted((copy / "build").glob("**/sim_build")):
        shutil.rmtree(build, ignore_errors=True)


def baselines_of(rows):
    """{key: Baseline} of the rows' builds, the smallcell top level first (its
    build is the longest), each with its named tests in table order."""
    bases = {}
    for row in sorted(rows, key=lambda r: build_key(r)[1] != "top"):
        base = bases.setdefault(build_key(row), Baseline(build_key(row), []))
        if row["test"] not in base.tests:
            base.tests.append(row["test"])
    return bases


def print_base(base):
    cfg, name = base.key
    print(f"baseline {cfg} {name}: {len(base.tests)} named tests, {base.secs:.0f} s", flush=True)
    for test in base.tests:
        print(f"  {test}: {base.results.get(test, 'not run')}", flush=True)


def print_mutant(res):
    row, result, line, secs = res
    print(f"{row['id']:>4} {result:<13} {secs:5.0f} s  {row['test']}  {line}", flush=True)


def baseline_failures(bases):
    failed = [t for b in bases.values() for t in b.failures()]
    if failed:
        print(f"named tests that do not pass on the unmutated design (they kill nothing): "
              f"{' '.join(failed)}")
    return failed


def cmd_run(args):
    rows = read_table()
    chosen = [r for r in rows if (r["id"] in args.ids if args.ids else
                                  r["result"] not in KEEP_RESULTS + ("line changed",))]
    if args.ids:
        missing = set(args.ids) - {r["id"] for r in chosen}
        if missing:
            print(f"no such mutant: {' '.join(sorted(missing))}")
            return 2
    WORK.mkdir(parents=True, exist_ok=True)
    t0 = time.time()
    bases = baselines_of(chosen)
    lock = threading.Lock()

    def report(kind, what):
        with lock:
            if kind == "base":
                print_base(what)
                return
            print_mutant(what)
            row, result = what[0], what[1]
            row["result"] = result
            write_table(rows)

    schedule(chosen, bases, args.jobs, report)
    print(f"wall time {time.time() - t0:.0f} s")
    failed = baseline_failures(bases)
    rc = cmd_summary(args)
    return rc or (1 if failed else 0)


def cmd_ci(args):
    """Every mutant in use still applies (check), then the named mutants (all
    in use when none is named) run and each must be killed or proved
    equivalent now, and every named test must pass on the unmutated design;
    the table is not written (its results are those of the last full run)."""
    table = read_table()
    rows = {r["id"]: r for r in table}
    ids = args.ids or [r["id"] for r in table
                       if r["result"] not in KEEP_RESULTS + ("line changed",)]
    bad = [i for i in ids if i not in rows]
    if bad:
        print(f"no such mutant: {' '.join(bad)}")
        return 2
    unusable = [i for i in ids if rows[i]["result"] in KEEP_RESULTS + ("line changed",)]
    if unusable:
        print(f"mutants not in use (waived or line changed): {' '.join(unusable)}")
        return 2
    check_rc = cmd_check(args)
    WORK.mkdir(parents=True, exist_ok=True)
    t0 = time.time()
    chosen = [rows[i] for i in ids]
    bases = baselines_of(chosen)
    failed = []
    lock = threading.Lock()

    def report(kind, what):
        with lock:
            if kind == "base":
                print_base(what)
                return
            print_mutant(what)
            if what[1] not in ("killed", "equivalent"):
                failed.append(what[0]["id"])

    schedule(chosen, bases, args.jobs, report)
    kinds = {}
    for i in ids:
        kinds[rows[i]["kind"]] = kinds.get(rows[i]["kind"], 0) + 1
    print(f"wall time {time.time() - t0:.0f} s; run: " + ", ".join(
        f"{v} {k}" for k, v in sorted(kinds.items())))
    if failed:
        print(f"not killed in this run: {' '.join(sorted(failed))}")
    base_failed = baseline_failures(bases)
    ok = not failed and not base_failed and check_rc == 0
    print("mutants (ci): " + ("pass" if ok else "FAIL"))
    return 0 if ok else 1


def cmd_check(_args):
    bad = 0
    rows = [r for r in read_table() if r["result"] != "line changed"]
    for row in rows:
        hits = apply_edit_count(ROOT / row["file"], row["old"])
        same = fragment(row["old"]) == fragment(row["new"])
        if hits != 1 or same:
            bad += 1
            why = "old equals new" if same else f"old text matches {hits} times"
            print(f"{row['id']} {row['file']}: {why}")
    print(f"{bad} of {len(rows)} mutants in use do not apply")
    return 1 if bad else 0


def cmd_baseline(args):
    """Every (configuration, test) of the table once on an unmutated copy:
    one build per configuration and top level or unit bench, all its named
    tests on it."""
    WORK.mkdir(parents=True, exist_ok=True)
    bases = baselines_of(read_table())
    lock = threading.Lock()

    def report(_kind, base):
        with lock:
            print_base(base)

    schedule([], bases, args.jobs, report)
    failed = baseline_failures(bases)
    total = sum(len(b.tests) for b in bases.values())
    print(f"{len(failed)} of {total} named tests do not pass on the unmutated design")
    return 1 if failed else 0


def cmd_summary(_args):
    """Counts of the table; fails unless every mutant in use is killed,
    proved equivalent or waived, at most two are waived, and half of the
    lines in use are control logic."""
    rows = [r for r in read_table() if r["result"] != "line changed"]
    counts = {}
    kinds = {}
    for r in read_table():
        counts[r["result"] or "not run"] = counts.get(r["result"] or "not run", 0) + 1
    for r in rows:
        kinds[r["kind"]] = kinds.get(r["kind"], 0) + 1
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in sorted(counts.items())))
    print("lines in use: " + ", ".join(f"{v} {k}" for k, v in sorted(kinds.items())))
    open_rows = [r for r in rows if r["result"] not in ("killed", "equivalent", "waived")]
    for r in open_rows:
        print(f"  {r['id']} {r['result'] or 'not run'}: {r['file']} {r['test']}")
    waived = counts.get("waived", 0)
    ok = not open_rows and waived <= 2 and kinds.get("control", 0) == kinds.get("datapath", 0)
    print("mutants: " + ("pass" if ok else "FAIL"))
    return 0 if ok else 1


def stop(signum, _frame):
    """SIGTERM: terminate the runs in progress, then exit."""
    for pgid in list(RUNNING):
        try:
            os.killpg(pgid, signal.SIGTERM)
        except OSError:
            pass
    os._exit(128 + signum)


def main():
    signal.signal(signal.SIGTERM, stop)
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = ap.add_subparsers(dest="cmd", required=True)
    sub.add_parser("list")
    p = sub.add_parser("run")
    p.add_argument("ids", nargs="*")
    p.add_argument("--jobs", type=int, default=2, help="mutants at once (default 2)")
    p = sub.add_parser("ci")
    p.add_argument("ids", nargs="*")
    p.add_argument("--jobs", type=int, default=2, help="mutants at once (default 2)")
    sub.add_parser("check")
    p = sub.add_parser("baseline")
    p.add_argument("--jobs", type=int, default=2, help="builds at once (default 2)")
    sub.add_parser("summary")
    args = ap.parse_args()
    if args.cmd == "list":
        return cmd_list(args)
    if args.cmd == "run":
        return cmd_run(args)
    if args.cmd == "check":
        return cmd_check(args)
    if args.cmd == "ci":
        return cmd_ci(args)
    if args.cmd == "baseline":
        return cmd_baseline(args)
    return cmd_summary(args)


if __name__ == "__main__":
    sys.exit(main())
