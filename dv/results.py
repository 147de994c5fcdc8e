#!/usr/bin/env python3
"""Test result checking against the known-issues list of failing cases."""
import pathlib
import sys
import xml.etree.ElementTree as ET


def known_failures(path):
    names = set()
    p = pathlib.Path(path)
    if p.exists():
        for line in p.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line)
    return names


def check(results, module, known_path, summary):
    known = known_failures(known_path)
    root = ET.parse(results).getroot()
    cases = root.findall(".//testcase")
    counts = {"pass": 0, "fail": 0, "known": 0, "skip": 0}
    for case in cases:
        name = f"{module}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            state = "known" if name in known else "fail"
        elif case.find("skipped") is not None:
            state = "skip"
        else:
            state = "pass"
        counts[state] += 1
        label = {"pass": "pass", "fail": "FAIL", "known": "known issue, failing", "skip": "skipped"}[state]
        print(f"  {label:22} {name}")
    line = f"{module}: {counts['pass']} passed, {counts['fail']} failed, {counts['known']} known"
    print(line)
    with open(summary, "a") as f:
        f.write(f"{counts['pass']} {counts['fail']} {counts['known']} {counts['skip']}\n")
    return 0 if cases and counts["fail"] == 0 else 1


def total(summary):
    sums = [0, 0, 0, 0]
    for line in pathlib.Path(summary).read_text().splitlines():
        for i, v in enumerate(line.split()):
            sums[i] += int(v)
    print(f"known issues: {sums[2]} failing cases listed")
    print(f"{sums[0]} passed, {sums[1]} failed")
    return 0 if sums[1] == 0 and sums[0] > 0 else 1


if __name__ == "__main__":
    if sys.argv[1] == "check":
        sys.exit(check(*sys.argv[2:6]))
    sys.exit(total(sys.argv[2]))
