#!/usr/bin/env python3
"""Job file of one eqcheck proof, for pnr.sh and pnr_prove_modules.py."""
import argparse
import re
import sys
from pathlib import Path

# Cells that a routed netlist adds without logic
PHYSICAL_CELLS = ("TAPCELL*", "FILLER*", "DECAP*")


def golden_x(findings):
    """An x of the RTL (a read past the end of a vector, say) may take any value in the netlist."""
    if re.search(r"^(x|undriven|full_case|parallel_case) ", Path(findings).read_text(), re.M):
        return "dont_care"
    return "free"


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def job_text(designs, tops, libs, budget, threads, x_mode=None, coarse=False, clock=None, hints=None,
             ignored=()):
    """designs holds the input files of each side (netlist, then its box list if any), tops the two tops."""
    lines = ["input_paths:"]
    lines += [f"  - {quoted(files)}" for files in designs]
    lines += [f"verilog_design1_top: '{tops[0]}'",
              f"verilog_design2_top: '{tops[1]}'",
              f"liberty_files: {quoted(libs)}",
              "mode: replace"]
    if x_mode:
        lines.append(f"golden_x: {x_mode}")
    if coarse:
        lines.append("coarse_cells: true")
    if clock:
        lines.append(f"clock: {quoted([clock])}")
    if hints:
        lines.append(f"hints: {quoted([hints])}")
    if ignored:
        lines.append(f"ignored_cells: {quoted(ignored)}")
    lines += [f"budget_wall_s: {budget}",
              f"threads: {threads}",
              "report_json: report.json",
              "log_file: eqcheck.log"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--design", action="append", required=True,
                        help="input files of one side, separated by commas; given twice")
    parser.add_argument("--top", action="append", required=True, help="top of each side; given twice")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--findings", help="findings of the reference, for the treatment of its x values")
    parser.add_argument("--coarse-cells", action="store_true")
    parser.add_argument("--clock")
    parser.add_argument("--hints")
    parser.add_argument("--routed", action="store_true", help="ignore the physical cells of a routed netlist")
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()
    if len(args.design) != 2 or len(args.top) != 2:
        parser.error("--design and --top are each given twice")

    text = job_text([design.split(",") for design in args.design], args.top, args.lib, args.budget,
                    args.threads, x_mode=golden_x(args.findings) if args.findings else None,
                    coarse=args.coarse_cells, clock=args.clock, hints=args.hints,
                    ignored=PHYSICAL_CELLS if args.routed else ())
    Path(args.out).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
