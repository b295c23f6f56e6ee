#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Each row of the table names a line, its old and new text and the test that
must catch it. The mutant is applied to a copy of rtl/, the test's bench is
built against the copy and the test is run. A failing test (the cycle watchdog
included) kills the mutant. A build error or a wall-clock time-out is no kill
and fails the run, and so does a survivor that is not waived in the table."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

# =============================================================================
# Benches
# =============================================================================
# One row per bench kind, named by the test column's prefix: the make target
# that builds the bench (None where the binary itself is the target), its
# binary under the mutant's folder, the run arguments, and the arguments that
# select one test ({test} is its name).
Bench = collections.namedtuple("Bench", "target binary args select")

SEEDS = ["+verilator+rand+reset+2", "+verilator+seed+7"]

BENCHES = {
    "top":        Bench("dv-build-table", "test/Vcm_tb_top", SEEDS, ["+test={test}"]),
    "seq":        Bench("dv-build-seq", "seq/Vcm_seq_tb",
                        SEEDS + [f"+cases={ROOT}/dv/tests/cases"], ["{test}"]),
    "bira":       Bench("bira-build-bench", "bira_tb/Vcm_bira_tb", ["--seed", "1"],
                        ["--only", "{test}"]),
    "fuse-chip":  Bench(None, "fuse/chip/Vcm_fuse_tb_top", SEEDS, ["+test={test}"]),
    "fuse-fast":  Bench(None, "fuse/fast/Vcm_fuse_tb_top", SEEDS, ["+test={test}"]),
    "fuse-table": Bench(None, "fuse/table/Vcm_fuse_tb_top", SEEDS, ["+test={test}"]),
    "sys":        Bench(None, "sys/Vcm_sys_tb_top", SEEDS + ["+seed=7"], ["+test={test}"]),
}

# Make variables that point a bench's build at the mutated copy of rtl/
RTL_VARIABLES = ["DV_RTL_DIR", "BIRA_RTL", "FUSE_RTL_DIR", "SYS_RTL_DIR"]

# Each mutant is one short run, so its bench is built at -O1: that halves the
# C++ compile of the model and costs the run less than it saves
BUILD_VARIABLES = ["DV_OPT=-O1", "DV_OPT_SLOW=-O1", "BIRA_OPT=-O1", "DV_JOBS=2", "BIRA_JOBS=2"]

# Unmutated benches are built first under this name. They fill the compiler
# cache with the harness and the Verilator runtime, which every mutant of the
# bench then reuses; their folders sit at the depth of the mutants' folders,
# so that the cached paths match.
REFERENCE = "reference"


def read_table(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, rtl_copy):
    target = rtl_copy / pathlib.Path(row["file"]).name
    text = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        # The line may have moved since the draw; take it where it is now
        moved = [number for number, line in enumerate(text) if line.strip() == row["old"]]
        if len(moved) != 1:
            return False
        index = moved[0]
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"]
    target.write_text("\n".join(text))
    return True


EQY_SCRIPT = """[gold]
read_slang -D SYNTHESIS {gold_packages} {gold}/{file} -I {gold} --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS {gate_packages} {gate}/{file} -I {gate} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 1
"""


def prove_equivalent(row, work, top, timeout):
    """Equivalence of the mutated unit with the original, by eqy"""
    script = work / "equiv.eqy"
    # Packages of the unit's block, in dependency order
    if pathlib.Path(row["file"]).name.startswith("cm_fuse_"):
        packages = ["cm_repair_pkg.sv", "cm_fuse_pkg.sv", "cm_fuse_chip_pkg.sv"]
    else:
        packages = ["cm_repair_pkg.sv", "cm_mbist_pkg.sv"]
    gold, gate = ROOT / "rtl", work / "rtl"
    script.write_text(EQY_SCRIPT.format(
        gold=gold, gate=gate, file=pathlib.Path(row["file"]).name, top=top,
        gold_packages=" ".join(str(gold / name) for name in packages),
        gate_packages=" ".join(str(gate / name) for name in packages)))
    try:
        result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(script)],
                                capture_output=True, text=True, timeout=timeout, cwd=work)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", "eqy did not finish"
    if result.returncode == 0 and "PASS" in result.stdout:
        return row["id"], "equivalent", "proved by eqy"
    return row["id"], "not-equivalent", result.stdout.strip().splitlines()[-1:]


def build_environment(build_root):
    """Compiler cache in the build folder, where ccache is installed"""
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache", CCACHE_DIR=str(build_root / "ccache"),
                           CCACHE_BASEDIR=str(ROOT), CCACHE_NOHASHDIR="1")
    return environment


def build(bench, work, rtl_copy, environment):
    target = bench.target or str(work / bench.binary)
    command = ["make", "-s", "-C", str(ROOT), target, f"BUILD={work}", f"DV_BUILD={work}",
               f"DV_SEQ_BUILD={work}"]
    command += [f"{variable}={rtl_copy}" for variable in RTL_VARIABLES] + BUILD_VARIABLES
    return subprocess.run(command, capture_output=True, text=True, env=environment)


def build_reference(kind, build_root, environment):
    work = build_root / f"{REFERENCE}_{kind}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    result = build(BENCHES[kind], work, work / "rtl", environment)
    return kind, result.returncode, result.stderr.strip().splitlines()[-1:]


def run_test(command, work, timeout):
    """Runs a bench and stops it at the first failure that it reports, since a
    failure already decides the verdict; returns the exit status and output"""
    output = []
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    with subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, errors="replace") as process:
        limit = threading.Timer(timeout, expire)
        limit.start()
        try:
            for line in process.stdout:
                output.append(line)
                if line.lstrip().startswith("FAIL"):
                    process.kill()
                    break
            process.wait()
        finally:
            limit.cancel()
    if expired.is_set():
        raise subprocess.TimeoutExpired(command, timeout)
    return process.returncode, "".join(output)


def run_one(row, build_root, timeout, reuse, environment):
    work = build_root / row["id"]
    kind, test = row["test"].split(":", 1)
    if kind == "eqy":
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        if not apply(row, work / "rtl"):
            return row["id"], "line-gone", "old text not found at the line"
        return prove_equivalent(row, work, test, timeout)
    bench = BENCHES[kind]
    if not (reuse and (work / bench.binary).exists()):
        shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    if not rtl_copy.exists():
        shutil.copytree(ROOT / "rtl", rtl_copy)
        if not apply(row, rtl_copy):
            return row["id"], "line-gone", "old text not found at the line"

    start = time.monotonic()
    result = build(bench, work, rtl_copy, environment)
    built = time.monotonic()
    if result.returncode != 0:
        return row["id"], "no-build", result.stderr.strip().splitlines()[-1:]

    command = [str(work / bench.binary)] + bench.args
    command += [argument.replace("{test}", test) for argument in bench.select]
    try:
        status, output = run_test(command, work, timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", "wall-clock limit reached"
    (work / "run.log").write_text(output)
    (work / "time.txt").write_text(f"build {built - start:.0f} s, run {time.monotonic() - built:.0f} s\n")
    if status != 0 or "FAIL" in output:
        return row["id"], "killed", ""
    if "0 passed" in output or "PASS" not in output:
        return row["id"], "no-test", "the test did not run"
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", action="append", default=[])
    parser.add_argument("--reuse", action="store_true",
                        help="keep the mutated copies and builds of an earlier run")
    args = parser.parse_args()

    rows = read_table(pathlib.Path(args.table))
    repeated = sorted(ident for ident, count in collections.Counter(row["id"] for row in rows).items()
                      if count > 1)
    if repeated:
        sys.exit(f"mutants: ids given to more than one row: {', '.join(repeated)}")
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    unknown = sorted({row["test"].split(":", 1)[0] for row in rows} - set(BENCHES) - {"eqy"})
    if unknown:
        sys.exit(f"mutants: no bench of kind {', '.join(unknown)} in the bench table")
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    environment = build_environment(build_root)

    # Unmutated benches first, then the mutants
    kinds = sorted({row["test"].split(":", 1)[0] for row in rows} - {"eqy"})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for kind, status, note in pool.map(lambda k: build_reference(k, build_root, environment),
                                           kinds):
            if status != 0:
                sys.exit(f"mutants: the unmutated {kind} bench does not build: {note}")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, build_root, args.timeout, args.reuse, environment)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, verdict, note = future.result()
            results[ident] = (verdict, note)

    passed = failed = 0
    for row in rows:
        verdict, note = results[row["id"]]
        waived = row.get("waiver", "").strip()
        ok = verdict in ("killed", "equivalent") or (verdict == "survived" and bool(waived))
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}"
              f"{'  (waived: ' + waived + ')' if verdict == 'survived' and waived else ''}"
              f"{'  ' + str(note) if note else ''}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
