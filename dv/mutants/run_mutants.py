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
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Bench kind: make target building the binary, binary path, run arguments
BENCHES = {
    "top": ("dv-build-table", "test/Vcm_tb_top", ["+verilator+rand+reset+2",
                                                  "+verilator+seed+7"]),
    "seq": ("dv-build-seq", "seq/Vcm_seq_tb", ["+verilator+rand+reset+2",
                                               "+verilator+seed+7",
                                               f"+cases={ROOT}/dv/tests/cases"]),
    "bira": ("bira-build", "bira_tb/Vcm_bira_tb", ["--seed", "1"]),
}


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
read_slang -D SYNTHESIS {gold}/cm_repair_pkg.sv {gold}/cm_mbist_pkg.sv {gold}/{file} --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS {gate}/cm_repair_pkg.sv {gate}/cm_mbist_pkg.sv {gate}/{file} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 1
"""


def prove_equivalent(row, work, top, timeout):
    """Equivalence of the mutated unit with the original, by eqy"""
    script = work / "equiv.eqy"
    script.write_text(EQY_SCRIPT.format(gold=ROOT / "rtl", gate=work / "rtl",
                                        file=pathlib.Path(row["file"]).name, top=top))
    try:
        result = subprocess.run(["eqy", "-f", "-d", str(work / "eqy"), str(script)],
                                capture_output=True, text=True, timeout=timeout, cwd=work)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", "eqy did not finish"
    if result.returncode == 0 and "PASS" in result.stdout:
        return row["id"], "equivalent", "proved by eqy"
    return row["id"], "not-equivalent", result.stdout.strip().splitlines()[-1:]


def run_one(row, build_root, timeout, reuse):
    work = build_root / row["id"]
    bench, test = row["test"].split(":", 1)
    if bench == "eqy":
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        if not apply(row, work / "rtl"):
            return row["id"], "line-gone", "old text not found at the line"
        return prove_equivalent(row, work, test, timeout)
    target, binary, args = BENCHES[bench]
    if not (reuse and (work / binary).exists()):
        shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    if not rtl_copy.exists():
        shutil.copytree(ROOT / "rtl", rtl_copy)
        if not apply(row, rtl_copy):
            return row["id"], "line-gone", "old text not found at the line"

    build = subprocess.run(
        ["make", "-s", "-C", str(ROOT), target, f"DV_RTL_DIR={rtl_copy}", f"BIRA_RTL={rtl_copy}",
         f"DV_BUILD={work}", f"BUILD={work}", f"DV_SEQ_BUILD={work}", "DV_JOBS=2"],
        capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "no-build", build.stderr.strip().splitlines()[-1:]

    command = [str(work / binary)] + args
    command += ["--only", test] if bench == "bira" else [f"+test={test}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True,
                                timeout=timeout, cwd=work)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", "wall-clock limit reached"
    output = result.stdout + result.stderr
    if result.returncode != 0 or "FAIL" in output:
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
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, build_root, args.timeout, args.reuse)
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
