#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a scratch copy and runs its test
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "test", "state", "draw", "above", "old", "new",
           "note"]
COPIED = ["Makefile", "rtl", "dv", "sw"]
REQUIRED_ROWS = 30
BUILD_LIMIT = 1200

# A hung mutant is stopped at ten times the clean run time, and never before
# four minutes, because a testbench watchdog can wait far longer than a clean
# run lasts.
RUN_FACTOR = 10
RUN_FLOOR = 240

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table(path):
    rows = []
    with open(path) as table:
        for line in table:
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit("run.py: %s: row with %d fields: %s" % (path, len(fields), line.strip()))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


# A row finds its line by text. The line's text, stripped of surrounding
# white space, equals the old text and, where the row gives an above text, the
# nearest non-blank lines above it equal that text, one line or several
# joined by a literal \n in file order. Exactly one line must match.
def find_line(lines, old, above):
    """Line numbers of the file that the row's text selects."""
    context = above.split("\\n") if above else []
    found = []
    previous = []
    for number, text in enumerate(lines, 1):
        if text.strip() == old and previous[len(previous) - len(context):] == context:
            found.append(number)
        if text.strip():
            previous.append(text.strip())
    return found


def locate(row, root):
    """(line number, problem) of a row in the files below root."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, "file %s not found" % row["file"]
    with open(path) as handle:
        found = find_line(handle.read().split("\n"), row["old"], row["above"])
    if len(found) != 1:
        return None, "old text on %d lines of %s" % (len(found), row["file"])
    return found[0], None


# ============================================================================
# Scratch copies and make
# ============================================================================

def make_env():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def make(folder, targets, timeout, extra=()):
    command = ["make", "--no-print-directory", "-C", folder, "BUILD=build", "VERILATOR_JOBS=1"]
    command += list(extra) + list(targets)
    try:
        done = subprocess.run(command, capture_output=True, text=True, timeout=timeout, env=make_env())
        return done.returncode, done.stdout + done.stderr
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"") + (expired.stderr or b"")
        return None, output.decode(errors="replace") if isinstance(output, bytes) else output


def copy_repository(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name))
        else:
            shutil.copy2(source, folder)


def run_test(folder, test, run_limit):
    """Build the test's files, then run it. Returns (verdict, seconds of the run, log)."""
    code, output = make(folder, ["mutant-deps-" + test], 60)
    deps = output.split()
    if code != 0 or not deps:
        return "error", 0, output
    code, build_log = make(folder, deps, BUILD_LIMIT)
    if code is None:
        return "build-timeout", 0, build_log
    if code != 0:
        return "no-build", 0, build_log

    extra = ["%s_TIMEOUT=%d" % (test, run_limit)] if run_limit else []
    start = time.time()
    code, run_log = make(folder, ["build/results/%s.result" % test], (run_limit or 900) + 120, extra)
    seconds = time.time() - start
    result_file = os.path.join(folder, "build", "results", test + ".result")
    if code is None:
        return "timeout", seconds, run_log
    if not os.path.exists(result_file):
        return "error", seconds, run_log
    with open(result_file) as handle:
        verdict = handle.read().strip()
    status = re.search(r"exit status (\d+)", run_log)
    if verdict != "PASS" and status and status.group(1) in ("124", "137"):
        return "timeout", seconds, run_log
    return verdict, seconds, run_log


def keep_log(logs, name, text, folder):
    path = os.path.join(logs, name + ".log")
    with open(path, "w") as handle:
        handle.write(text)
        for test_log in sorted(os.listdir(os.path.join(folder, "build", "results"))
                               if os.path.isdir(os.path.join(folder, "build", "results")) else []):
            if test_log.endswith(".log"):
                with open(os.path.join(folder, "build", "results", test_log)) as test_output:
                    handle.write("\n==== %s\n" % test_log + test_output.read()[-20000:])
    return path


# ============================================================================
# Rows
# ============================================================================

def baseline(test, scratch, logs, keep):
    folder = os.path.join(scratch, "clean-" + test)
    copy_repository(folder)
    verdict, seconds, log = run_test(folder, test, 0)
    keep_log(logs, "clean-" + test, log, folder)
    if not keep:
        shutil.rmtree(folder)
    say("clean %-24s %s (%d s)" % (test, verdict, seconds))
    return verdict, seconds


def mutant(row, scratch, logs, run_limit, keep):
    folder = os.path.join(scratch, row["id"])
    copy_repository(folder)
    path = os.path.join(folder, row["file"])
    number, problem = locate(row, folder)
    if problem:
        shutil.rmtree(folder)
        return "no-match", 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    verdict, seconds, log = run_test(folder, row["test"], run_limit)
    keep_log(logs, row["id"], log, folder)
    if not keep:
        shutil.rmtree(folder)
    outcome = {"PASS": "survived", "FAIL": "killed"}.get(verdict, verdict)
    return outcome, seconds


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table against its test.")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--scratch", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--keep", action="store_true", help="keep the scratch copies")
    parser.add_argument("--check", action="store_true", help="find every row's line and run nothing")
    args = parser.parse_args()

    started = time.time()
    scratch = os.path.abspath(args.scratch)
    logs = os.path.join(scratch, "logs")
    os.makedirs(logs, exist_ok=True)
    rows = read_table(args.table)
    live = [row for row in rows if row["state"] in ("live", "waived")]
    chosen = [row for row in live if not args.only or row["id"] in args.only]
    for row in rows:
        if row not in live:
            say("%s %-9s %-24s %s:%s (%s)" % (row["id"], row["state"], row["test"], row["file"],
                                            row["line"], row["note"]))

    # Every row must find its line before anything runs, and a row that does
    # not is an error of the run
    unplaced = []
    for row in chosen:
        number, problem = locate(row, ROOT)
        if problem:
            say("%s no-match  %-24s %s" % (row["id"], row["test"], problem))
            unplaced.append(row)
        elif str(number) != row["line"]:
            say("%s moved     %s:%s is now line %d" % (row["id"], row["file"], row["line"], number))
    if args.check:
        say("mutants: %d of %d rows found their line" % (len(chosen) - len(unplaced), len(chosen)))
        return 1 if unplaced else 0
    chosen = [row for row in chosen if row not in unplaced]

    # Clean runs set each test's time limit, and a failing one voids its rows
    jobs = max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        tests = sorted({row["test"] for row in chosen})
        clean = dict(zip(tests, pool.map(lambda test: baseline(test, scratch, logs, args.keep), tests)))

        def one(row):
            verdict, seconds = clean[row["test"]]
            if verdict != "PASS":
                outcome, seconds = "clean-fail", 0
            else:
                limit = max(RUN_FLOOR, int(RUN_FACTOR * seconds))
                outcome, seconds = mutant(row, scratch, logs, limit, args.keep)
            if outcome == "survived" and row["state"] == "waived":
                outcome = "waived"
            say("%s %-9s %-24s %s:%s %s (%d s)" % (row["id"], outcome, row["test"], row["file"],
                                                 row["line"], row["operator"], seconds))
            return outcome

        outcomes = list(pool.map(one, chosen)) + ["no-match"] * len(unplaced)

    count = {name: outcomes.count(name) for name in set(outcomes)}
    killed = count.get("killed", 0)
    survived = count.get("survived", 0) + count.get("waived", 0)
    failed = len(outcomes) - killed - count.get("waived", 0)
    others = ", ".join("%d %s" % (count[name], name) for name in sorted(count)
                       if name not in ("killed", "survived"))
    minutes, seconds = divmod(int(time.time() - started), 60)
    say("mutants: %d killed, %d survived%s" % (killed, survived, " (" + others + ")" if others else ""))
    say("mutants: %d live rows of %d needed, wall time %d min %d s" % (len(live), REQUIRED_ROWS, minutes, seconds))
    if not args.only and len(live) < REQUIRED_ROWS:
        say("mutants: too few live rows, draw more with dv/mutants/draw.py")
        failed += REQUIRED_ROWS - len(live)
    say("%d passed, %d failed" % (killed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
