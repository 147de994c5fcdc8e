#!/usr/bin/env python3
"""Planted faults that a checker must catch by name.

Each row of checker_faults.tsv is applied to a copy of rtl/ as in mutate.py, and one test case
runs on the copy. The row passes only when the simulator log reports the row's assertion, so a
fault that the scoreboard alone notices does not count.

  checker_faults.py [--build DIR] [--only ID...]
"""
import argparse
import pathlib
import subprocess
import sys

from mutate import ROOT, WALL_LIMIT, apply_row

TABLE = ROOT / "dv/mutants/checker_faults.tsv"


def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def run_row(row, build):
    work = build / row["id"]
    if not apply_row(row, work):
        return "line gone"
    try:
        result = subprocess.run(["make", "-s", "-C", str(ROOT), "mutant-test", f"MUTANT_RTL={work / 'rtl'}",
                                 f"MUTANT_TEST={row['test']}", f"MUTANT_BUILD={work / 'sim'}",
                                 f"MUTANT_FILTER={row['case']}"],
                                capture_output=True, text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return "timed out"
    (work / "log.txt").write_text(result.stdout + result.stderr)
    log = work / "sim" / "sim.log"
    if not log.exists():
        return "no build"
    reports = [line for line in log.read_text(errors="replace").splitlines()
               if "ERROR" in line and row["assertion"] in line]
    if not reports:
        return "not reported by " + row["assertion"]
    return "caught: " + reports[0].strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build/checker_faults"))
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = [row for row in read_rows() if not args.only or row["id"] in args.only]
    missed = 0
    for row in rows:
        state = run_row(row, build)
        missed += not state.startswith("caught")
        print(f"  {row['id']}: {state}", flush=True)
    print(f"checker faults: {len(rows) - missed} of {len(rows)} caught by their assertion")
    return 1 if missed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
