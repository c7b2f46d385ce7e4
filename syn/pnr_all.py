#!/usr/bin/env python3

import argparse
import json
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
UNIT_CELL_LIMIT = 40000
EARLY_STEP_GB = 2.5  # synthesis to global route
EARLY_JOBS = 3
POLL_SECONDS = 10


def read_units(path):
    parents = []
    units = {}
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if words[0] == "parents":
                parents = words[1:]
            else:
                units[words[0]] = float(words[1])
    return parents, units


def check_parents(build, parents, units):
    # Every parent must hold only parents and units, so that the layouts hold every cell.
    out = os.path.join(build, "pnr", "parents")
    os.makedirs(out, exist_ok=True)
    netlist = os.path.join(out, "parents.json")
    script = "; ".join([
        "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions "
        f"-f {ROOT}/rtl/udc_top.f --top udc_top",
        "hierarchy -top udc_top",
        "proc",
        "opt_clean",
        "select " + " ".join(f"{parent} {parent}$*" for parent in parents),
        f"write_json -selected {netlist}",
    ])
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(out, "yosys.log"), "-p", script],
                            cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.exists(netlist):
        return [f"the parents could not be read, see {out}/yosys.log"]
    with open(netlist) as handle:
        modules = json.load(handle)["modules"]
    # The reader names a module once per instance (udc_pred$udc_top.g_core[0]...).
    failures = []
    placed = set()
    seen = set()
    for module, body in modules.items():
        parent = module.split("$", 1)[0]
        if parent not in parents:
            continue
        seen.add(parent)
        for name, cell in body["cells"].items():
            kind = cell["type"].split("$", 1)[0]
            if cell["type"] == "$scopeinfo":
                continue
            if kind in units or kind in parents:
                placed.add(kind)
            else:
                failures.append(f"{module} holds {cell['type']} ({name}), which no unit lays out")
    for parent in parents:
        if parent not in seen:
            failures.append(f"parent {parent} is not in the design")
    for unit in units:
        if unit not in placed:
            failures.append(f"unit {unit} is not instantiated by a parent")
    return failures


def start(unit, step, build, log):
    command = ["make", "--no-print-directory", "pnr", f"TOP={unit}", f"BUILD={build}"]
    if step:
        command.append(f"PNR_STEP={step}")
    handle = open(log, "a")
    handle.write(f"$ {' '.join(command)}\n")
    handle.flush()
    return subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT), handle


def memory_budget():
    with open("/proc/meminfo") as handle:
        info = dict(re.findall(r"^(\w+):\s+(\d+) kB", handle.read(), re.M))
    return 0.85 * int(info["MemAvailable"]) / 2**20


def summary_of(build, unit):
    path = os.path.join(build, "pnr", unit, "reports", "asap7", unit, "base", "udc_pnr.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return handle.read().splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--units", default="", help="lay out only these units")
    parser.add_argument("--memory-gb", type=float, default=0.0)
    args = parser.parse_args()
    build = os.path.abspath(os.path.join(ROOT, args.build))

    parents, units = read_units(os.path.join(ROOT, "syn", "pnr_units.txt"))
    failures = check_parents(build, parents, units)
    if failures:
        for failure in failures[:20]:
            print(f"PNR FAIL: {failure}")
        if len(failures) > 20:
            print(f"PNR FAIL: and {len(failures) - 20} more")
        return 1
    print(f"pnr: {' '.join(parents)} hold only units")

    chosen = args.units.split() or list(units)
    unknown = [unit for unit in chosen if unit not in units]
    if unknown:
        print(f"PNR FAIL: not units of syn/pnr_units.txt: {' '.join(unknown)}")
        return 1
    budget = args.memory_gb or memory_budget()
    print(f"pnr: {len(chosen)} units within {budget:.1f} GB")
    os.makedirs(os.path.join(build, "pnr"), exist_ok=True)

    # The early steps need little memory. A detailed route takes its unit's peak from the
    # table, and the largest waiting route goes first, so a large unit is never starved.
    early = list(chosen)
    routes = []
    running = {}
    results = {}
    began = time.time()
    while early or routes or running:
        for unit, (process, handle, step, since) in list(running.items()):
            if process.poll() is None:
                continue
            handle.close()
            del running[unit]
            minutes = (time.time() - since) / 60
            if process.returncode != 0:
                results[unit] = f"{step} stopped ({process.returncode})"
                print(f"pnr: {unit} {step} stopped after {minutes:.0f} min")
            elif step == "early":
                routes.append(unit)
                routes.sort(key=lambda name: -units[name])
                print(f"pnr: {unit} early steps done in {minutes:.0f} min")
            else:
                results[unit] = "done"
                print(f"pnr: {unit} routed and checked in {minutes:.0f} min")

        reserved = sum(units[unit] if step == "route" else EARLY_STEP_GB
                       for unit, (_, _, step, _) in running.items())
        if routes and (reserved + units[routes[0]] <= budget or not running):
            unit = routes.pop(0)
            process, handle = start(unit, "", build, os.path.join(build, "pnr", f"{unit}.log"))
            running[unit] = (process, handle, "route", time.time())
            print(f"pnr: {unit} detailed route started")
        elif early and not routes:
            early_jobs = sum(1 for (_, _, step, _) in running.values() if step == "early")
            if (early_jobs < EARLY_JOBS and reserved + EARLY_STEP_GB <= budget) or not running:
                unit = early.pop(0)
                log = os.path.join(build, "pnr", f"{unit}.log")
                if os.path.exists(log):
                    os.remove(log)
                process, handle = start(unit, "grt", build, log)
                running[unit] = (process, handle, "early", time.time())
                print(f"pnr: {unit} started")
        time.sleep(POLL_SECONDS if running else 0)

    # VERDICT
    failed = []
    for unit in chosen:
        lines = summary_of(build, unit)
        if results.get(unit) != "done" or lines is None:
            failed.append(unit)
            print(f"pnr: {unit} FAIL, {results.get(unit, 'not run')}, see {build}/pnr/{unit}.log")
            continue
        for line in lines:
            print(f"pnr: {unit} {line}")
        cells = next((int(line.split()[1]) for line in lines if line.startswith("cells ")), None)
        if cells is None or cells > UNIT_CELL_LIMIT:
            failed.append(unit)
            print(f"pnr: {unit} FAIL, {cells} cells, past the {UNIT_CELL_LIMIT} of a unit")
        elif "PNR PASS" not in lines:
            failed.append(unit)
    hours = (time.time() - began) / 3600
    if failed:
        print(f"PNR FAIL: {' '.join(failed)} ({len(chosen) - len(failed)} of {len(chosen)} "
              f"units pass, {hours:.1f} h)")
        return 1
    scope = "every unit" if len(chosen) == len(units) else "only the units asked for"
    print(f"PNR PASS: {len(chosen)} units, {scope} ({hours:.1f} h)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
