#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL mutants into the mutant table
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(HERE, "mutants.tsv")
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "test", "state", "draw", "above", "old", "new",
           "note"]

# Units and the test each unit's mutants run against
UNIT_OF = re.compile(r"^rtl/(?:jf_(qm|rank|aft|tree|deq|reclaim|regs)(?:_\w+)?|lib/jf_(ram)_\w+)\.v$")
UNIT_TEST = {
    "qm":      "qm_small",
    "rank":    "rank_small",
    "reclaim": "reclaim_small",
    "regs":    "regs_small_a",
    "tree":    "tree_small",
    "aft":     "top_rand_mix_small_s1",
    "deq":     "top_rand_mix_small_s1",
    "ram":     "ram_array",
}

# Lines under `ifdef JF_ASAP7_MACROS build only with the macros
MACRO_DEFINE = "JF_ASAP7_MACROS"
MACRO_TEST = {"ram": "ram_macro"}

SKIP_START = re.compile(
    r"^(input|output|inout|localparam|parameter|genvar|integer|module|endmodule|generate|"
    r"endgenerate|always|initial|begin|end|endcase|endfunction|function|for|case|casez|"
    r"default\s*:\s*;|`)\b")
INSTANCE = re.compile(r"^\w+\s*(#\s*\(|\w+\s*\()$")
DECL = re.compile(r"^(?:input|output|inout)?\s*(?:wire|reg)\s+(?:signed\s+)?(\[[^\]]+\])?\s*(\w+)\s*(\[)?")
FUNC = re.compile(r"^function\s+(?:automatic\s+)?(integer\s+|\[[^\]]+\]\s*)?(\w+)")
ASSIGN = re.compile(r"^(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]+\]\s*)?)?"
                    r"(\w+)(\[[^\]]+\])?\s*(<=|=)\s*")
CODE_ASSIGN = re.compile(r"^(?:[\w, ]+:\s+)?(\w+)\s*<?=\s*([A-Z][A-Z0-9_]*)\s*;")

TABLE_HEAD = """\
# ============================================================================
# mutants.tsv : one-line RTL mutants and the tests that kill them
# ============================================================================
#
# Every row is a deliberate bug, written into a scratch copy of the repository
# by dv/mutants/run.py and run against the named test. No row is ever applied
# to the RTL itself, and none is an option or a switch of the block.
#
# Rows come from dv/mutants/draw.py, which draws lines with shuf from the
# assignments and conditions of the units. Declarations, port lists,
# instances and constant functions are left out, and so are reset branches,
# because most data registers are written before their reset value is read.
# Control rows are conditions and assignments of single-bit signals and of
# state registers (registers set to two or more codes of one family).
# Datapath rows assign multi-bit values.
#
# A row finds its line by text. The line's text, stripped of surrounding
# white space, equals the old text, and where the above column is filled, the
# nearest non-blank lines above it equal that text (one line, or several in
# file order joined by a literal \\n). Exactly one line of the file must
# match, or the row fails the run. The line column records where the
# line stood when the table was last updated. When code is moved or renamed,
# the row's file, line, above and old text follow it and the fault stays.
#
# Rows are only ever added. A row whose mutant does not build, or whose line
# is gone, stays with state no-build or line-gone and a note, and is no longer
# run. At most two rows may be waived, each with an equivalence proof or
# argument in its note.
#
"""


# ============================================================================
# Statements of logic
# ============================================================================

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group(0)), text, flags=re.S)
    return [re.sub(r"//.*$", "", line).rstrip() for line in text.split("\n")]


def declarations(lines):
    """Width class of every declared name (packed range, unpacked array), and state registers."""
    names, states, codes = {}, set(), {}
    for code in lines:
        code = code.strip()
        match = DECL.match(code) or FUNC.match(code)
        if match:
            unpacked = match.re is DECL and bool(match.group(3))
            names[match.group(2)] = (match.group(1) is not None, unpacked)
        match = CODE_ASSIGN.match(code)
        if match:
            codes.setdefault(match.group(1), set()).add(match.group(2))

    # A state register takes at least two codes of one family (WR_IDLE, WR_RESP)
    for name, values in codes.items():
        families = [re.sub(r"^JF_", "", value).split("_")[0] for value in values]
        if len(families) > len(set(families)):
            states.add(name)
    return names, states


def is_control(target, select, names, states, rhs):
    if target in states:
        return True
    if target in names:
        packed, unpacked = names[target]
        if not packed:
            return True
        if select and not unpacked:
            return ":" not in select
        return False
    flat = re.sub(r"\([^()]*\)", "", rhs)
    return bool(re.search(r"&&|\|\||==|!=| < | > | <= | >= |^\s*!", flat)) and "?" not in flat


def statements(lines):
    """Yield (first, last, class, rhs_col, condition) for each logic statement outside reset branches."""
    names, states = declarations(lines)
    constant_functions = {m.group(2) for code in lines for m in [FUNC.match(code.strip())]
                          if m and (m.group(1) or "").startswith("integer") or
                          m and any(re.match(r"\s*localparam\b.*\b" + m.group(2) + r"\s*\(", other)
                                    for other in lines)}
    in_header = in_constant = False
    depth, reset_at, index = 0, None, 0
    while index < len(lines):
        first, code = index, lines[index].strip()
        index += 1
        if not code:
            continue

        # Module header, constant functions and instances
        if code.startswith("module"):
            in_header = True
        if in_header:
            in_header = not re.search(r"\)\s*;$", code)
            continue
        function = FUNC.match(code)
        if function:
            in_constant = function.group(2) in constant_functions
        if code.startswith("endfunction"):
            in_constant = False
        if INSTANCE.match(code) and not re.match(r"(if|case|casez|for|always)\b", code):
            while index < len(lines) and not re.search(r"\)\s*;$", lines[index - 1].strip()):
                index += 1
            continue

        # Begin and end nesting, with the reset branch tracked
        depth -= len(re.findall(r"\bend\b", code))
        if reset_at is not None and depth < reset_at:
            reset_at = None
        in_reset = reset_at is not None or in_constant
        depth += len(re.findall(r"\bbegin\b", code))
        body = re.sub(r"^(end\s+)?(else\s+)?", "", code)
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)", body):
            reset_at = depth
            continue

        # Conditions, without generate conditions
        if re.match(r"if\s*\(", body):
            last = first
            while "".join(lines[first:last + 1]).count("(") > "".join(lines[first:last + 1]).count(")"):
                last += 1
            index = last + 1
            for line in lines[first + 1:last + 1]:
                depth += len(re.findall(r"\bbegin\b", line)) - len(re.findall(r"\bend\b", line))
            if in_reset or re.search(r"begin\s*:", " ".join(lines[first:last + 1])):
                continue
            yield first, last, "control", lines[first].index("if") + 2, True
            continue

        # Assignments, a case label first where there is one
        label = re.match(r"^[\w, ]+:\s+(?=\w)", body)
        if label and not re.match(r"(assign|wire|reg)\b", body):
            body = body[label.end():]
        if SKIP_START.match(body):
            continue
        assign = ASSIGN.match(body)
        if not assign:
            continue
        last = first
        while not lines[last].endswith(";") and last + 1 < len(lines):
            last += 1
        index = last + 1
        if in_reset or assign.group(1).startswith("unused"):
            continue
        col = lines[first].index(body) + assign.end()
        rhs = " ".join([lines[first][col:]] + [line.strip() for line in lines[first + 1:last + 1]])
        kind = "control" if is_control(assign.group(1), assign.group(2), names, states, rhs) else "datapath"
        yield first, last, kind, col, False


# ============================================================================
# Operators
# ============================================================================

def region_mask(line, start):
    """Columns an operator may touch: past start, outside selects and replication counts."""
    mask = [col >= start for col in range(len(line))]
    brackets = 0
    for col, char in enumerate(line):
        if char == "[":
            brackets += 1
        if brackets:
            mask[col] = False
        if char == "]":
            brackets = max(0, brackets - 1)
    for match in re.finditer(r"\{(\([^{}]*?\)|\w+)\s*\{", line):
        for col in range(match.start(), match.end()):
            mask[col] = False
    return mask


def concat_depth(line):
    depth, out = 0, []
    for char in line:
        if char == "}":
            depth -= 1
        out.append(depth)
        if char == "{":
            depth += 1
    return out


def operand_end(line, col, stops):
    """End of the operand that starts at col, at the paren depth of col."""
    depth = 0
    for pos in range(col, len(line)):
        if depth == 0:
            if any(line.startswith(stop, pos) for stop in stops) or line[pos] in ";,)]}":
                return pos
        if line[pos] in "([{":
            depth += 1
        elif line[pos] in ")]}":
            depth -= 1
    return None


def operator_sites(line, start, whole_condition):
    """Every (operator, start, end, replacement) that applies to the line."""
    mask = region_mask(line, start)
    concat = concat_depth(line)
    sites = []

    def free(a, b):
        return all(mask[a:b])

    # invert a condition
    if whole_condition:
        open_col = line.index("(", start)
        close_col = operand_end(line, open_col + 1, [])
        if close_col is not None and line[close_col] == ")":
            inner = line[open_col + 1:close_col]
            sites.append(("invert", open_col + 1, close_col, "!(" + inner + ")"))

    # == and !=
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", line):
        if free(match.start(), match.end()):
            swap = "!=" if match.group(1) == "==" else "=="
            sites.append(("eq_ne", match.start(), match.end(), swap))

    # < and <=, > and >=
    for match in re.finditer(r"(?<=\s)(<=|>=|<|>)(?=\s)", line):
        if free(match.start(), match.end()):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            sites.append(("lt_le", match.start(), match.end(), swap))

    # + and -
    for match in re.finditer(r"(?<=\S )([+-])(?= |$)", line):
        if free(match.start(), match.end()):
            sites.append(("add_sub", match.start(), match.end(), "-" if match.group(1) == "+" else "+"))

    # swap the arms of a one-level mux
    marks = [m for m in re.finditer(r" \? | : ", line) if free(m.start(), m.end())]
    if [m.group(0) for m in marks] == [" ? ", " : "]:
        arm_a = (marks[0].end(), marks[1].start())
        end_b = operand_end(line, marks[1].end(), [" ? ", " : "])
        text_a = line[arm_a[0]:arm_a[1]]
        text_b = line[marks[1].end():end_b]
        if end_b and text_a.strip() and text_b.strip() and operand_end(text_a, 0, []) is None:
            sites.append(("mux_swap", arm_a[0], end_b, text_b + " : " + text_a))

    # 0 and 1 constants
    for match in re.finditer(r"\b1'b([01])\b", line):
        if free(match.start(), match.end()):
            sites.append(("const_flip", match.start(), match.end(), "1'b" + ("1" if match.group(1) == "0" else "0")))

    # drop the right term of && or ||
    for match in re.finditer(r" (&&|\|\|) ", line):
        if not free(match.start(), match.end()):
            continue
        stops = [" || "] if match.group(1) == "||" else [" && ", " || "]
        end = operand_end(line, match.end(), stops + [" ? ", " : "])
        if end is not None and end > match.end():
            sites.append(("drop_term", match.start(), end, ""))

    # off by one in a count, a compare constant or an index
    for match in re.finditer(r"\b(\d+)'d(\d+)\b", line):
        if free(match.start(), match.end()) and concat[match.start()] == 0:
            width, value = int(match.group(1)), int(match.group(2))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            sites.append(("off_by_one", match.start(), match.end(), "%d'd%d" % (width, value)))
    for match in re.finditer(r"\[([a-z]\w*) ?([+-]) ?1\](?!\.)", line):
        if start <= match.start():
            sites.append(("off_by_one", match.start(), match.end(), "[" + match.group(1) + "]"))
    return sites


def mutate(line, site):
    _, begin, end, text = site
    return line[:begin] + text + line[end:]


# ============================================================================
# Draw
# ============================================================================

def random_source(seed, label):
    """Fixed byte stream for shuf --random-source, from the seed and the pool."""
    handle = tempfile.NamedTemporaryFile(delete=False)
    for counter in range(2048):
        handle.write(hashlib.sha256(("%s:%s:%d" % (seed, label, counter)).encode()).digest())
    handle.close()
    return handle.name


def shuf(items, count, seed, label):
    source = random_source(seed, label)
    try:
        result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                                input="".join(item + "\n" for item in items),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.split("\n")[:-1]


def macro_lines(raw):
    """Indices of the lines that build only when MACRO_DEFINE is set."""
    stack, inside = [], set()
    for number, text in enumerate(raw):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(name == MACRO_DEFINE and word == "ifdef")
            elif word in ("elsif", "else") and stack:
                stack[-1] = False
            elif word == "endif" and stack:
                stack.pop()
        elif any(stack):
            inside.add(number)
    return inside


def candidate_lines(revision):
    files = subprocess.run(["git", "ls-tree", "-r", "--name-only", revision, "rtl/"],
                           capture_output=True, text=True, check=True).stdout.split()
    pool = {}
    for path in sorted(files):
        match = UNIT_OF.match(path)
        if not match:
            continue
        unit = match.group(1) or match.group(2)
        raw = subprocess.run(["git", "show", "%s:%s" % (revision, path)],
                             capture_output=True, text=True, check=True).stdout.split("\n")
        code = strip_comments("\n".join(raw))
        macro = macro_lines(raw)
        for first, last, kind, col, condition in statements(code):
            for number in range(first, last + 1):
                start = col if number == first else 0
                sites = operator_sites(code[number], start, condition and first == last)
                above = text_key(raw, number)
                test = MACRO_TEST.get(unit, UNIT_TEST[unit]) if number in macro else UNIT_TEST[unit]
                if sites and above is not None:
                    pool[(path, number + 1)] = (unit, kind, raw[number], code[number], sites, above, test)
    return pool


def chosen_lines(revision, sources, excluded):
    """(path, line) of the revision that the --from sources give, less the excluded files."""
    files = set(subprocess.run(["git", "ls-tree", "-r", "--name-only", revision, "rtl/"],
                               capture_output=True, text=True, check=True).stdout.split())
    lines = set()
    for source in sources:
        if source in files:
            count = subprocess.run(["git", "show", "%s:%s" % (revision, source)],
                                   capture_output=True, text=True, check=True).stdout.count("\n")
            lines.update((source, number) for number in range(1, count + 2))
            continue

        # Lines added or changed since the commit, from the new side of the hunks
        diff = subprocess.run(["git", "diff", "-U0", "--no-renames", source, revision, "--", "rtl/"],
                              capture_output=True, text=True, check=True).stdout
        path = None
        for text in diff.split("\n"):
            if text.startswith("+++ "):
                path = text[6:] if text.startswith("+++ b/") else None
            hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            if hunk and path:
                first, count = int(hunk.group(1)), int(hunk.group(2) or "1")
                lines.update((path, number) for number in range(first, first + count))
    return {site for site in lines if site[0] not in excluded}


def text_key(raw, number, most=4):
    """Above text that makes the line's text pick it alone, "" when none is needed, None when none does."""
    old = raw[number].strip()
    above = [text.strip() for text in raw[:number] if text.strip()]
    for size in range(0, most + 1):
        context = above[len(above) - size:] if size else []
        previous, count = [], 0
        for text in raw:
            if text.strip() == old and previous[len(previous) - len(context):] == context:
                count += 1
            if text.strip():
                previous.append(text.strip())
        if count == 1:
            return "\\n".join(context)
    return None


def quotas(weights, total):
    """Largest remainder split of total over the weights, one at least each."""
    share = {key: max(1, int(total * weight / sum(weights.values()))) for key, weight in weights.items()}
    remainders = sorted(weights, key=lambda key: total * weights[key] / sum(weights.values()) - share[key],
                        reverse=True)
    for key in remainders[:max(0, total - sum(share.values()))]:
        share[key] += 1
    return share


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as table:
            for line in table:
                if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                    continue
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table.")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--revision", default="HEAD")
    parser.add_argument("--unit", help="draw from this unit only")
    parser.add_argument("--class", dest="kind", choices=["control", "datapath"], help="draw this class only")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--from", dest="sources", action="append", default=[],
                        help="draw only from the lines changed since this commit, or from every line of this "
                             "file (repeatable)")
    parser.add_argument("--exclude", action="append", default=[], help="never draw from this file (repeatable)")
    parser.add_argument("--list", action="store_true", help="print the pool sizes and draw nothing")
    args = parser.parse_args()

    pool = candidate_lines(args.revision)
    if args.sources or args.exclude:
        allowed = chosen_lines(args.revision, args.sources, set(args.exclude)) if args.sources else None
        pool = {site: entry for site, entry in pool.items()
                if site[0] not in args.exclude and (allowed is None or site in allowed)}
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    groups = {}
    for site, (unit, kind, raw, _, _, _, _) in pool.items():
        if (site[0], raw.strip()) not in taken and args.unit in (None, unit) and args.kind in (None, kind):
            groups.setdefault(unit, {}).setdefault(kind, []).append("%s:%d" % site)

    if args.list:
        for unit in sorted(groups):
            print("%-8s control %4d  datapath %4d" % (unit, len(groups[unit].get("control", [])),
                                                     len(groups[unit].get("datapath", []))))
        return 0

    # Unit shares by lines of logic, then half control and half datapath
    share = quotas({unit: sum(map(len, kinds.values())) for unit, kinds in groups.items()}, args.count)
    split = {}
    extra_to_control = True
    for unit in sorted(share, key=lambda unit: (-share[unit], unit)):
        control = share[unit] // 2
        if share[unit] % 2:
            control += 1 if extra_to_control else 0
            extra_to_control = not extra_to_control
        if args.kind:
            control = share[unit] if args.kind == "control" else 0
        split[unit] = {"control": control, "datapath": share[unit] - control}

    drawn = []
    for unit in sorted(split):
        for kind in ("control", "datapath"):
            label = "%s:%s" % (unit, kind)
            for item in shuf(groups[unit].get(kind, []), split[unit][kind], args.seed, label):
                path, number = item.rsplit(":", 1)
                drawn.append((path, int(number)))

    commit = subprocess.run(["git", "rev-parse", "--short", args.revision],
                            capture_output=True, text=True, check=True).stdout.strip()
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    note = ""
    if args.sources or args.exclude:
        note = "Drawn with --count %d%s." % (args.count, "".join(" --from " + source for source in args.sources) +
                                            "".join(" --exclude " + path for path in args.exclude))
    new_rows = []
    for path, number in sorted(drawn):
        unit, kind, raw, code, sites, above, test = pool[(path, number)]
        names = ["%s@%d" % (site[0], site[1]) for site in sites]
        site = sites[names.index(shuf(names, 1, args.seed, "%s:%d" % (path, number))[0])]
        new = mutate(raw, site).strip()
        if not raw.startswith(code) or new == raw.strip():
            sys.exit("draw.py: cannot apply %s on %s:%d" % (site[0], path, number))
        new_rows.append({"id": "M%02d" % next_id, "file": path, "line": str(number), "unit": unit,
                         "class": kind, "operator": site[0], "test": test, "state": "live",
                         "draw": "seed %s on %s" % (args.seed, commit), "above": above, "old": raw.strip(), "new": new,
                         "note": note})
        next_id += 1

    fresh = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    with open(args.table, "a") as table:
        if fresh:
            table.write(TABLE_HEAD + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in new_rows:
        print("%s %s:%s %s %s %s" % (row["id"], row["file"], row["line"], row["class"], row["operator"], row["new"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
