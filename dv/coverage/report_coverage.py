#!/usr/bin/env python3
# =============================================================================
# report_coverage.py : RTL line, branch and cover point report
# =============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

COVER_MACRO = re.compile(r"`CM_COVER\(\s*(\w+)\s*,")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_LINE = re.compile(r"^(\d+) passed, (\d+) failed$")
RESULT_LINE = re.compile(r"^(PASS|FAIL) (\S+?):?(\s|$)")
DECISION_ARMS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}

BRANCH_NOTE = """\
Lines are the source lines inside Verilator's line coverage blocks. A line is
hit when a block, arm or case item that contains it ran at least once.
Branches are the decision arms of --coverage-line: each if and else arm (an if
without else has an implicit else arm), each arm of ?:, and each case item
including default. An arm is hit when it was taken at least once in any
instance of its module, in any bench. An exclusion takes away the lines and
arms of its range that were never reached; reached ones stay counted."""


class CoverageError(Exception):
    pass


# =============================================================================
# Runs and data files
# =============================================================================
def check_runs(runs_file, dat_dir, log_dir):
    with open(runs_file) as handle:
        runs = [line.strip() for line in handle if line.strip()]
    if not runs:
        raise CoverageError(f"{runs_file}: no runs listed")

    problems = []
    failures = []
    dat_files = []
    totals = [0, 0]
    times = {}
    for run in runs:
        time_file = os.path.join(log_dir, f"{run}.time")
        if os.path.exists(time_file):
            with open(time_file) as handle:
                text = handle.read().strip()
            times[run] = int(text) if text.isdigit() else 0
        files = sorted(glob.glob(os.path.join(dat_dir, f"{run}_*.dat")))
        if not files:
            problems.append(f"{run}: no coverage data file")
        dat_files += files

        log = os.path.join(log_dir, f"{run}.log")
        if not os.path.exists(log):
            problems.append(f"{run}: no log")
            continue
        summary = None
        with open(log, errors="replace") as handle:
            for line in handle:
                line = line.rstrip("\n")
                match = SUMMARY_LINE.match(line)
                if match:
                    summary = match
                match = RESULT_LINE.match(line)
                if match and match.group(1) == "FAIL":
                    failures.append(f"{run}: {line}")
        if summary is None:
            problems.append(f"{run}: the run did not finish (no summary line in its log)")
        else:
            totals[0] += int(summary.group(1))
            totals[1] += int(summary.group(2))
    return runs, dat_files, problems, failures, totals, times


# =============================================================================
# Coverage data
# =============================================================================
def parse_lines(span, where):
    lines = set()
    for part in span.split(","):
        bounds = part.split("-")
        if len(bounds) not in (1, 2) or not all(b.isdigit() for b in bounds):
            raise CoverageError(f"{where}: cannot parse line span '{span}'")
        lines.update(range(int(bounds[0]), int(bounds[-1]) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            where = f"{path}:{number}"
            if not line or line.startswith("#"):
                continue
            match = POINT_LINE.match(line)
            if not match:
                raise CoverageError(f"{where}: cannot parse '{line[:60]}'")
            fields = match.group(1).split("\x01")
            if fields[0] != "":
                raise CoverageError(f"{where}: cannot parse the point keys")
            keys = {}
            for field in fields[1:]:
                if "\x02" not in field:
                    raise CoverageError(f"{where}: cannot parse key '{field}'")
                key, value = field.split("\x02", 1)
                keys[key] = value
            for key in ("f", "l", "page", "o", "h"):
                if key not in keys:
                    raise CoverageError(f"{where}: point without key '{key}'")
            if not keys["l"].isdigit():
                raise CoverageError(f"{where}: cannot parse line number '{keys['l']}'")
            kind = keys["page"].split("/")[0]
            if kind not in ("v_line", "v_branch", "v_user"):
                raise CoverageError(f"{where}: unexpected point type '{keys['page']}'")
            keys["kind"] = kind
            keys["count"] = int(match.group(2))
            keys["lines"] = parse_lines(keys["S"], where) if "S" in keys else set()
            keys["where"] = where
            points.append(keys)
    return points


def rtl_name(path, rtl_dir):
    relative = os.path.relpath(os.path.normpath(path), rtl_dir)
    if relative.startswith("..") or os.path.isabs(relative):
        return None
    return relative


def aggregate(points, rtl_dir):
    """Sum each point over instances and builds: line and arm counts per file."""
    line_hits = defaultdict(lambda: defaultdict(int))
    arms = defaultdict(lambda: defaultdict(int))
    user = defaultdict(int)
    for point in points:
        name = rtl_name(point["f"], rtl_dir)
        if name is None:
            continue
        if point["kind"] == "v_user":
            user[(name, point["o"])] += point["count"]
            continue
        for line in point["lines"]:
            line_hits[name][line] += point["count"]
        if point["o"] in DECISION_ARMS:
            arm = (int(point["l"]), int(point.get("n", "0")), point["o"])
            arms[name][arm] += point["count"]
        elif point["o"] != "block":
            raise CoverageError(f"{point['where']}: unexpected line point '{point['o']}'")
    return line_hits, arms, user


# =============================================================================
# Exclusions
# =============================================================================
def read_exclusions(path, rtl_dir):
    exclusions = []
    if not os.path.exists(path):
        raise CoverageError(f"{path}: exclusion file missing")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            where = f"{path}:{number}"
            if len(parts) < 3:
                raise CoverageError(f"{where}: needs file, line or range, and reason")
            name, span, reason = parts
            if not os.path.exists(os.path.join(rtl_dir, name)):
                raise CoverageError(f"{where}: no file {name} in the RTL")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                raise CoverageError(f"{where}: cannot parse line range '{span}'")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                raise CoverageError(f"{where}: empty line range '{span}'")
            exclusions.append({"file": name, "first": first, "last": last, "reason": reason,
                               "where": where, "lines": 0, "arms": 0})
    return exclusions


def apply_exclusions(exclusions, line_hits, arms, rtl_dir):
    """Take away the lines and arms of each range that were never reached.

    Reached lines and arms inside a range stay counted as hit. A range that
    takes nothing away is stale and fails the report."""
    problems = []
    for item in exclusions:
        span = range(item["first"], item["last"] + 1)
        lines = line_hits.get(item["file"], {})
        file_arms = arms.get(item["file"], {})
        for line in [n for n in span if n in lines and lines[n] == 0]:
            del lines[line]
            item["lines"] += 1
        for arm in [a for a in file_arms if a[0] in span and file_arms[a] == 0]:
            del file_arms[arm]
            item["arms"] += 1
        if item["lines"] == 0 and item["arms"] == 0:
            problems.append(f"{item['where']}: the exclusion takes away no unreached line or arm")
        with open(os.path.join(rtl_dir, item["file"])) as handle:
            source = handle.read().split("\n")
        item["text"] = source[item["first"] - 1].strip() if item["first"] <= len(source) else ""
    return problems


# =============================================================================
# Cover points
# =============================================================================
def declared_covers(rtl_dir):
    covers = []
    for path in sorted(glob.glob(os.path.join(rtl_dir, "*.sv"))):
        with open(path) as handle:
            text = handle.read()
        for match in COVER_MACRO.finditer(text):
            if text.rfind("`define", 0, match.start()) > text.rfind("\n", 0, match.start()):
                continue
            line = text.count("\n", 0, match.start()) + 1
            covers.append((os.path.basename(path), line, match.group(1)))
    return covers


# =============================================================================
# Report
# =============================================================================
def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    start = previous = None
    for value in numbers:
        if start is None:
            start = previous = value
        elif value == previous + 1:
            previous = value
        else:
            out.append(f"{start}" if start == previous else f"{start}-{previous}")
            start = previous = value
    if start is not None:
        out.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ",".join(out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="RTL coverage from Verilator data files")
    parser.add_argument("--runs", required=True, help="run names, one a line")
    parser.add_argument("--dat", required=True, help="folder of the data files")
    parser.add_argument("--log", required=True, help="folder of the run logs")
    parser.add_argument("--rtl", required=True, help="RTL folder")
    parser.add_argument("--exclusions", required=True, help="exclusion file")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--min", type=float, default=90.0, help="minimum total percentage")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()
    rtl_dir = os.path.normpath(args.rtl)

    out = []
    errors = []

    def emit(text=""):
        out.append(text)
        print(text)

    try:
        runs, dat_files, problems, failures, totals, times = check_runs(args.runs, args.dat, args.log)
        errors += problems
        if not dat_files:
            raise CoverageError("no coverage data file at all")

        merged = os.path.join(args.out, "merged.dat")
        subprocess.run([args.verilator_coverage, "-write", merged] + dat_files, check=True,
                       stdout=subprocess.DEVNULL)
        annotate = os.path.join(args.out, "annotate")
        subprocess.run([args.verilator_coverage, "--annotate", annotate, "--annotate-min", "1",
                        "--annotate-points", merged], check=True, stdout=subprocess.DEVNULL)

        line_hits, arms, user = aggregate(read_points(merged), rtl_dir)
        exclusions = read_exclusions(args.exclusions, rtl_dir)
        errors += apply_exclusions(exclusions, line_hits, arms, rtl_dir)
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: ERROR {error}")
        return 1

    # Coverage table
    emit(BRANCH_NOTE)
    emit()
    emit(f"Runs: {len(runs)}, data files: {len(dat_files)}, "
         f"tests {totals[0]} passed, {totals[1]} failed")
    slowest = sorted(times.items(), key=lambda item: -item[1])[:5]
    if slowest:
        emit("Slowest runs: " + ", ".join(f"{run} {seconds} s" for run, seconds in slowest))
    emit()
    header = f"{'file':<26} {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}"
    emit(header)
    emit("-" * len(header))
    total = [0, 0, 0, 0]
    for name in sorted(set(line_hits) | set(arms)):
        lines = line_hits.get(name, {})
        file_arms = arms.get(name, {})
        row = [sum(1 for c in lines.values() if c > 0), len(lines),
               sum(1 for c in file_arms.values() if c > 0), len(file_arms)]
        total = [a + b for a, b in zip(total, row)]
        emit(f"{name:<26} {row[0]:>5}/{row[1]:<5} {percent(row[0], row[1]):>6.1f}  "
             f"{row[2]:>5}/{row[3]:<5} {percent(row[2], row[3]):>6.1f}")
    emit("-" * len(header))
    line_pct = percent(total[0], total[1])
    arm_pct = percent(total[2], total[3])
    emit(f"{'total':<26} {total[0]:>5}/{total[1]:<5} {line_pct:>6.1f}  "
         f"{total[2]:>5}/{total[3]:<5} {arm_pct:>6.1f}")
    emit()

    # Cover points
    emit("Cover points (CM_COVER), hits summed over instances:")
    declared = declared_covers(rtl_dir)
    seen = set()
    for name, line, cover in declared:
        key = (name, cover)
        seen.add(key)
        where = f"{name}:{line}"
        if key not in user:
            emit(f"  {where:<28} {cover:<28} not in any instrumented build")
            errors.append(f"cover point {name}:{line} {cover} is in no instrumented build")
        else:
            emit(f"  {where:<28} {cover:<28} {user[key]:>10}")
            if user[key] == 0:
                errors.append(f"cover point {name}:{line} {cover} was never hit")
    for key in sorted(set(user) - seen):
        emit(f"  {key[0]:<28} {key[1]:<28} {user[key]:>10}  (not a CM_COVER point)")
    hit_covers = sum(1 for n, _, c in declared if user.get((n, c), 0) > 0)
    emit(f"  {hit_covers} of {len(declared)} cover points hit")
    emit()

    # Exclusions
    emit("Exclusions:")
    if not exclusions:
        emit("  none")
    for item in exclusions:
        emit(f"  {item['file']}:{item['first']}-{item['last']}: {item['lines']} lines, "
             f"{item['arms']} arms taken away; first line '{item['text']}'")
        emit(f"    {item['reason']}")
    emit()

    # Misses
    emit("Lines and arms never reached (annotated sources in "
         f"{os.path.join(args.out, 'annotate')}):")
    for name in sorted(set(line_hits) | set(arms)):
        missed_lines = [n for n, c in line_hits.get(name, {}).items() if c == 0]
        missed_arms = sorted({a[0] for a, c in arms.get(name, {}).items() if c == 0})
        if missed_lines or missed_arms:
            emit(f"  {name}")
            if missed_lines:
                emit(f"    lines {ranges(missed_lines)}")
            if missed_arms:
                emit(f"    arms on lines {ranges(missed_arms)}")
    emit()

    if failures:
        emit("Failing tests (their coverage still counts; the test target reports them):")
        for failure in failures:
            emit(f"  {failure}")
        emit()

    if line_pct < args.min:
        errors.append(f"line coverage {line_pct:.1f}% is under {args.min:g}%")
    if arm_pct < args.min:
        errors.append(f"branch coverage {arm_pct:.1f}% is under {args.min:g}%")
    for error in errors:
        emit(f"coverage: ERROR {error}")
    emit(f"coverage: lines {line_pct:.1f}%, branches {arm_pct:.1f}%, cover points "
         f"{hit_covers}/{len(declared)}: {'FAIL' if errors else 'PASS'}")

    with open(os.path.join(args.out, "coverage_report.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
