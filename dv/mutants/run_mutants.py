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
  run_mutants.py ci IDS...         the continuous-integration form: check that
                                   every mutant in use still applies, run the
                                   IDS given, write nothing back, and fail
                                   unless each of them is killed (or proved
                                   equivalent) in this run

For each mutant the repository's rtl/ and dv/ are copied to
build/mutants/<id>/, the old text is replaced by the new text in the copy
(the old text must match exactly one place of the file, whole lines
compared without their indentation; a '\\n' in the table separates lines of
a fragment), and the copy's own dv/run_tests.py builds and runs the one
named test on the named configuration, so that unit test benches, whose
sources are relative to the repository root, read the mutated copy too.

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
import time
from concurrent.futures import ThreadPoolExecutor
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


def run_runner(copy, cfg, test, log_path):
    """Run the copy's runner on one test; (result line or None, timed out)."""
    unit = "/" in test
    cmd = [sys.executable, str(copy / "dv" / "run_tests.py"), "--config", cfg, "-k", test,
           "--jobs", "1", "--no-pytest", "--build-root", str(copy / "build")]
    if not unit:
        cmd.append("--no-units")
    with open(log_path, "w") as log:
        proc = subprocess.Popen(cmd, cwd=str(copy), stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        RUNNING.add(proc.pid)
        try:
            proc.wait(timeout=MUTANT_LIMIT_S)
        except subprocess.TimeoutExpired:
            # TERM first: the runner stops its simulators, then the group goes.
            os.killpg(proc.pid, signal.SIGTERM)
            time.sleep(2)
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None, True
        finally:
            RUNNING.discard(proc.pid)
    text = Path(log_path).read_text(errors="replace")
    ident = test
    results = [ln for ln in text.splitlines()
               if re.match(rf"^(PASS|FAIL|KNOWN) {cfg} {re.escape(ident)} ", ln)]
    others = [ln for ln in text.splitlines()
              if re.match(r"^(PASS|FAIL|KNOWN) ", ln) and ln not in results]
    if len(results) != 1 or others:
        return f"SETUP {len(results)} results of {ident}, {len(others)} others", False
    return results[0], False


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
    line, timed_out = run_runner(copy, row["config"], row["test"], copy / "runner.log")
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
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, r) for r in chosen]
        for fut in futures:
            row, result, line, secs = fut.result()
            print(f"{row['id']:>4} {result:<13} {secs:5.0f} s  {row['test']}  {line}",
                  flush=True)
            row["result"] = result
            write_table(rows)
    print(f"wall time {time.time() - t0:.0f} s")
    return cmd_summary(args)


def cmd_ci(args):
    """Every mutant in use still applies (check), then the named mutants run
    and each must be killed or proved equivalent now; the table is not
    written (its results are those of the last full run)."""
    rows = {r["id"]: r for r in read_table()}
    bad = [i for i in args.ids if i not in rows]
    if bad:
        print(f"no such mutant: {' '.join(bad)}")
        return 2
    unusable = [i for i in args.ids if rows[i]["result"] in KEEP_RESULTS + ("line changed",)]
    if unusable:
        print(f"mutants not in use (waived or line changed): {' '.join(unusable)}")
        return 2
    check_rc = cmd_check(args)
    WORK.mkdir(parents=True, exist_ok=True)
    t0 = time.time()
    failed = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, rows[i]) for i in args.ids]
        for fut in futures:
            row, result, line, secs = fut.result()
            print(f"{row['id']:>4} {result:<13} {secs:5.0f} s  {row['test']}  {line}",
                  flush=True)
            if result not in ("killed", "equivalent"):
                failed.append(row["id"])
    kinds = {}
    for i in args.ids:
        kinds[rows[i]["kind"]] = kinds.get(rows[i]["kind"], 0) + 1
    print(f"wall time {time.time() - t0:.0f} s; run: " + ", ".join(
        f"{v} {k}" for k, v in sorted(kinds.items())))
    if failed:
        print(f"not killed in this run: {' '.join(failed)}")
    ok = not failed and check_rc == 0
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
    """Every (configuration, test) of the table once, on one unmutated copy:
    the first test of each build builds it, the others reuse it."""
    copy = WORK / "base"
    copy_tree(copy)
    failed = 0
    seen = []
    for row in read_table():
        key = (row["config"], row["test"])
        if key in seen:
            continue
        seen.append(key)
        line, timed_out = run_runner(copy, row["config"], row["test"],
                                     copy / f"runner_{len(seen)}.log")
        result = classify(line or "", timed_out)
        failed += result != "survived"
        print(f"{row['config']} {row['test']}: "
              f"{'passes' if result == 'survived' else result}  {line}", flush=True)
    print(f"{failed} of {len(seen)} named tests do not pass on the unmutated design")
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
    p.add_argument("ids", nargs="+")
    p.add_argument("--jobs", type=int, default=2, help="mutants at once (default 2)")
    sub.add_parser("check")
    sub.add_parser("baseline")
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
