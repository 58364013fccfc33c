#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP_RTL = ROOT / "rtl" / "hnv_top.sv"
LOGS = ROOT / "build" / "syn" / "pnr"

# Peak memory in GB of detail route per unit, rounded up from the layouts of
# the Unit layouts table of doc/synthesis.rst. Detail route holds most of the
# memory of a layout and hardly grows with its threads (16.2 GB with 3 and
# 16.8 GB with 4 for hnv_dma_h2c). Every other step of a unit, and its gate
# bench, stays under 2 GB. A unit missing here is taken at the whole budget.
ROUTE_GB = {
    "hnv_recovery": 2,
    "hnv_host_port": 4,
    "hnv_regs": 5,
    "hnv_irq_coalesce": 4,
    "hnv_cmd_parser": 8,
    "hnv_fw_queue": 11,
    "hnv_seg_walk": 6,
    "hnv_dispatch": 6,
    "hnv_sq_arbiter_reduced": 7,
    "hnv_sq_fetch": 9,
    "hnv_queue_state_reduced": 15,
    "hnv_dma_c2h": 15,
    "hnv_dma_h2c": 17,
    "hnv_desc_fetch": 17,
    "hnv_cpl_engine_reduced": 18,
    "hnv_ctx_table": 22,
}
OTHER_GB = 2

INSTANCE = re.compile(r"^\s*(hnv_\w+)\s*(?:#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()", re.M)
PEAK = re.compile(r"Peak memory: (\d+)KB")


def units_of_top():
    return sorted(set(INSTANCE.findall(TOP_RTL.read_text())))


def file_list(unit):
    return "syn/hnv_reduced.f" if unit.endswith("_reduced") else "rtl/hnv.f"


def mem_available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1e6
    return 0.0


class Unit:
    def __init__(self, name, cores, route_cores):
        self.name = name
        self.cores = cores
        self.route_cores = route_cores
        self.steps = ["grt", "route", "gate"]
        self.step = 0
        self.proc = None
        self.log = None
        self.failed = ""
        self.started = None
        self.minutes = 0.0

    def memory(self):
        if self.steps[self.step] != "route":
            return OTHER_GB
        return ROUTE_GB.get(self.name, float("inf"))

    def command(self):
        step = self.steps[self.step]
        cores = self.route_cores if step == "route" else self.cores
        common = [f"SYN_TOP={self.name}", f"SYN_F={file_list(self.name)}", f"NUM_CORES={cores}"]
        if step == "grt":
            return ["make", "--no-print-directory", "pnr-step", "PNR_STEP=grt"] + common
        if step == "route":
            return ["make", "--no-print-directory", "pnr-unit"] + common
        return ["make", "--no-print-directory", "gate", "GATE_WORK=build/syn",
                "GATE_STAGE=6_final"] + common

    def start(self):
        LOGS.mkdir(parents=True, exist_ok=True)
        step = self.steps[self.step]
        self.log = LOGS / f"{self.name}.{step}.log"
        if self.started is None:
            self.started = time.time()
        handle = open(self.log, "w")
        self.proc = subprocess.Popen(self.command(), cwd=ROOT, stdout=handle,
                                     stderr=subprocess.STDOUT)
        handle.close()
        print(f"start  {self.name} {step} ({' '.join(self.command())}), log {self.log}", flush=True)

    def poll(self):
        code = self.proc.poll()
        if code is None:
            return False
        step = self.steps[self.step]
        self.proc = None
        if code != 0:
            self.failed = f"{step} failed with exit code {code}, see {self.log}"
            print(f"FAIL   {self.name} {step}: exit code {code}, see {self.log}", flush=True)
        else:
            print(f"done   {self.name} {step}", flush=True)
            self.step += 1
        if self.failed or self.step == len(self.steps):
            self.minutes = (time.time() - self.started) / 60
        return True

    def finished(self):
        return bool(self.failed) or self.step == len(self.steps)


def flow_peak_gb(unit):
    peak = 0
    for path in (ROOT / "build" / "syn" / "logs" / "asap7" / "hnv" / unit).glob("*.log"):
        for value in PEAK.findall(path.read_text(errors="replace")):
            peak = max(peak, int(value))
    return peak / 1e6


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+")
    parser.add_argument("--all", action="store_true",
                        help="the list must hold every unit of hnv_top, or its _reduced wrapper")
    parser.add_argument("--cores", type=int, default=2, help="NUM_CORES of each step before detail route")
    parser.add_argument("--route-cores", type=int, default=os.cpu_count(),
                        help="NUM_CORES of detail route")
    parser.add_argument("--jobs", type=int, default=3, help="flow runs at a time")
    parser.add_argument("--mem-gb", type=float, default=0.0,
                        help="memory budget in GB, by default 90 %% of MemAvailable at the start")
    args = parser.parse_args()

    if args.all:
        listed = set(args.units)
        missing = [unit for unit in units_of_top()
                   if unit not in listed and f"{unit}_reduced" not in listed]
        if not units_of_top():
            print(f"FAIL   no unit instance found in {TOP_RTL}")
            return 1
        if missing:
            print(f"FAIL   units of hnv_top not in the layout list: {', '.join(missing)}")
            return 1
    budget = args.mem_gb or 0.9 * mem_available_gb()
    print(f"pnr: {len(args.units)} units, {args.jobs} flow runs at a time with "
          f"NUM_CORES={args.cores}, {args.route_cores} in detail route, memory budget {budget:.1f} GB", flush=True)

    units = [Unit(name, args.cores, args.route_cores) for name in args.units]
    # Largest detail route first, so that the small units fill in around it.
    waiting = sorted(units, key=lambda unit: -ROUTE_GB.get(unit.name, 99))
    running = []
    while waiting or running:
        for unit in list(running):
            if unit.poll():
                running.remove(unit)
                if not unit.finished():
                    waiting.insert(0, unit)
        in_use = sum(unit.memory() for unit in running)
        route_blocked = False
        for unit in list(waiting):
            if len(running) >= args.jobs:
                break
            need = unit.memory()
            alone = not running
            fits = alone or (in_use + need <= budget and need <= mem_available_gb())
            # A detail route that does not fit holds back every later detail
            # route, so that smaller routes cannot keep it waiting.
            if not fits and unit.steps[unit.step] == "route":
                route_blocked = True
                continue
            if route_blocked and unit.steps[unit.step] == "route":
                continue
            if fits:
                if alone and need > budget:
                    print(f"note   {unit.name} {unit.steps[unit.step]} states {need} GB, "
                          f"over the budget, and runs alone", flush=True)
                waiting.remove(unit)
                unit.start()
                running.append(unit)
                in_use += need
        time.sleep(10)

    print(f"\n{'unit':<26} {'result':<8} {'minutes':>7} {'peak GB':>7}")
    failed = 0
    for unit in units:
        result = "FAIL" if unit.failed else "PASS"
        failed += bool(unit.failed)
        print(f"{unit.name:<26} {result:<8} {unit.minutes:7.0f} {flow_peak_gb(unit.name):7.1f}")
        if unit.failed:
            print(f"    {unit.failed}")
    print(f"pnr: {len(units) - failed} of {len(units)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
