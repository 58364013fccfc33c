#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GATE = ROOT / "dv" / "gate"
MODELS = GATE / "models"
TIMEOUT = 1800


def fail(message):
    print(f"FAIL   {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("bench", help="unit or bench name, for example hnv_regs or ram_models")
    parser.add_argument("netlist", type=Path, nargs="?",
                        help="netlist of the unit, absent for a bench of the macro models alone")
    parser.add_argument("--rtl", type=Path, action="append", default=[],
                        help="RTL file compiled with the bench")
    parser.add_argument("--rtl-list", type=Path,
                        help="file list of the unit's RTL, to run the same bench on it in Verilator")
    args = parser.parse_args()

    name = args.bench.removeprefix("hnv_")
    testbench = GATE / f"tb_gate_{name}.sv"
    cells = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"

    # INPUTS
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail(f"{tool} is not installed")
    models = sorted(MODELS.glob("*.v"))
    if not models:
        fail(f"no macro models in {MODELS}")
    sources = [testbench] + models + args.rtl
    if args.netlist is not None:
        cell_files = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
        if len(cell_files) < 2:
            fail(f"no ASAP7 cell models in {cells}")
        sources += [args.netlist] + cell_files
    for path in sources:
        if not path.is_file():
            fail(f"{path} is missing")

    # BUILD
    build = ROOT / "build" / "gate" / name
    build.mkdir(parents=True, exist_ok=True)
    image = build / "sim.vvp"
    command = ["iverilog", "-g2012", "-I", str(GATE), "-I", str(MODELS), "-o", str(image),
               "-s", f"tb_gate_{name}"] + [str(path) for path in sources]
    with open(build / "build.log", "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            fail(f"iverilog, see {build / 'build.log'}")

    # NETLIST RUN
    cycles = run(build / "run.log", ["vvp", "-n", str(image)], args.bench)
    target = args.netlist if args.netlist is not None else "the macro models"
    if args.rtl_list is None:
        print(f"PASS   {args.bench} gate-level test on {target}")
        return

    # RTL RUN
    # The same bench on the RTL must pass and end on the same cycle, which
    # shows that the netlist answered every handshake on the same cycle.
    if shutil.which("verilator") is None:
        fail("verilator is not installed")
    rtl_build = build / "rtl"
    command = ["verilator", "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
               "-Wno-WIDTH", "-j", "2", "-I" + str(GATE), "-f", str(args.rtl_list),
               str(testbench), "--top-module", f"tb_gate_{name}", "-Mdir", str(rtl_build)]
    with open(build / "rtl_build.log", "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                          cwd=ROOT).returncode != 0:
            fail(f"verilator, see {build / 'rtl_build.log'}")
    rtl_cycles = run(build / "rtl_run.log", [str(rtl_build / f"Vtb_gate_{name}")], args.bench)
    if rtl_cycles != cycles:
        fail(f"{args.bench} ends at cycle {cycles} on {target} and at cycle {rtl_cycles} on the RTL")
    print(f"PASS   {args.bench} gate-level test on {target}, "
          f"and on the RTL to the same cycle {cycles}")


def run(log_path, command, bench):
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        fail(f"time-out after {TIMEOUT} s, see {log_path}")
    text = log_path.read_text()
    passed = re.search(r"^TEST PASSED at cycle (\d+)$", text, re.MULTILINE)
    if result.returncode != 0 or "ERROR" in text or passed is None:
        fail(f"{bench} gate-level test, see {log_path}")
    return int(passed.group(1))


if __name__ == "__main__":
    main()
