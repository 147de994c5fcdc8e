#!/usr/bin/env python3
"""Planted RTL faults: draw lines, apply each fault to a copy, run its test.

The faults in mutants.tsv are deliberate test bugs. Each one is applied to a
copy of rtl/ under the build folder, never to the product.

  mutate.py draw --count N --seed S   add N rows (lines drawn with shuf)
            [--units U...] [--since REV] [--test T]
                                      only these units, only lines added since REV, caught by T
  mutate.py run [--jobs J] [--only ID...]  run the rows of the enabled units

Each row's test runs with the known-failures list, so a case listed there as failing on the
design never kills a fault, and every other case passes on the design (make test).

A row listed in proved.txt is not simulated. Its proofs, every .eqy, .sby and .ys (Yosys
equivalence script) file in proofs/<id>/, or in the folder that proofs/shared.txt names for the
row, are run on the row's copy instead, with @GOLD@ and @GATE@ standing for the original and the
mutated rtl/ folders and @PROOF@ for the proof's own folder, and the row counts as proved only
when all of them pass.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS_FILE = ROOT / "dv/mutants/units.txt"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"
WALL_LIMIT = 1500
PROOF_LIMIT = 900
PROOFS = ROOT / "dv/mutants/proofs"
SHARED_PROOFS = PROOFS / "shared.txt"

# Fault operators, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    ("<=", "<"), (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    ("!", ""), ("~", ""), (" & ", " | "), (" | ", " & "), (" ^ ", " & "),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|first|last|credit|full|empty|count|pending|busy|init)\b")
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire\s|reg\s|integer|genvar|end\b|begin\b|else\s*$|default)")


def unit_files(unit):
    flist = ROOT / "rtl" / f"tjw_{unit}.f"
    return [ROOT / "rtl" / line.strip() for line in flist.read_text().splitlines() if line.strip().endswith(".v")]


def fault_for(text):
    code = text.split("//", 1)[0]
    for old, new in OPERATORS:
        if old == "<=" and re.search(r"^\s*\w[^=<>!;()]*<=", code):
            # a nonblocking assignment, not a comparison
            continue
        if old in code:
            return old, new
    return None


def shuf(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    src = ROOT / "build/mutants/random_source"
    src.parent.mkdir(parents=True, exist_ok=True)
    src.write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={src}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(HEADER.strip().split("\t"), line.split("\t"))))
    return rows


def added_lines(rel, since):
    """Line numbers of rel that are new since the revision since."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", rel],
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "-C", str(ROOT), "cat-file", "-e", f"{since}:{rel}"],
                                   capture_output=True).returncode != 0:
        return None
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(hunk.group(1)), int(hunk.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def draw(args):
    units = [u.split()[0] for u in UNITS_FILE.read_text().splitlines() if u.strip() and not u.startswith("#")]
    tests = {u.split()[0]: u.split()[1] for u in UNITS_FILE.read_text().splitlines() if u.strip() and not u.startswith("#")}
    if args.units:
        units = [u for u in units if u in args.units]
    if args.test:
        tests = {u: args.test for u in tests}
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    # Lines are drawn per unit, so every unit gets its share, and half of all rows are control logic.
    # A unit short of lines of one kind leaves its share to the other units' leftovers of that kind.
    per_unit = args.count // len(units)
    picks, leftovers = [], {"control": [], "data": []}
    for number_of_unit, unit in enumerate(units):
        candidates = {"control": [], "data": []}
        for path in unit_files(unit):
            rel = str(path.relative_to(ROOT))
            new_lines = added_lines(rel, args.since) if args.since else None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if new_lines is not None and number not in new_lines:
                    continue
                if SKIP.match(text) or "rst_n" in text or (rel, str(number)) in taken or not fault_for(text):
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                candidates[kind].append(f"{unit}\t{rel}\t{number}")
        control = (per_unit + 1) // 2 if number_of_unit % 2 == 0 else per_unit // 2
        for kind, count in (("control", control), ("data", per_unit - control)):
            drawn = shuf(candidates[kind], args.seed)
            picks += [(kind, entry) for entry in drawn[:count]]
            leftovers[kind] += drawn[count:]
    for kind in ("control", "data"):
        short = args.count // 2 - sum(1 for k, _ in picks if k == kind)
        picks += [(kind, entry) for entry in shuf(leftovers[kind], args.seed)[:max(short, 0)]]
    # Number after the highest row, because removed rows leave gaps in the table
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    new_rows = []
    for kind, entry in picks:
        unit, rel, number = entry.split("\t")
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        old, new = fault_for(text)
        new_text = text.replace(old, new, 1)
        new_rows.append(f"m{next_id:02d}\t{unit}\t{rel}\t{number}\t{kind}\t{text.strip()}\t"
                        f"{new_text.strip()}\t{tests[unit]}")
        next_id += 1
    with TABLE.open("a") as f:
        if not rows:
            f.write("# Deliberate test bugs: each row is one planted fault, applied only to a copy of rtl/\n")
            f.write(HEADER)
        for row in new_rows:
            f.write(row + "\n")
    print(f"added {len(new_rows)} rows to {TABLE.relative_to(ROOT)}")


def listed(name):
    """Row IDs of a list file, each line an ID and its reason."""
    path = ROOT / "dv/mutants" / name
    if not path.exists():
        return set()
    rows = set()
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            if len(line.split(None, 1)) < 2:
                raise SystemExit(f"{name}: {line.strip()} has no reason")
            rows.add(line.split()[0])
    return rows


def apply_row(row, work):
    """Copy rtl/ into work and apply the row's fault; False when the row's line is gone."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def proof_folder(mutant):
    """The row's own proof folder, or the shared one that shared.txt names for it."""
    if SHARED_PROOFS.exists():
        for line in SHARED_PROOFS.read_text().splitlines():
            parts = line.split()
            if len(parts) == 2 and not line.startswith("#") and parts[0] == mutant:
                return PROOFS / parts[1]
    return PROOFS / mutant


def prove_one(row, build):
    """Run the row's proofs on its copy. Only a pass of every proof counts."""
    work = build / row["id"]
    if not apply_row(row, work):
        return row["id"], "line gone"
    scripts = sorted(path for path in proof_folder(row["id"]).glob("*") if path.suffix in (".eqy", ".sby", ".ys"))
    if not scripts:
        return row["id"], "no proof"
    log = []
    for script in scripts:
        text = script.read_text().replace("@GOLD@", str(ROOT / "rtl")).replace("@GATE@", str(work / "rtl"))
        text = text.replace("@PROOF@", str(script.parent))
        config = work / script.name
        config.write_text(text)
        if script.suffix == ".ys":
            command = ["yosys", "-q", "-l", str(work / f"{script.stem}.log"), str(config)]
            passed = ("are proven and 0 are unproven", "no model found: SUCCESS")
        else:
            command = ["eqy" if script.suffix == ".eqy" else "sby", "-f", "-d", str(work / script.stem), str(config)]
            passed = ("DONE (PASS",)
        try:
            result = subprocess.run(command, capture_output=True, text=True, timeout=PROOF_LIMIT, cwd=work)
        except subprocess.TimeoutExpired:
            return row["id"], f"proof {script.name} timed out"
        output = result.stdout + result.stderr
        if script.suffix == ".ys" and (work / f"{script.stem}.log").exists():
            output += (work / f"{script.stem}.log").read_text()
        log.append(output)
        if result.returncode != 0 or not any(text in output for text in passed):
            (work / "log.txt").write_text("\n".join(log))
            return row["id"], f"proof {script.name} failed or undecided"
    (work / "log.txt").write_text("\n".join(log))
    return row["id"], "proved"


def run_one(row, build):
    work = build / row["id"]
    if not apply_row(row, work):
        return row["id"], "line gone"
    try:
        result = subprocess.run(["make", "-s", "-C", str(ROOT), "mutant-test", f"MUTANT_RTL={work / 'rtl'}",
                                 f"MUTANT_TEST={row['test']}", f"MUTANT_BUILD={work / 'sim'}"],
                                capture_output=True, text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill; only the testbench's own watchdog is
        return row["id"], "timed out"
    log = result.stdout + result.stderr
    (work / "log.txt").write_text(log)
    if "wrote no results" in log:
        return row["id"], "no build"
    return row["id"], "killed" if result.returncode != 0 else "SURVIVED"


def run(args):
    enabled = set()
    for line in UNITS_FILE.read_text().splitlines():
        parts = line.split()
        if len(parts) >= 3 and parts[2] == "enabled":
            enabled.add(parts[0])
    rows = [r for r in read_table() if r["unit"] in enabled and (not args.only or r["id"] in args.only)]
    build = ROOT / "build/mutants"
    build.mkdir(parents=True, exist_ok=True)
    waived = listed("waived.txt")
    known = listed("survivors.txt")
    proved = listed("proved.txt")
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waived, at most two may be")
        return 1
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda r: prove_one(r, build) if r["id"] in proved else run_one(r, build), rows))
    bad = 0
    for mutant, state in results:
        if state == "proved":
            pass
        elif state == "SURVIVED" and mutant in waived:
            state = "survived, waived as equivalent"
        elif state == "SURVIVED" and mutant in known:
            state = "survived, listed as a known issue"
        elif state != "killed":
            bad += 1
        print(f"  {mutant}: {state}")
    print(f"mutants: {sum(1 for _, s in results if s == 'killed')} killed and "
          f"{sum(1 for _, s in results if s == 'proved')} proved equivalent of {len(results)} run")
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, default=20261220)
    d.add_argument("--units", nargs="*", help="draw only in these units")
    d.add_argument("--since", help="draw only lines added since this revision")
    d.add_argument("--test", help="test that runs the new rows, in place of the units' own")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--only", nargs="*", help="run only these rows")
    args = parser.parse_args()
    sys.exit(draw(args) if args.command == "draw" else run(args))
