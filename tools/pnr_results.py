#!/usr/bin/env python3
"""Routed-layout figures of one unit folder, or a table of units below a folder."""
import json
import re
import sys
from pathlib import Path

COLUMNS = ["cells", "macros", "routed", "drc", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "equivalent"]
SLACKS = ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]
TOP = Path(__file__).resolve().parent.parent / "rtl" / "tjw_waf.v"


def top_units():
    """Units instantiated in the top, by the name the layout run gives them."""
    return re.findall(r"^\s*tjw_(\w+)\s*(?:#\s*\(|\w+\s*\()", TOP.read_text(), re.M)


def figures(work):
    if work.name == "waf":
        return netlist_figures(work)
    unit = work.name
    result = {"unit": unit}

    synth_log = work / "syn" / "synth.log"
    if synth_log.exists():
        match = re.search(r"^cells (\d+)", synth_log.read_text(), re.M)
        result["cells"] = int(match.group(1)) if match else None
    netlist = work / "syn" / f"tjw_{unit}.v"
    if netlist.exists():
        result["macros"] = len(re.findall(r"^\s*fakeram\w+\s", netlist.read_text(), re.M))

    route = work / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    if route.exists():
        result["drc"] = json.loads(route.read_text()).get("detailedroute__route__drc_errors")

    corners = work / "reports" / "asap7" / unit / "base" / "corners.txt"
    if corners.exists():
        for line in corners.read_text().split("\n"):
            if line.strip():
                name, value = line.split()
                result[name] = int(value) if name == "unrouted_nets" else float(value)
        final = work / "results" / "asap7" / unit / "base" / "6_final.odb"
        result["routed"] = "yes" if final.exists() and result.get("unrouted_nets") == 0 else "no"
    else:
        result["routed"] = "no"

    exit_code = work / "eq" / "exit_code"
    if exit_code.exists():
        code = exit_code.read_text().strip()
        result["equivalent"] = "yes" if code == "0" else f"no (exit {code})"

    slacks = [result.get(name) for name in SLACKS]
    result["pass"] = (
        result["routed"] == "yes"
        and result.get("drc") == 0
        and all(slack is not None and slack >= 0 for slack in slacks)
        and result.get("equivalent") == "yes"
    )
    return result


def netlist_figures(work):
    """Whole-block netlist: its cell count and the two simulator runs."""
    result = {"unit": work.name}
    synth_log = work / "syn" / "synth.log"
    match = re.search(r"^cells (\d+)", synth_log.read_text(), re.M) if synth_log.exists() else None
    result["cells"] = int(match.group(1)) if match else None
    passed = result["cells"] is not None
    for run in ("smoke", "reset"):
        exit_code = work / run / "exit_code"
        seconds = work / run / "seconds"
        if exit_code.exists():
            code = exit_code.read_text().strip()
            time = seconds.read_text().strip() if seconds.exists() else "?"
            result[run] = f"{'pass' if code == '0' else 'FAIL'} in {time} s"
            passed = passed and code == "0"
        else:
            result[run] = "not run"
            passed = False
    result["pass"] = passed
    return result


def netlist_row(result):
    return (f"{result['unit']} | cells {result['cells']} | smoke test {result['smoke']} | "
            f"reset from unknown {result['reset']} | {'pass' if result['pass'] else 'FAIL'}")


def row(result):
    if "smoke" in result:
        return netlist_row(result)
    cells = [str(result.get(name, "-")) for name in COLUMNS]
    return " | ".join([result["unit"]] + cells + ["pass" if result["pass"] else "FAIL"])


def main():
    if sys.argv[1] == "--table":
        out = Path(sys.argv[2])
        names = sys.argv[3:] or sorted(path.parent.name for path in out.glob("*/syn"))
        works = [out / name for name in names]
        results = [figures(work) for work in works]
        print(" | ".join(["unit"] + COLUMNS + ["result"]))
        for result in results:
            print(row(result))
        missing = [unit for unit in top_units() if unit not in names]
        for unit in missing:
            print(f"{unit} | no row | FAIL")
        return 0 if results and not missing and all(result["pass"] for result in results) else 1
    result = figures(Path(sys.argv[1]))
    print(row(result))
    return 0 if result["pass"] else 1


if __name__ == "__main__":
    sys.exit(main())
