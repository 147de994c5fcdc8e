#!/usr/bin/env python3
"""Worst setup slack per top-level instance from the synthesis endpoint list."""
import re
import sys

worst = {}
for line in open(sys.argv[1]):
    match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)", line)
    if not match:
        continue
    endpoint, slack, start = match.group(1), float(match.group(2)), match.group(3)
    unit = endpoint.split(".")[0].split("/")[0]
    if unit not in worst or slack < worst[unit][0]:
        worst[unit] = (slack, start, endpoint)
for unit, (slack, start, endpoint) in sorted(worst.items(), key=lambda item: item[1][0]):
    print(f"{unit:16} {slack:10.1f} ps  from {start}  to {endpoint}")
