#!/usr/bin/env python3
# ============================================================================
# jf_cov_report.py : RTL line and branch coverage report and checks
# ============================================================================

import argparse
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys

SUMMARY_LINE = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$")
SUMMARY_TYPES = ("line", "toggle", "branch", "expr", "fsm_state", "fsm_arc")
BRANCH_LABELS = ("if", "elsif", "else", "case", "cond_then", "cond_else")
POINT_KINDS = ("line", "branch", "block", "if", "elsif", "else", "case", "cond_then", "cond_else")
ROW = "{:<34} {:>7} {:>7} {:>7}   {:>7} {:>7} {:>7}"

errors = []


def error(text):
    errors.append(text)
    print("coverage: " + text)


# ============================================================================
# Data files
# ============================================================================


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def make_key(fields):
    return "".join("\x01{}\x02{}".format(name, value) for name, value in fields.items())


# Points are merged across instances, parameter sets and builds, so one
# statement or branch counts once whichever testbench reached it. Verilator
# names a parameter set by a suffix after a double underscore.
def read_points(path):
    points = {}
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text)
            if not match:
                error("{} line {} not understood".format(path, number))
                continue
            fields = parse_key(match.group(1))
            if not all(name in fields for name in ("f", "l", "t")):
                error("{} line {} has no file, line or type".format(path, number))
                continue
            fields.pop("h", None)
            if "page" in fields:
                fields["page"] = fields["page"].split("__")[0]
            key = make_key(fields)
            if key in points:
                points[key][1] += int(match.group(2))
            else:
                points[key] = [fields, int(match.group(2))]
    return list(points.values())


def write_points(path, points):
    with open(path, "w") as data:
        data.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            data.write("C '{}' {}\n".format(make_key(fields), count))


# ============================================================================
# Exclusions
# ============================================================================

# Each line holds a file pattern, a selector and a reason. The selector is
# "file" for a whole file, "function:NAME" for the body of a function, or a
# line's text, optionally after a point type or branch kind and a colon, and
# optionally followed by "above:TEXT". A text selector finds its line as a
# mutant row does: the line's text, stripped of surrounding white space,
# equals the text, and the nearest non-blank lines above it equal the above
# text where one is given (several lines joined by a literal \n). Exactly
# one line of every file that the pattern names must match, and the
# exclusion picks the points that count for it.
class Exclusion:
    def __init__(self, where, pattern, selector, above, reason):
        self.where = where
        self.pattern = pattern
        self.selector = selector
        self.above = above
        self.reason = reason
        self.kind = None
        self.text = selector
        self.function = None
        self.line = {}
        self.used = 0
        if selector.startswith("function:"):
            self.function = selector.split(":", 1)[1]
        elif selector.split(":", 1)[0] in POINT_KINDS:
            self.kind, self.text = selector.split(":", 1)

    def place(self, sources):
        """Find the line of a text selector in each file of the pattern."""
        if self.selector == "file" or self.function:
            return
        paths = sorted(glob.glob(self.pattern))
        if not paths:
            error("{}: no file matches {}".format(self.where, self.pattern))
        for path in paths:
            if path not in sources:
                sources[path] = read_source(path)
            found = find_line(sources[path], self.text, self.above)
            if len(found) == 1:
                self.line[path] = found[0]
            else:
                error("{}: text found on {} lines of {}, needs exactly one".format(
                    self.where, len(found), path))

    def matches(self, fields, sources):
        if not fnmatch.fnmatch(fields["f"], self.pattern):
            return False
        if self.selector == "file":
            return True
        if self.kind and self.kind not in (fields.get("t"), fields.get("o")):
            return False
        lines = sources.get(fields["f"])
        if lines is None:
            lines = sources[fields["f"]] = read_source(fields["f"])
        number = int(fields["l"])
        if self.function:
            return any(first <= number <= last
                       for first, last in function_spans(lines, self.function))
        return self.line.get(fields["f"]) in point_lines(fields)


def find_line(lines, text, above):
    context = above.split("\\n") if above else []
    found = []
    previous = []
    for number, line in enumerate(lines, 1):
        if line.strip() == text and previous[len(previous) - len(context):] == context:
            found.append(number)
        if line.strip():
            previous.append(line.strip())
    return found


# The line of a point and the statement lines that it counts for
def point_lines(fields):
    numbers = {int(fields["l"])}
    for span in filter(None, fields.get("S", "").split(",")):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def function_spans(lines, name):
    spans = []
    first = None
    for number, text in enumerate(lines, 1):
        if first is None and re.match(r"^\s*function\b.*\b{}\s*[;(]".format(name), text):
            first = number
        elif first is not None and re.match(r"^\s*endfunction\b", text):
            spans.append((first, number))
            first = None
    return spans


def read_source(path):
    try:
        with open(path) as source:
            return source.read().split("\n")
    except OSError:
        error("source {} not found".format(path))
        return []


def read_exclusions(path):
    exclusions = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            where = "{} line {}".format(path, number)
            try:
                words = shlex.split(text)
            except ValueError as problem:
                error("{}: {}".format(where, problem))
                continue
            above = None
            if len(words) > 2 and words[2].startswith("above:"):
                above = words.pop(2).split(":", 1)[1]
            if len(words) < 3:
                error("{}: needs a file, a selector and a reason".format(where))
                continue
            exclusions.append(Exclusion(where, words[0], words[1], above, " ".join(words[2:])))
    return exclusions


# ============================================================================
# Figures by verilator_coverage
# ============================================================================


# The summary report counts points by type, which checks that this script
# reads the data as the tool does
def summary(tool, path):
    result = subprocess.run([tool, "--report", "summary", path], capture_output=True, text=True)
    if result.returncode != 0:
        error("{} --report summary {} failed: {}".format(tool, path, result.stderr.strip()))
        return {}
    figures = {}
    for text in result.stdout.splitlines():
        if text.strip() == "Coverage Summary:":
            continue
        match = SUMMARY_LINE.match(text)
        if not match or match.group(1) not in SUMMARY_TYPES:
            error("summary of {} has a line not understood: '{}'".format(path, text))
            continue
        figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    return figures


# Branches are the arms of every if, else-if chain, case and ?: operator.
# Verilator files case items and else-if arms among its line points, so they
# are picked by their label rather than by point type.
def branch_figures(points):
    arms = [count for fields, count in points if fields.get("o") in BRANCH_LABELS]
    return (sum(1 for count in arms if count), len(arms))


# Lines are the source lines that the lcov file gives a count, as in the
# annotated sources
def line_figures(tool, path, info):
    result = subprocess.run([tool, "--write-info", info, path], capture_output=True, text=True)
    if result.returncode != 0:
        error("{} --write-info {} failed: {}".format(tool, info, result.stderr.strip()))
        return {}
    figures = {}
    source = None
    with open(info) as listing:
        for text in listing:
            text = text.strip()
            if text.startswith("SF:"):
                source = figures.setdefault(text[3:], [0, 0])
            elif text.startswith("DA:") and source is not None:
                count = int(text.split(",")[1])
                source[0] += 1 if count else 0
                source[1] += 1
            elif text.split(":")[0] not in ("TN", "BRDA", "BRF", "BRH", "end_of_record"):
                error("{} has a line not understood: '{}'".format(info, text))
    return figures


def percent(hit, total):
    return "{:.1f}".format(100.0 * hit / total) if total else "-"


def row(name, figures):
    line_hit, line_total = figures["line"]
    branch_hit, branch_total = figures["branch"]
    return ROW.format(name, line_hit, line_total, percent(line_hit, line_total), branch_hit,
                      branch_total, percent(branch_hit, branch_total))


def unit_of(path):
    if path.startswith("rtl/lib/"):
        return "lib"
    return os.path.basename(path)[3:].split("_")[0].split(".")[0]


# ============================================================================
# Cover points of the test plan
# ============================================================================


# Reads the first table of the section titled "Cover points", column by
# column from its rule line, and returns each point with its needing test.
def plan_cover_points(path):
    with open(path) as plan:
        lines = plan.read().split("\n")
    start = None
    for number in range(len(lines) - 1):
        if re.match(r"^\d+\s+Cover points$", lines[number].strip()) and \
                re.match(r"^=+$", lines[number + 1].strip()):
            start = number + 2
    if start is None:
        error("{} has no Cover points section".format(path))
        return {}
    rules = [n for n in range(start, len(lines)) if re.match(r"^=+( +=+)+$", lines[n])]
    if len(rules) < 3:
        error("{} has no cover point table".format(path))
        return {}
    columns = [match.span() for match in re.finditer(r"=+", lines[rules[0]])]
    points = {}
    for text in lines[rules[1] + 1:rules[2]]:
        first = text[columns[0][0]:columns[1][0]].strip()
        last = text[columns[-1][0]:].strip()
        for name in filter(None, (part.strip() for part in first.split(","))):
            if not re.match(r"^[a-z0-9_]+$", name):
                error("cover point name '{}' in {} not understood".format(name, path))
                continue
            points[name] = last
    if not points:
        error("{} lists no cover points".format(path))
    return points


def cover_counts(logs):
    counts = {}
    for path in logs:
        with open(path) as log:
            for text in log:
                words = text.split()
                if len(words) == 3 and words[0] == "COVER" and words[2].isdigit():
                    counts[words[1]] = counts.get(words[1], 0) + int(words[2])
    return counts


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--log", action="append", default=[])
    parser.add_argument("--exclusions", choices=("all", "files"), default="all",
                        help="apply every exclusion, or only those of whole files")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    # Points of the RTL
    exclusions = read_exclusions(args.exclude)
    if args.exclusions == "files":
        exclusions = [rule for rule in exclusions if rule.selector == "file"]
    sources = {}
    for rule in exclusions:
        rule.place(sources)
    kept = {}
    dropped = []
    for fields, count in read_points(args.data):
        if not fields["f"].startswith("rtl/"):
            continue
        rule = next((item for item in exclusions if item.matches(fields, sources)), None)
        if rule:
            rule.used += 1
            dropped.append((fields, count, rule))
            continue
        kept.setdefault(fields["f"], []).append((fields, count))
    for rule in exclusions:
        if not rule.used:
            error("{}: exclusion matches no point".format(rule.where))

    # Every RTL file of the main block with procedural code is measured or
    # excluded whole. The shaper under rtl/shaper has no coverage build yet,
    # which the README lists as a known issue.
    structural = []
    for path in sorted(glob.glob("rtl/**/*.v", recursive=True)):
        if path.startswith("rtl/shaper/"):
            continue
        whole = any(rule.selector == "file" and fnmatch.fnmatch(path, rule.pattern)
                    for rule in exclusions)
        if path in kept or whole:
            continue
        if re.search(r"\b(always|initial)\b", "\n".join(read_source(path))):
            error("{} has no coverage point in any build".format(path))
        else:
            structural.append(path)

    # Figures per file, unit and total
    everything = [point for path in sorted(kept) for point in kept[path]]
    total_name = os.path.join(args.work, "rtl.dat")
    write_points(total_name, everything)
    lines = line_figures(args.tool, total_name, os.path.join(args.work, "rtl.info"))
    if set(lines) != set(kept):
        error("the lcov file and the data disagree on the files")
    checked = summary(args.tool, total_name)
    for kind in ("line", "branch"):
        points = [count for fields, count in everything if fields["t"] == kind]
        mine = (sum(1 for count in points if count), len(points))
        if checked.get(kind) != mine:
            error("{} points read as {}, the summary report gives {}".format(
                kind, mine, checked.get(kind)))
    zero = {"line": (0, 0), "branch": (0, 0)}
    total = dict(zero)
    units = {}
    print(ROW.format("File", "Lines", "of", "%", "Branch", "of", "%"))
    for path in sorted(kept):
        figures = {"line": tuple(lines.get(path, (0, 0))), "branch": branch_figures(kept[path])}
        print(row(path, figures))
        unit = units.setdefault(unit_of(path), dict(zero))
        for kind in ("line", "branch"):
            unit[kind] = tuple(a + b for a, b in zip(unit[kind], figures[kind]))
            total[kind] = tuple(a + b for a, b in zip(total[kind], figures[kind]))
    for path in structural:
        print("{:<34} instances only, no points".format(path))
    print()
    print(ROW.format("Unit", "Lines", "of", "%", "Branch", "of", "%"))
    for unit in sorted(units):
        print(row(unit, units[unit]))
    print(row("total", total))
    for kind in ("line", "branch"):
        hit, count = total[kind]
        if not count or 100.0 * hit < args.minimum * count:
            error("{} coverage {}% is below {}%".format(kind, percent(hit, count), args.minimum))

    # Uncovered points and annotated sources for the reader
    with open(os.path.join(args.work, "uncovered.txt"), "w") as listing:
        for fields, count in sorted(everything, key=lambda item: (item[0]["f"],
                                                                    int(item[0]["l"]))):
            if count == 0:
                listing.write("{}:{} {} {}\n".format(fields["f"], fields["l"], fields["t"],
                                                    fields.get("o", "")))
    with open(os.path.join(args.work, "excluded.txt"), "w") as listing:
        for fields, count, rule in dropped:
            listing.write("{}:{} {} {} count {} ({})\n".format(
                fields["f"], fields["l"], fields["t"], fields.get("o", ""), count, rule.reason))
    subprocess.run([args.tool, "--annotate", os.path.join(args.work, "annotated"),
                    "--annotate-all", total_name], capture_output=True)

    # Cover points
    points = plan_cover_points(args.plan)
    counts = cover_counts(args.log)
    print()
    print("{:<28} {:>10}   {}".format("Cover point", "Count", "Needed by"))
    for name, test in points.items():
        print("{:<28} {:>10}   {}".format(name, counts.get(name, 0), test))
        if not counts.get(name):
            error("cover point {} was not reached".format(name))

    print()
    if errors:
        print("coverage: FAIL, {} problems".format(len(errors)))
        return 1
    print("coverage: PASS, lines {}%, branches {}%".format(percent(*total["line"]),
                                                          percent(*total["branch"])))
    return 0


if __name__ == "__main__":
    sys.exit(main())
