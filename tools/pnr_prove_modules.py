#!/usr/bin/env python3
"""Proof of a netlist with kept modules against the RTL, one kept module at a time (gatesyn ref, eqcheck)."""
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

from eq_job import golden_x, job_text

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\((.*?)\);(.*?)^endmodule", re.M | re.S)
INSTANCE = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", re.M)
BOX_NOTE = re.compile(r"^// (\S+): (\w+) #\((.*)\)$", re.M)
SETTING = re.compile(r"\.(\w+)\((\d+)'s?([hdbo])([0-9a-fA-F_]+)\)")


def bare(name):
    return name[1:] if name.startswith("\\") else name


def netlist_modules(text):
    """Name, port list and body of every module of a netlist."""
    return {bare(match.group(1)): match for match in MODULE.finditer(text)}


def kept_instances(body, kept):
    """Instance name and module of each kept module that a module body places."""
    return [(bare(match.group(2)), bare(match.group(1))) for match in INSTANCE.finditer(body)
            if bare(match.group(1)) in kept]


def base_module(name, bases):
    matches = [base for base in bases if name == base or name.startswith(base + "__") or name.startswith(base + "$")]
    return max(matches, key=len) if matches else None


def settings(text):
    radix = {"h": 16, "d": 10, "b": 2, "o": 8}
    return [f"{name}={int(digits.replace('_', ''), radix[kind])}" for name, _, kind, digits in SETTING.findall(text)]


def prove(args, libs, eq, rtl_top, parameters, module, kept, bases):
    """Reference of one module with its kept modules as boxes, and the job that proves the netlist's module."""
    if eq.exists():
        shutil.rmtree(eq)
    (eq / "in").mkdir(parents=True)
    children = kept_instances(module.group(3), kept)
    child_bases = sorted({base_module(child, bases) for _, child in children})
    command = ["gatesyn", "ref", "--top", rtl_top, "-I", "rtl", "-D", "TJW_ASAP7_MACROS=1", "--boxes-by-parameters",
               "--findings", str(eq / "in" / "ref.found"), "-o", str(eq / "in" / "ref.v")]
    for lib in libs:
        command += ["--lib", lib]
    for setting in parameters:
        command += ["-G", setting]
    for child in child_bases:
        command += ["--blackbox", child]
    command += ["-F", "rtl/tjw_common.f", "-F", f"rtl/{args.file_list}"]
    with open(eq / "ref.log", "w") as log:
        if subprocess.run(command, cwd=args.root, stdout=log, stderr=subprocess.STDOUT).returncode:
            return 4, [], 0

    # Boxes of the reference by instance name, and the parameters of each box
    reference = (eq / "in" / "ref.v").read_text()
    boxes_text = (eq / "in" / "ref.v.boxes").read_text()
    box_settings = {name: settings(values) for name, _, values in BOX_NOTE.findall(boxes_text)}
    box_of = {}
    for match in INSTANCE.finditer(reference):
        box = bare(match.group(1))
        if any(box == child or box.startswith(child + "__") for child in child_bases):
            box_of[bare(match.group(2))] = box

    # The netlist's module with the reference's box names, so that the boxes pair by instance
    text = module.group(0)
    below = []
    for instance, child in children:
        box = box_of.get(instance)
        if box is None:
            return 3, [], 0
        text = re.sub(r"^(\s*)" + re.escape(child if child.isidentifier() else "\\" + child) + r"(\s+\\?"
                      + re.escape(instance) + r"\b)", lambda found: found.group(1) + box + found.group(2), text,
                      flags=re.M)
        below.append((instance, child, base_module(child, bases), box_settings.get(box, [])))
    text = re.sub(r"^module\s+(\\\S+\s|\w+)", "module candidate", text, count=1)
    (eq / "in" / "net.v").write_text(text + "\n")

    clock = "clk" if re.search(r"\bclk\b", module.group(2)) else None
    (eq / "job.yaml").write_text(job_text([["in/ref.v", "in/ref.v.boxes"], ["in/net.v", "in/ref.v.boxes"]],
                                          [rtl_top, "candidate"], libs, args.budget, args.threads,
                                          x_mode=golden_x(eq / "in" / "ref.found"), coarse=True, clock=clock))
    start = time.time()
    with open(eq / "run.log", "w") as log:
        code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=eq, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    return code, below, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--kept", required=True, help="modules kept in the netlist, separated by spaces")
    parser.add_argument("--out", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("-G", dest="parameters", action="append", default=[])
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    modules = netlist_modules(Path(args.netlist).read_text())
    bases = args.kept.split()
    kept = {name for name in modules if base_module(name, bases)}
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # Top down, each module of the netlist once
    queue = [(args.top, args.top, args.parameters, args.top)]
    done = set()
    results = []
    while queue:
        place, rtl_top, parameters, netlist_name = queue.pop(0)
        if netlist_name in done:
            continue
        done.add(netlist_name)
        work = out / re.sub(r"[^\w.]", "_", netlist_name)
        code, below, seconds = prove(args, args.lib, work, rtl_top, parameters, modules[netlist_name], kept,
                                     bases)
        results.append((netlist_name, place, " ".join(parameters), code, seconds))
        print(f"{netlist_name} ({place}): exit {code} in {seconds:.0f} s", flush=True)
        for instance, child, base, child_parameters in below:
            queue.append((f"{place}.{instance}", base, child_parameters, child))

    with open(out / "modules.txt", "w") as table:
        for name, place, parameters, code, seconds in results:
            table.write(f"{name}\t{place}\t{parameters or '-'}\t{code}\t{seconds:.0f}\n")
    return 0 if results and all(code == 0 for _, _, _, code, _ in results) else 1


if __name__ == "__main__":
    sys.exit(main())
