#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GATE = ROOT / "dv" / "gate"
MODELS = GATE / "models"
TIMEOUT = 1800
TOP_TEST = "qd1_prp_list"
TOP_TIMEOUT = 4 * 3600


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
    start = time.time()
    cycles = run(build / "run.log", ["vvp", "-n", str(image)], args.bench,
                 TOP_TIMEOUT if name == "top" else TIMEOUT)
    target = args.netlist if args.netlist is not None else "the macro models"
    print(f"PASS   {args.bench} gate-level test on {target} in Icarus "
          f"({time.time() - start:.0f} s)")
    if name == "top" and args.netlist is not None:
        top_test(args.netlist, cells, models, build)
    if args.rtl_list is None:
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
    print(f"PASS   {args.bench} on the RTL to the same cycle {cycles}")


# TOP-LEVEL TEST
# The top-level testbench uses classes and virtual interfaces, which Icarus
# does not take, so it runs on the netlist in Verilator, with random initial
# values instead of X. Only the flop cells are replaced (see the file).
def top_test(netlist, cells, models, build):
    if shutil.which("verilator") is None:
        fail("verilator is not installed")
    bench = [line.strip() for line in (ROOT / "dv" / "top" / "files.f").read_text().splitlines()
             if line.strip() and not line.startswith("-f ")]
    combinational = [path for path in sorted(cells.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    sources = ([str(GATE / "netlist.vlt"), str(ROOT / "rtl" / "hnv_pkg.sv")] + bench +
               [str(path) for path in models] + [str(netlist)] +
               [str(path) for path in combinational] +
               [str(GATE / "asap7_seq_verilator.v"), str(cells / "empty.v")])
    top_build = build / "tb_top"
    command = ["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique",
               "--x-assign", "unique", "--timescale", "1ns/1ps", "-Wno-SPECIFYIGN", "-Wno-WIDTH",
               "-j", "4", "-I" + str(MODELS), "--top-module", "tb_top", "-Mdir", str(top_build)]
    # Without C++ optimization the build takes a third of the time and half
    # the memory, and the test is short.
    for option in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL"):
        command += ["-MAKEFLAGS", f"{option}=-O0"]
    command += sources
    start = time.time()
    with open(build / "tb_top_build.log", "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT,
                                    timeout=TOP_TIMEOUT)
        except subprocess.TimeoutExpired:
            fail(f"verilator time-out after {TOP_TIMEOUT} s, see {build / 'tb_top_build.log'}")
    if result.returncode != 0:
        fail(f"verilator, see {build / 'tb_top_build.log'}")
    built = time.time()
    log_path = build / "tb_top_run.log"
    with open(log_path, "w") as log:
        try:
            result = subprocess.run([str(top_build / "Vtb_top"), "+verilator+rand+reset+2",
                                     "+verilator+seed+1", f"+TEST={TOP_TEST}"],
                                    stdout=log, stderr=subprocess.STDOUT, timeout=TOP_TIMEOUT)
        except subprocess.TimeoutExpired:
            fail(f"time-out after {TOP_TIMEOUT} s, see {log_path}")
    text = log_path.read_text(errors="replace")
    if (result.returncode != 0 or re.search(r"%Error|%Fatal|FAIL|Assertion failed", text) or
            "TEST PASSED" not in text):
        fail(f"top-level test {TOP_TEST} on {netlist}, see {log_path}")
    print(f"PASS   top-level test {TOP_TEST} on {netlist} in Verilator "
          f"(build {built - start:.0f} s, run {time.time() - built:.0f} s)")


def run(log_path, command, bench, timeout=TIMEOUT):
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        fail(f"time-out after {timeout} s, see {log_path}")
    text = log_path.read_text()
    passed = re.search(r"^TEST PASSED at cycle (\d+)$", text, re.MULTILINE)
    if result.returncode != 0 or "ERROR" in text or passed is None:
        fail(f"{bench} gate-level test, see {log_path}")
    return int(passed.group(1))


if __name__ == "__main__":
    main()
