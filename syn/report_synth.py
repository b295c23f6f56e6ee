#!/usr/bin/env python3
# =============================================================================
# report_synth.py : cells per unit, budgets and corner slacks
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

# =============================================================================
# Budgets
# =============================================================================
# Cell budget of each group of units and the instances that it covers
CONTROLLER_BUDGETS = [
    ("Register port", ["u_regs"], 1500),
    ("Sequencer with store and ROM", ["u_seq"], 3500),
    ("Address and data generators", ["u_addr", "u_bkg_write", "u_bkg_expect"], 1700),
    ("Test bus master and comparator", ["u_tbus", "u_cmp"], 3000),
    ("CAM with payload store", ["u_cam"], 10000),
    ("Compressor and exporter", ["u_exp", "u_exp.u_hsc"], 2300),
    ("Analyzer with queue, and repair unit", ["u_bira", "u_rep"], 4500),
]

BLOCKS = {
    "controller": ("cm_mbist_top", 30000, CONTROLLER_BUDGETS),
    "collar": ("cm_mbist_collar", 1500, []),
    "tbus_stage": ("cm_mbist_tbus_stage", None, []),
}

TOP_LEVEL = "top level"


class ReportError(Exception):
    pass


# =============================================================================
# Cell statistics
# =============================================================================
STAT_IGNORED_LABELS = {
    "wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
    "memories", "memory bits", "processes", "submodules"
}

STAT_ROW = re.compile(r"^\s*(\d+|-)\s+(\S+)\s+(\S.*?)\s*$")
STAT_SKIP = [
    re.compile(r"^\s*$"),
    re.compile(r"^\d+(\.\d+)*\. Printing statistics\.$"),
    re.compile(r"^\s+\+-+(Local )?Count(, excluding| including) submodules\.$"),
    re.compile(r"^\s+\|\s+\+-(Local )?Area(, excluding| including) submodules\.$"),
    re.compile(r"^\s+\|\s+\|\s*$"),
    re.compile(r"^\s+Chip area for (top )?module '.*': [\d.]+$"),
    re.compile(r"^\s+of which used for sequential elements: [\d.]+ \([\d.]+%\)$"),
]
STAT_HEADER = re.compile(r"^=== (.+) ===$")


def unit_of_module(module, top):
    """Instance path of a module named after its instance by the front end."""
    if module == top:
        return TOP_LEVEL
    marker = "$" + top + "."
    if marker not in module:
        raise ReportError(f"module {module} is not named after an instance of {top}")
    return module.split(marker, 1)[1]


def parse_stat(path, top):
    modules = {}
    hierarchy_total = None
    section = None
    hierarchy_rows = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        header = STAT_HEADER.match(line)
        if header:
            section = header.group(1)
            if section != "design hierarchy":
                modules[section] = {"cells": None, "types": {}}
            continue
        if any(pattern.match(line) for pattern in STAT_SKIP):
            continue
        row = STAT_ROW.match(line)
        if not row or section is None:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        count, label = row.group(1), row.group(3)
        if section == "design hierarchy":
            hierarchy_rows += 1
            if label == top and count != "-":
                hierarchy_total = int(count)
            continue
        module = modules[section]
        if label == "cells":
            module["cells"] = int(count)
        elif label.startswith("sg13g2_"):
            module["types"][label] = int(count)
        elif label in STAT_IGNORED_LABELS or count == "-" or label.startswith("cm_"):
            continue
        else:
            raise ReportError(f"{path}:{number}: unknown statistic {label!r}")

    if top not in modules:
        raise ReportError(f"{path}: no statistics of the top module {top}")
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"{path}: module {name} has no cell count")
        if sum(module["types"].values()) != module["cells"]:
            raise ReportError(f"{path}: cell types of {name} do not add up to its count")

    units = {}
    for name, module in modules.items():
        units[unit_of_module(name, top)] = module
    total = sum(module["cells"] for module in units.values())
    if len(units) > 1:
        if hierarchy_rows == 0 or hierarchy_total is None:
            raise ReportError(f"{path}: design hierarchy section missing")
        if hierarchy_total != total:
            raise ReportError(f"{path}: hierarchy total {hierarchy_total} differs from the "
                              f"sum of the modules {total}")
    return units, total


def count_of(module, prefixes):
    return sum(count for cell, count in module["types"].items() if cell.startswith(prefixes))


FLOP_CELLS = ("sg13g2_df", "sg13g2_sdf", "sg13g2_dl")
BUFFER_CELLS = ("sg13g2_buf_",)


# =============================================================================
# Timing
# =============================================================================
TIMING_SKIP = [
    re.compile(r"^\s*$"),
    re.compile(r"^-+$"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^Path (Group|Type): \S+$"),
    re.compile(r"^(Corner|Scene): \S+$"),
    re.compile(r"^\s+Delay\s+Time\s+Description$"),
    re.compile(r"^\s+(-?\d+\.\d+\s+)?-?\d+\.\d+\s+([\^v]\s+)?\S.*$"),
]
TIMING_SECTION = re.compile(r"^section (.+)$")
TIMING_START = re.compile(r"^Startpoint: (\S+)( \(.*\))?$")
TIMING_END = re.compile(r"^Endpoint: (\S+)( \(.*\))?$")
TIMING_SLACK = re.compile(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
TIMING_NONE = re.compile(r"^No paths found\.$")
TIMING_UNROUTED = re.compile(r"^unrouted (nets (\d+)|\S+)$")


def parse_timing(path, counts=None):
    sections = {}
    current = None
    path_open = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = TIMING_SECTION.match(line)
        if match:
            current = sections.setdefault(match.group(1), [])
            continue
        if current is None:
            raise ReportError(f"{path}:{number}: line outside a section: {line!r}")
        match = TIMING_UNROUTED.match(line)
        if match and counts is not None:
            if match.group(2) is not None:
                counts["unrouted"] = int(match.group(2))
            continue
        match = TIMING_START.match(line)
        if match:
            path_open = {"start": pin_name(match)}
            continue
        match = TIMING_END.match(line)
        if match:
            if path_open is None:
                raise ReportError(f"{path}:{number}: endpoint without startpoint")
            path_open["end"] = pin_name(match)
            continue
        match = TIMING_SLACK.match(line)
        if match:
            if path_open is None or "end" not in path_open:
                raise ReportError(f"{path}:{number}: slack without a path")
            path_open["slack"] = float(match.group(1))
            current.append(path_open)
            path_open = None
            continue
        if TIMING_NONE.match(line) or any(pattern.match(line) for pattern in TIMING_SKIP):
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    if path_open is not None:
        raise ReportError(f"{path}: path without slack at the end")
    return sections


def pin_name(match):
    """Start or end point, with ports marked by a leading colon."""
    description = match.group(2) or ""
    return (":" if " port " in description else "") + match.group(1)


def unit_of_pin(name):
    if name.startswith(":"):
        return "port"
    if "/" in name:
        return name.split("/", 1)[0]
    return TOP_LEVEL


def describe(timing_path):
    start, end = timing_path["start"], timing_path["end"]
    return (f"{timing_path['slack']:8.3f}  {start.lstrip(':')} ({unit_of_pin(start)})"
            f" -> {end.lstrip(':')} ({unit_of_pin(end)})")


# =============================================================================
# Report
# =============================================================================
def report(block, reports):
    top, total_budget, budgets = BLOCKS[block]
    units, total = parse_stat(reports / "synth_stat.txt", top)
    timing = parse_timing(reports / "synth_timing.rpt")
    failed = False

    print(f"{block} ({top}), synthesis, cells per unit")
    for unit in sorted(units):
        module = units[unit]
        print(f"  {unit:<24} {module['cells']:>7}   flops {count_of(module, FLOP_CELLS):>5}"
              f"   buffers {count_of(module, BUFFER_CELLS):>5}")

    if budgets:
        print("budgets")
        covered = set()
        for label, members, budget in budgets:
            missing = [member for member in members if member not in units]
            if missing:
                raise ReportError(f"no statistics of {', '.join(missing)}")
            covered.update(members)
            cells = sum(units[member]["cells"] for member in members)
            verdict = "within" if cells <= budget else "OVER"
            print(f"  {label:<40} {cells:>7} / {budget:>6}  {verdict}")
        extra = sorted(set(units) - covered - {TOP_LEVEL})
        if extra:
            raise ReportError(f"units outside every budget row: {', '.join(extra)}")
    if total_budget is not None:
        verdict = "within" if total < total_budget else "OVER"
        print(f"  {'Total':<40} {total:>7} / {total_budget:>6}  {verdict}")
    else:
        print(f"  {'Total':<40} {total:>7}")

    for required in ["worst", "outputs", "reset"]:
        if required not in timing:
            raise ReportError(f"timing section {required} missing")
    for unit in units:
        if unit != TOP_LEVEL and "." not in unit and f"unit {unit}" not in timing:
            raise ReportError(f"timing section of unit {unit} missing")
    if not timing["worst"]:
        raise ReportError("no data path was timed")

    print("slow corner, setup, data paths (slack, start -> end)")
    data_paths = [path for name, paths in timing.items() if name != "reset" for path in paths]
    worst = min(data_paths, key=lambda path: path["slack"])
    print(f"  worst   {describe(worst)}")
    for name in sorted(timing):
        if name.startswith("unit "):
            paths = timing[name]
            text = describe(paths[0]) if paths else "no endpoint in the unit"
            print(f"  {name[5:]:<14} {text}")
    if timing["outputs"]:
        print(f"  outputs        {describe(timing['outputs'][0])}")
    if worst["slack"] < 0.0:
        print("FAIL: negative setup slack on a data path")
        failed = True

    print("paths launched by the reset synchronizers (timed after placement)")
    for path in timing["reset"]:
        print(f"  {describe(path)}")
    return failed


def read_metric(path, key):
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path}: metric {key} missing")
    return metrics[key]


def report_layout(block, reports, logs):
    top = BLOCKS[block][0]
    counts = {}
    timing = parse_timing(reports / "layout_check.rpt", counts)
    failed = False

    print(f"{block} ({top}), layout")
    cells = read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    area = read_metric(logs / "6_report.json", "finish__design__instance__area__stdcell")
    print(f"  standard cells {cells}, cell area {area:.0f} um2")

    for scene in ["slow", "fast"]:
        for delay, check in [("max", "setup"), ("min", "hold")]:
            name = f"{delay} {scene}"
            if name not in timing:
                raise ReportError(f"layout timing section {name} missing")
            if not timing[name]:
                raise ReportError(f"no {check} path was timed at the {scene} corner")
            worst = min(timing[name], key=lambda path: path["slack"])
            print(f"  {check:<5} {scene:<4} {describe(worst)}")
            if worst["slack"] < 0.0:
                print(f"FAIL: negative {check} slack at the {scene} corner")
                failed = True

    if "routing" not in timing or "unrouted" not in counts:
        raise ReportError("layout routing section missing")
    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    print(f"  unrouted nets {counts['unrouted']}, router DRC violations {drc}")
    if counts["unrouted"] or drc:
        print("FAIL: unrouted nets or router DRC violations")
        failed = True
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", required=True, choices=sorted(BLOCKS))
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--layout", type=Path, help="log folder of a finished layout")
    args = parser.parse_args()
    try:
        if args.layout:
            failed = report_layout(args.block, args.reports, args.layout)
        else:
            failed = report(args.block, args.reports)
    except (ReportError, OSError) as error:
        print(f"report_synth: {error}", file=sys.stderr)
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
