#!/usr/bin/env python3
# =============================================================================
# report_coverage.py : RTL line, branch and cover point report
# =============================================================================

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

POINT = re.compile(r"^C '\x01(.*)' (\d+)$")
COVER_MACRO = re.compile(r"^\s*`CM_COVER\(\s*(\w+)\s*,", re.M)
ARMS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}
COVERAGE_FILE = "+verilator+coverage+file+"


def fail(message):
    sys.exit(f"coverage: ERROR {message}")


# The run list of the test runner holds a name, a kind and a command a line;
# the runs that write coverage data are those of the report
def check_runs(args):
    runs = []
    for line in open(args.runs):
        name, _, command = line.rstrip("\n").split("\t", 2)
        if COVERAGE_FILE in command:
            runs.append(name)
    if not runs:
        fail(f"{args.runs}: no coverage runs listed")
    for suite in args.suites:
        if not any(run == suite or run.startswith(suite + ".") for run in runs):
            fail(f"{args.runs}: no run of {suite}")
    data, failures = [], []
    for run in runs:
        files = [path for path in glob.glob(os.path.join(args.dat, f"{glob.escape(run)}_*.dat"))
                 if re.fullmatch(re.escape(run) + r"_\d+\.dat", os.path.basename(path))]
        if not files:
            fail(f"{run}: no coverage data file")
        data += sorted(files)
        log = open(os.path.join(args.log, f"{run}.log"), errors="replace").read()
        if not re.search(r"^\d+ passed, \d+ failed$", log, re.M):
            fail(f"{run}: the run did not finish (no summary line in its log)")
        failures += [f"  {run}: {line}" for line in re.findall(r"^FAIL .*$", log, re.M)]
    return runs, data, failures


# A line is hit when any line or branch point spanning it counted. An arm is a
# decision point (if, else, elsif, ?: or case item) keyed by line and column,
# summed over instances and builds. The annotated sources and the info file
# list a point on every line it spans and drop its column, so arms are counted
# from the merged data file instead.
def read_points(path, rtl):
    lines = collections.defaultdict(collections.Counter)
    arms = collections.defaultdict(collections.Counter)
    covers = collections.Counter()
    for number, text in enumerate(open(path, encoding="latin-1"), 1):
        match = POINT.match(text.rstrip("\n"))
        if not match and (text.startswith("#") or not text.strip()):
            continue
        try:
            keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01"))
            name = os.path.relpath(os.path.normpath(keys["f"]), rtl)
            kind, count = keys["page"].split("/")[0], int(match.group(2))
            if name.startswith(".."):
                continue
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
    return lines, arms, covers


def apply_exclusions(path, rtl, lines, arms, errors):
    """Take away the never reached lines and arms of each range"""
    taken = []
    for number, text in enumerate(open(path), 1):
        where = f"{path}:{number}"
        if not text.strip() or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(\d+)(?:-(\d+))?\s+\S.*", text.strip())
        if not match:
            fail(f"{where}: needs file, line or range, and reason")
        name, first = match.group(1), int(match.group(2))
        span = range(first, int(match.group(3) or first) + 1)
        if not os.path.exists(os.path.join(rtl, name)):
            fail(f"{where}: no file {name} in the RTL")
        if name not in lines:
            fail(f"{where}: no section for {name} in the coverage data")
        gone = [n for n in span if lines[name].get(n) == 0]
        gone_arms = [a for a, count in arms[name].items() if a[0] in span and count == 0]
        if not gone and not gone_arms:
            errors.append(f"{where}: the exclusion takes away no unreached line or arm")
        for n in gone:
            del lines[name][n]
        for a in gone_arms:
            del arms[name][a]
        taken.append(f"  {name}:{span[0]}-{span[-1]}: {len(gone)} lines, {len(gone_arms)} arms")
    return taken


def main():
    parser = argparse.ArgumentParser(description="RTL coverage from Verilator data files")
    for option in ("runs", "dat", "log", "rtl", "exclusions", "out"):
        parser.add_argument(f"--{option}", required=True)
    parser.add_argument("--suites", nargs="+", default=[],
                        help="runs or listed suites that must have written data")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--skip", nargs="*", default=[],
                        help="file patterns of a block that no build instruments yet")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()
    rtl, tool = os.path.normpath(args.rtl), args.verilator_coverage
    merged, annotate = os.path.join(args.out, "merged.dat"), os.path.join(args.out, "annotate")

    try:
        runs, data, failures = check_runs(args)
        quiet = {"check": True, "stdout": subprocess.DEVNULL}
        subprocess.run([tool, "-write", merged] + data, **quiet)
        subprocess.run([tool, "--annotate", annotate, "--annotate-min", "1", "--annotate-points",
                        merged], **quiet)
        lines, arms, covers = read_points(merged, rtl)
        errors = []
        taken = apply_exclusions(args.exclusions, rtl, lines, arms, errors)
    except (OSError, subprocess.CalledProcessError) as error:
        fail(error)

    # Cover points of the RTL against the counted ones
    declared = []
    for path in sorted(glob.glob(os.path.join(rtl, "*.sv"))):
        if any(fnmatch.fnmatch(os.path.basename(path), pattern) for pattern in args.skip):
            continue
        text = open(path).read()
        for match in COVER_MACRO.finditer(text):
            key = (os.path.basename(path), match.group(1))
            where = f"{key[0]}:{text.count(chr(10), 0, match.start(1)) + 1} {key[1]}"
            declared.append(key)
            if key not in covers:
                errors.append(f"cover point {where} is in no instrumented build")
            elif covers[key] == 0:
                errors.append(f"cover point {where} was never hit")
    cover_hit = sum(1 for key in declared if covers[key])

    print(f"Runs {len(runs)}, data files {len(data)}, annotated sources in {annotate}")
    if args.skip:
        print(f"Not instrumented, so not reported: {' '.join(args.skip)}")
    figures = []
    for title, table in (("lines", lines), ("branches", arms)):
        hit = sum(1 for counts in table.values() for count in counts.values() if count)
        total = sum(len(counts) for counts in table.values())
        percent = 100.0 * hit / max(total, 1)
        figures.append(f"{title} {percent:.1f}%")
        print(f"{title.capitalize():<12} {hit:>5} of {total:<5} {percent:5.1f}%")
        if percent < args.min:
            errors.append(f"{title} coverage {percent:.1f}% is under {args.min:g}%")
    print(f"Cover points {cover_hit:>5} of {len(declared)}")
    print("Exclusions:\n" + ("\n".join(taken) or "  none"))
    print("Never reached:")
    for name in sorted(set(lines) | set(arms)):
        missed_lines = sorted(n for n, count in lines[name].items() if count == 0)
        missed_arms = sorted({arm[0] for arm, count in arms[name].items() if count == 0})
        for title, missed in (("lines", missed_lines), ("arms on lines", missed_arms)):
            if missed:
                print(f"  {name} {title} {', '.join(map(str, missed))}")
    if failures:
        print("Failing tests (their coverage still counts):\n" + "\n".join(failures))

    for error in errors:
        print(f"coverage: ERROR {error}")
    print(f"coverage: {', '.join(figures)}, cover points {cover_hit}/{len(declared)}: "
          f"{'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
