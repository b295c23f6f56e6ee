#!/usr/bin/env python3
# =============================================================================
# report_synth.py : cells, budgets and slacks from the flow's reports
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
    ("Sequencer with store and ROM", ["u_seq"], 3800),
    ("Address and data generators", ["u_addr", "u_bkg_write"], 1700),
    ("Test bus master, comparator and expected-data generator", ["u_tbus", "u_cmp"], 7000),
    ("CAM with payload store", ["u_cam"], 9300),
    ("Compressor and exporter", ["u_exp", "u_exp.u_hsc"], 1200),
    ("Analyzer with queue, and repair unit", ["u_bira", "u_rep"], 5000),
]

# The fuse controller's budget is for the whole block; its units are listed
# without guides of their own
FUSE_UNITS = [
    ("Register port", ["u_regs"], None),
    ("Controller", ["u_ctrl"], None),
    ("Repair image", ["u_image"], None),
    ("Session encoder", ["u_enc"], None),
    ("Session decoder", ["u_dec"], None),
    ("Macro sequencer", ["u_mac"], None),
    ("Distributor", ["u_dist"], None),
]

BLOCKS = {
    "controller": ("cm_mbist_top", 30000, CONTROLLER_BUDGETS),
    "fuse": ("cm_fuse_top", 6000, FUSE_UNITS),
    "collar": ("cm_mbist_collar", 1500, []),
    "tbus_stage": ("cm_mbist_tbus_stage", None, []),
    "tbus_stage_req": ("cm_mbist_tbus_stage", None, []),
}

# Kinds of hold path that the layout check reports at the fast corner
HOLD_KINDS = ["input to register", "register to register", "register to output", "input to output"]

TOP_LEVEL = "top level"
HEADER = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+(cells|sg13g2_buf_\d+)$")
SLACK = re.compile(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
UNROUTED = re.compile(r"^unrouted nets (\d+)$")
BORROW = re.compile(r"^(max|actual) time borrow\s+(-?\d+\.\d+)$")
POINT = re.compile(r"^(Startpoint|Endpoint): (\S+)")
PORT = re.compile(r"^port (.+) need (-?\d+\.\d+) budget (-?\d+\.\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    return path.read_text().splitlines()


# =============================================================================
# Flow reports
# =============================================================================
def parse_stat(path, top):
    """Cells and buffers of every module, keyed by instance path."""
    units = {}
    unit = None
    for line in read(path):
        header = HEADER.match(line)
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                unit = "hierarchy"
            elif name == top:
                unit = TOP_LEVEL
            elif f"${top}." in name:
                unit = name.split(f"${top}.", 1)[1]
            else:
                raise ReportError(f"{path}: module {name} is not named after an instance")
            units[unit] = {"cells": None, "buffers": 0}
            continue
        row = CELLS.match(line)
        if row and unit is not None:
            if row.group(2) == "cells":
                units[unit]["cells"] = int(row.group(1))
            else:
                units[unit]["buffers"] += int(row.group(1))

    for name, counts in units.items():
        if counts["cells"] is None:
            raise ReportError(f"{path}: no cell count of {name}")
    if TOP_LEVEL not in units:
        raise ReportError(f"{path}: no statistics of {top}")
    hierarchy = units.pop("hierarchy", None)
    total = sum(counts["cells"] for counts in units.values())
    if hierarchy is not None and hierarchy["cells"] != total:
        raise ReportError(f"{path}: modules add up to {total}, hierarchy to {hierarchy['cells']}")
    return units


class Sections:
    """Worst slack of each section of a timing report, None where no path was
    found, with the start and end points of that path. A path into a latch
    counts with the time that it could still borrow."""

    def __init__(self, path):
        self.slacks = {}
        self.points = {}
        self.ports = []
        self.unrouted = None
        name = None
        borrow = None
        point = {}
        for line in read(path):
            if line.startswith("section "):
                name = line[len("section "):]
                self.slacks[name] = []
                self.points[name] = []
                continue
            slack = SLACK.match(line)
            limit = BORROW.match(line)
            ends = POINT.match(line)
            port = PORT.match(line)
            nets = UNROUTED.match(line)
            if ends:
                point[ends.group(1)] = ends.group(2)
            elif slack and name is not None:
                self.slacks[name].append(float(slack.group(1)))
                self.points[name].append((point.get("Startpoint"), point.get("Endpoint")))
                point = {}
            elif "slack" in line and "(" in line:
                raise ReportError(f"{path}: unparsed slack line {line!r}")
            elif limit and limit.group(1) == "max":
                borrow = float(limit.group(2))
            elif limit and borrow is not None and self.slacks.get(name):
                self.slacks[name][-1] = borrow - float(limit.group(2))
                borrow = None
            elif limit:
                raise ReportError(f"{path}: borrowed time without its path or limit")
            elif port:
                self.ports.append((port.group(1), float(port.group(2)), float(port.group(3))))
            elif nets:
                self.unrouted = int(nets.group(1))

    def slack(self, name):
        if name not in self.slacks:
            raise ReportError(f"timing section {name} missing")
        return min(self.slacks[name], default=None)

    def worst_path(self, name):
        slack = self.slack(name)
        if slack is None:
            return None
        start, end = self.points[name][self.slacks[name].index(slack)]
        if start is None or end is None:
            raise ReportError(f"timing section {name}: path without start or end point")
        return slack, start, end


def metric(path, key):
    metrics = json.loads("\n".join(read(path)))
    if key not in metrics:
        raise ReportError(f"{path}: metric {key} missing")
    return metrics[key]


def text(slack):
    return "no path" if slack is None else f"{slack:+.3f} ns"


# =============================================================================
# Synthesis
# =============================================================================
def report_synthesis(block, reports):
    top, total_budget, budgets = BLOCKS[block]
    units = parse_stat(reports / "synth_stat.txt", top)
    sections = Sections(reports / "synth_timing.rpt")
    worst = sections.slack("worst")
    latches = sections.slack("latches")
    if worst is None:
        raise ReportError("no data path was timed")

    print(f"{block} ({top}) after synthesis, slow corner")
    print(f"  {'Unit':<40} {'Cells':>7} {'Budget':>7}  Worst setup slack")
    rows = list(budgets)
    covered = {member for _, members, _ in rows for member in members}
    rows += [(unit, [unit], None) for unit in sorted(units) if unit not in covered]
    for label, members, budget in rows:
        missing = [member for member in members if member not in units]
        if missing:
            raise ReportError(f"no statistics of {', '.join(missing)}")
        cells = sum(units[member]["cells"] for member in members)
        # Units below the first level are timed with their parent
        timed = [member for member in members if member != TOP_LEVEL and "." not in member]
        slacks = [sections.slack(f"unit {member}") for member in timed]
        slacks = [slack for slack in slacks if slack is not None]
        slack = text(min(slacks, default=None)) if timed else "-"
        limit = "" if budget is None else f"{budget:>7}"
        over = "  over budget" if budget is not None and cells > budget else ""
        print(f"  {label:<40} {cells:>7} {limit:>7}  {slack}{over}")

    total = sum(counts["cells"] for counts in units.values())
    buffers = sum(counts["buffers"] for counts in units.values())
    limit = "" if total_budget is None else f"{total_budget:>7}"
    over = "  over budget" if total_budget is not None and total > total_budget else ""
    print(f"  {'Total':<40} {total:>7} {limit:>7}  {text(worst)}{over}")
    print(f"  {'Total without buffers':<40} {total - buffers:>7}")
    print(f"  {'Latches, time left to borrow':<40} {'':>15}  {text(latches)}")
    return worst < 0.0 or (latches is not None and latches < 0.0)


# =============================================================================
# Layout
# =============================================================================
def report_layout(block, reports, logs):
    top = BLOCKS[block][0]
    final = logs / "6_report.json"
    cells = metric(final, "finish__design__instance__count__stdcell")
    core = metric(final, "finish__design__core__area")
    utilization = metric(final, "finish__design__instance__utilization")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    sections = Sections(reports / "layout_check.rpt")
    unrouted = sections.unrouted
    if unrouted is None:
        raise ReportError("count of unrouted nets missing")

    print(f"{block} ({top}) after layout")
    print(f"  {'Standard cells':<28} {cells}")
    print(f"  {'Core area':<28} {core:.0f} um2")
    print(f"  {'Utilization':<28} {100.0 * utilization:.1f} %")
    failed = False
    for scene in ["slow", "fast"]:
        for delay, check in [("max", "setup"), ("min", "hold")]:
            slack = sections.slack(f"{delay} {scene}")
            if slack is None:
                raise ReportError(f"no {check} path was timed at the {scene} corner")
            print(f"  {f'Worst {check} slack, {scene}':<28} {text(slack)}")
            failed |= slack < 0.0
    for scene in ["slow", "fast"]:
        left = sections.slack(f"latches {scene}")
        if left is not None:
            print(f"  {f'Latch borrow left, {scene}':<28} {text(left)}")
            failed |= left < 0.0
    print(f"  {'Unrouted nets':<28} {unrouted}")
    print(f"  {'Router DRC violations':<28} {drc}")

    print("  Worst hold path of each kind, fast corner")
    for kind in HOLD_KINDS:
        worst = sections.worst_path(f"hold fast {kind}")
        if worst is None:
            print(f"    {kind:<24} no path")
        else:
            slack, start, end = worst
            print(f"    {kind:<24} {text(slack)}  {start} to {end}")
            failed |= slack < 0.0

    if sections.ports:
        print("  Test bus paths, slow corner")
        print(f"    {'Path':<40} {'Needs':>9} {'Budget':>9}")
        for label, need, budget in sections.ports:
            over = "  over budget" if need > budget else ""
            print(f"    {label:<40} {need:>6.3f} ns {budget:>6.3f} ns{over}")
            failed |= need > budget
    return failed or unrouted > 0 or drc > 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True, choices=sorted(BLOCKS))
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--layout", type=Path, help="log folder of a finished layout")
    args = parser.parse_args()
    try:
        if args.layout:
            failed = report_layout(args.block, args.reports, args.layout)
        else:
            failed = report_synthesis(args.block, args.reports)
    except (ReportError, ValueError) as error:
        print(f"report_synth: {error}", file=sys.stderr)
        return 2
    if failed:
        print("FAIL")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
