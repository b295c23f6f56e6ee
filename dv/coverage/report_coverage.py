#!/usr/bin/env python3
# =============================================================================
# report_coverage.py : RTL line, branch and cover point report by block
# =============================================================================

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

POINT = re.compile(r"^C '\x01(.*)' (\d+)$")
COVER_MACRO = re.compile(r"^\s*`CM_COVER\(\s*(\w+)\s*,", re.M)
PROCESS = re.compile(r"^\s*always", re.M)
ARMS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}
COVERAGE_FILE = "+verilator+coverage+file+"


def fail(message):
    sys.exit(f"coverage: ERROR {message}")


class Block:
    """Runs of one part of the design and the RTL files they report on"""

    def __init__(self, words, rtl):
        self.name, fields = words[0], {}
        for word in words[1:]:
            key, sep, value = word.partition("=")
            if not sep or key not in ("suites", "lists", "scope") or key in fields:
                fail(f"block {self.name}: '{word}' is not suites=, lists= or scope=")
            fields[key] = [item for item in value.split(",") if item]
        if not fields.get("suites") or not fields.get("lists"):
            fail(f"block {self.name}: needs suites= and lists=")
        self.suites, self.scope = fields["suites"], set(fields.get("scope", []))
        self.files = []
        for listing in fields["lists"]:
            for line in open(listing):
                word = line.split()[0] if line.split() else ""
                if word and not word.startswith(("#", "//", "+")) and word not in self.files:
                    self.files.append(word)
        for name in self.files:
            if not os.path.exists(os.path.join(rtl, name)):
                fail(f"block {self.name}: no file {name} in the RTL")
        self.runs, self.data = [], []

    def holds(self, run):
        return any(run == suite or run.startswith(suite + ".") for suite in self.suites)

    def in_scope(self, hierarchy):
        return not self.scope or bool(self.scope & set(hierarchy.split(".")))


# The run list of the test runner holds a name, a kind and a command a line;
# the runs that write coverage data are those of the report, and each belongs
# to one block
def check_runs(args, blocks):
    runs = []
    for line in open(args.runs):
        name, _, command = line.rstrip("\n").split("\t", 2)
        if COVERAGE_FILE in command:
            runs.append(name)
    if not runs:
        fail(f"{args.runs}: no coverage runs listed")
    failures = []
    for run in runs:
        owners = [block for block in blocks if block.holds(run)]
        if len(owners) != 1:
            fail(f"{run}: the run belongs to {len(owners)} blocks instead of one")
        files = [path for path in glob.glob(os.path.join(args.dat, f"{glob.escape(run)}_*.dat"))
                 if re.fullmatch(re.escape(run) + r"_\d+\.dat", os.path.basename(path))]
        if not files:
            fail(f"{run}: no coverage data file")
        owners[0].runs.append(run)
        owners[0].data += sorted(files)
        log = open(os.path.join(args.log, f"{run}.log"), errors="replace").read()
        if not re.search(r"^\d+ passed, \d+ failed$", log, re.M):
            fail(f"{run}: the run did not finish (no summary line in its log)")
        failures += [f"  {run}: {line}" for line in re.findall(r"^FAIL .*$", log, re.M)]
    for block in blocks:
        for suite in block.suites:
            if not any(run == suite or run.startswith(suite + ".") for run in block.runs):
                fail(f"{args.runs}: no run of {suite} for block {block.name}")
    return runs, failures


# A line is hit when any line or branch point spanning it counted. An arm is a
# decision point (if, else, elsif, ?: or case item) keyed by line and column,
# summed over the instances in scope and the builds. The annotated sources and
# the info file list a point on every line it spans and drop its column, so
# arms are counted from the merged data file instead. Points of instances out
# of scope are dropped from the block's copy of the merged file.
def read_points(path, rtl, block):
    lines = collections.defaultdict(collections.Counter)
    arms = collections.defaultdict(collections.Counter)
    covers = collections.Counter()
    kept, foreign = [], collections.Counter()
    for number, text in enumerate(open(path, encoding="latin-1"), 1):
        match = POINT.match(text.rstrip("\n"))
        if not match and (text.startswith("#") or not text.strip()):
            kept.append(text)
            continue
        try:
            keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01"))
            name = os.path.relpath(os.path.normpath(keys["f"]), rtl)
            kind, count = keys["page"].split("/")[0], int(match.group(2))
            if name.startswith("..") or not block.in_scope(keys["h"]):
                continue
            if name not in block.files:
                foreign[name] += 1
                continue
            kept.append(text)
            if kind == "v_user":
                covers[(name, keys["o"])] += count
                continue
            if kind not in ("v_line", "v_branch"):
                raise ValueError
            for span in filter(None, keys.get("S", "").split(",")):
                first, _, last = span.partition("-")
                for n in range(int(first), int(last or first) + 1):
                    lines[name][n] += count
            if keys["o"] in ARMS:
                arms[name][(int(keys["l"]), int(keys.get("n", 0)), keys["o"])] += count
            elif keys["o"] != "block":
                raise ValueError
        except (AttributeError, KeyError, ValueError):
            fail(f"{path}:{number}: cannot parse '{text.strip()[:60]}'")
    if foreign:
        fail(f"block {block.name}: points in files outside its lists: {', '.join(sorted(foreign))}")
    with open(path, "w", encoding="latin-1") as out:
        out.writelines(kept)
    return lines, arms, covers


# An exclusion names its lines by number or range, or by content: /START/
# takes the one line that matches START, /START/+N that line and the N after
# it, and /START/../END/ that line through the next line matching END. START
# must match exactly one line of the file, so that a rework of the file either
# keeps the exclusion on the same code or fails the report.
def exclusion_span(where, path, field):
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", field)
    if match:
        return range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1)
    match = re.fullmatch(r"/(.+?)/(?:\+(\d+)|\.\./(.+)/)?", field)
    if not match:
        fail(f"{where}: '{field}' is neither a line, a range nor a /pattern/")
    try:
        start, end = re.compile(match.group(1)), re.compile(match.group(3) or "$^")
    except re.error as error:
        fail(f"{where}: {error}")
    text = open(path).read().split("\n")
    starts = [n for n, line in enumerate(text, 1) if start.search(line)]
    if len(starts) != 1:
        fail(f"{where}: /{match.group(1)}/ matches {len(starts)} lines instead of one")
    first = starts[0]
    if match.group(2):
        return range(first, first + int(match.group(2)) + 1)
    if match.group(3):
        ends = [n for n in range(first + 1, len(text) + 1) if end.search(text[n - 1])]
        if not ends:
            fail(f"{where}: no line after line {first} matches /{match.group(3)}/")
        return range(first, ends[0] + 1)
    return range(first, first + 1)


def read_exclusions(path, rtl, blocks):
    exclusions = []
    for number, text in enumerate(open(path), 1):
        where = f"{path}:{number}"
        if not text.strip() or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\S+)\s+\S.*", text.strip())
        if not match:
            fail(f"{where}: needs file, lines and reason")
        name = match.group(1)
        if not os.path.exists(os.path.join(rtl, name)):
            fail(f"{where}: no file {name} in the RTL")
        if not any(name in block.files for block in blocks):
            fail(f"{where}: {name} is in no block")
        field = match.group(2)
        if field.startswith("cover:"):
            if not any(point == field[6:] for _, point, _ in declared_covers(rtl, [name])):
                fail(f"{where}: no cover point {field[6:]} in {name}")
            span = None
        else:
            span = exclusion_span(where, os.path.join(rtl, name), field)
        exclusions.append((where, name, field, span))
    return exclusions


def apply_exclusions(exclusions, block, lines, arms):
    """Take away the never reached lines and arms of each range of the block"""
    taken, used = [], set()
    for where, name, field, span in exclusions:
        if name not in block.files or span is None:
            continue
        if name not in lines:
            fail(f"{where}: no section for {name} in the coverage data of block {block.name}")
        gone = [n for n in span if lines[name].get(n) == 0]
        gone_arms = [a for a, count in arms[name].items() if a[0] in span and count == 0]
        if gone or gone_arms:
            used.add(where)
        for n in gone:
            del lines[name][n]
        for a in gone_arms:
            del arms[name][a]
        taken.append(f"  {name} {field} (lines {span[0]}-{span[-1]}): "
                     f"{len(gone)} lines, {len(gone_arms)} arms")
    return taken, used


def declared_covers(rtl, names):
    declared = []
    for name in names:
        text = open(os.path.join(rtl, name)).read()
        for match in COVER_MACRO.finditer(text):
            line = text.count("\n", 0, match.start(1)) + 1
            declared.append((name, match.group(1), line))
    return declared


def report_block(args, block, exclusions, errors):
    rtl, tool = os.path.normpath(args.rtl), args.verilator_coverage
    out = os.path.join(args.out, block.name)
    merged, annotate = os.path.join(out, "merged.dat"), os.path.join(out, "annotate")
    os.makedirs(out, exist_ok=True)
    quiet = {"check": True, "stdout": subprocess.DEVNULL}
    subprocess.run([tool, "-write", merged] + block.data, **quiet)
    lines, arms, covers = read_points(merged, rtl, block)
    subprocess.run([tool, "--annotate", annotate, "--annotate-min", "1", "--annotate-points",
                    merged], **quiet)

    # Every file of the block with a process must have been instrumented
    for name in block.files:
        if PROCESS.search(open(os.path.join(rtl, name)).read()) and name not in lines:
            errors.append(f"{block.name}: {name} holds a process but no coverage point")

    taken, used = apply_exclusions(exclusions, block, lines, arms)

    print(f"Block {block.name}: {len(block.runs)} runs, {len(block.data)} data files, "
          f"annotated sources in {annotate}")
    figures = []
    for title, table in (("lines", lines), ("branches", arms)):
        hit = sum(1 for counts in table.values() for count in counts.values() if count)
        total = sum(len(counts) for counts in table.values())
        percent = 100.0 * hit / max(total, 1)
        figures.append(f"{title} {percent:.1f}%")
        print(f"  {title.capitalize():<12} {hit:>5} of {total:<5} {percent:5.1f}%")
        if total == 0 or percent < args.min:
            errors.append(f"{block.name}: {title} coverage {percent:.1f}% is under {args.min:g}%")

    # A cover point that no input sequence reaches is excluded by name
    excluded = {(name, field[6:]): where for where, name, field, span in exclusions
                if span is None and name in block.files}
    declared, missed = [], []
    for name, point, line in declared_covers(rtl, block.files):
        if (name, point) not in covers:
            errors.append(f"{block.name}: cover point {name}:{line} {point} is in no instrumented build")
        elif covers[(name, point)] == 0 and (name, point) in excluded:
            used.add(excluded[(name, point)])
            taken.append(f"  {name} cover:{point}: never hit, excluded")
            continue
        elif covers[(name, point)] == 0:
            missed.append(f"{name}:{line} {point}")
            errors.append(f"{block.name}: cover point {name}:{line} {point} was never hit")
        declared.append((name, point, line))
    hit = len(declared) - len(missed) - sum(1 for d in declared if (d[0], d[1]) not in covers)
    figures.append(f"cover points {hit}/{len(declared)}")
    print(f"  Cover points {hit:>5} of {len(declared)}")
    print("  Exclusions:\n" + ("\n".join("  " + t for t in taken) or "    none"))
    print("  Never reached:")
    for name in sorted(set(lines) | set(arms)):
        missed_lines = sorted(n for n, count in lines[name].items() if count == 0)
        missed_arms = sorted({arm[0] for arm, count in arms[name].items() if count == 0})
        for title, numbers in (("lines", missed_lines), ("arms on lines", missed_arms)):
            if numbers:
                print(f"    {name} {title} {', '.join(map(str, numbers))}")
    for point in missed:
        print(f"    cover point {point}")
    return f"{block.name} {', '.join(figures)}", used


def main():
    parser = argparse.ArgumentParser(description="RTL coverage from Verilator data files")
    for option in ("runs", "dat", "log", "rtl", "exclusions", "out"):
        parser.add_argument(f"--{option}", required=True)
    parser.add_argument("--block", nargs="+", action="append", required=True,
                        metavar=("NAME", "KEY=VALUE"),
                        help="a block: its name, suites=RUN,... of its runs, lists=FILE.f,... of "
                             "its RTL and, optionally, scope=INSTANCE,... of the instances that count")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()
    rtl = os.path.normpath(args.rtl)

    errors, summary, used = [], [], set()
    try:
        blocks = [Block(words, rtl) for words in args.block]
        if len({block.name for block in blocks}) != len(blocks):
            fail("two blocks have the same name")
        runs, failures = check_runs(args, blocks)
        exclusions = read_exclusions(args.exclusions, rtl, blocks)

        # Cover points of the RTL that no block reports on
        reported = {name for block in blocks for name in block.files}
        others = sorted(os.path.basename(p) for p in glob.glob(os.path.join(rtl, "*.sv")))
        for name, point, line in declared_covers(rtl, [n for n in others if n not in reported]):
            errors.append(f"cover point {name}:{line} {point} is in no block")

        print(f"Runs {len(runs)}")
        for block in blocks:
            figures, block_used = report_block(args, block, exclusions, errors)
            summary.append(figures)
            used |= block_used
    except (OSError, subprocess.CalledProcessError) as error:
        fail(error)

    for where, name, field, span in exclusions:
        if where not in used:
            errors.append(f"{where}: the exclusion takes away no unreached line or arm")
    if failures:
        print("Failing tests (their coverage still counts):\n" + "\n".join(failures))

    for error in errors:
        print(f"coverage: ERROR {error}")
    print(f"coverage: {'; '.join(summary)}: {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
