#!/usr/bin/env python3
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from run_tests import VERILATOR, discover, seed_of, verdict

ROOT = Path(__file__).resolve().parent.parent
GATE = ROOT / "dv" / "gate"
MODELS = GATE / "models"
TIMEOUT = 1800
TOP_TIMEOUT = 3600
RTL_TIMEOUT = 900
TEST_END = re.compile(r"^\S+: (\d+) commands submitted, (\d+) completed, (\d+) cycles$", re.M)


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
    parser.add_argument("--top-tests", nargs="*", default=[],
                        help="tests of dv/top/tests.txt to run on a netlist of hnv_top")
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
    start = time.time()
    command = ["iverilog", "-g2012", "-I", str(GATE), "-I", str(MODELS), "-o", str(image),
               "-s", f"tb_gate_{name}"] + [str(path) for path in sources]
    with open(build / "build.log", "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            fail(f"iverilog, see {build / 'build.log'}")

    # NETLIST RUN
    compiled = time.time()
    cycles = run(build / "run.log", ["vvp", "-n", str(image)], args.bench,
                 TOP_TIMEOUT if name == "top" else TIMEOUT)
    target = args.netlist if args.netlist is not None else "the macro models"
    print(f"PASS   {args.bench} gate-level test on {target} in Icarus "
          f"(build {compiled - start:.0f} s, run {time.time() - compiled:.0f} s)")
    if name == "top" and args.netlist is not None:
        top_tests(args.netlist, models, build, args.top_tests)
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


# TOP-LEVEL TESTS
# The top-level testbench uses classes and virtual interfaces, which Icarus
# does not take, so it runs in Verilator, with random initial values instead
# of X. Verilator does not finish inlining half a million cell instances, so
# Yosys first replaces each cell by its Liberty function (see cell_logic.tcl).
# Every test runs with the seed of run_tests.py, first on the RTL and then on
# the netlist, and must end on the same cycle on both.
def top_tests(netlist, models, build, names):
    for tool in ("yosys", "verilator"):
        if shutil.which(tool) is None:
            fail(f"{tool} is not installed")
    tests = listed_tests(names)
    rtl = rtl_runs(tests, build)

    # NETLIST BUILD
    logic = build / "hnv_top_logic.v"
    environment = dict(os.environ, HNV_NETLIST=str(netlist.resolve()), HNV_TOP="hnv_top",
                       HNV_LOGIC=str(logic), TMPDIR="/tmp")
    start = time.time()
    limited(["yosys", "-q", "-l", str(build / "cell_logic.log"), "-c",
             str(GATE / "cell_logic.tcl")], build / "cell_logic.out", "yosys", environment)
    check_cells(logic)
    converted = time.time()

    bench = [line.strip() for line in (ROOT / "dv" / "top" / "files.f").read_text().splitlines()
             if line.strip() and not line.startswith("-f ")]
    sources = ([str(ROOT / "rtl" / "hnv_pkg.sv")] + bench + [str(path) for path in models] +
               [str(logic)])
    top_build = build / "tb_top"
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--x-initial",
               "unique", "--x-assign", "unique", "--timescale", "1ns/1ps", "-I" + str(MODELS),
               "--top-module", "tb_top", "-Mdir", str(top_build)]
    limited(command + sources, build / "tb_top_verilator.log", "verilator", cwd=ROOT)

    # The C++ is compiled after Verilator has ended, which frees its 6 GB.
    # Without optimization the compile takes a third of the time and half the
    # memory.
    command = ["make", "-C", str(top_build), "-f", "Vtb_top.mk", "-j", "4"]
    command += [f"{option}=-O0" for option in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")]
    limited(command, build / "tb_top_make.log", "C++ build of tb_top")
    built = time.time()
    print(f"PASS   tb_top built on {netlist} (Yosys {converted - start:.0f} s, "
          f"Verilator and C++ {built - converted:.0f} s)")

    # NETLIST RUNS
    failed = 0
    for name, plusargs in tests:
        end, reason, seconds = run_top(top_build / "Vtb_top", name, plusargs,
                                       build / f"{name}.log", TOP_TIMEOUT)
        rtl_end, rtl_reason, rtl_seconds = rtl[name]
        times = f"run {seconds:.0f} s, {rtl_seconds:.0f} s on the RTL"
        if reason or rtl_reason:
            failed += 1
            if reason:
                print(f"FAIL   {name} on the netlist: {reason} ({times})")
            if rtl_reason:
                print(f"FAIL   {name} on the RTL: {rtl_reason}")
        elif end != rtl_end:
            failed += 1
            print(f"FAIL   {name} ends at cycle {end[2]} with {end[1]} of {end[0]} commands "
                  f"completed on the netlist and at cycle {rtl_end[2]} with {rtl_end[1]} of "
                  f"{rtl_end[0]} on the RTL ({times})")
        else:
            print(f"PASS   {name} on the netlist at cycle {end[2]} as on the RTL ({times})")
    if failed:
        fail(f"{failed} of {len(tests)} top-level tests on {netlist}")


def listed_tests(names):
    if not names:
        fail("no top-level test given for the netlist")
    errors = []
    listed = {test.name: test.plusargs for test in discover(errors) if test.top == "tb_top"}
    if errors:
        fail(f"test lists: {'; '.join(errors)}")
    missing = [name for name in names if name not in listed]
    if missing:
        fail(f"not a test of tb_top in dv/top/tests.txt: {', '.join(missing)}")
    return [(name, listed[name]) for name in names]


# The RTL build takes the options of run_tests.py, so each run here is the
# same as that test in make test.
def rtl_runs(tests, build):
    rtl_build = build / "tb_top_rtl"
    command = VERILATOR + ["-f", "dv/top/files.f", "--top-module", "tb_top", "-Mdir",
                           str(rtl_build), "-j", "2"]
    start = time.time()
    limited(command, build / "tb_top_rtl_build.log", "Verilator build of tb_top on the RTL",
            cwd=ROOT)
    print(f"PASS   tb_top built on the RTL ({time.time() - start:.0f} s)")
    results = {}
    for name, plusargs in tests:
        results[name] = run_top(rtl_build / "Vtb_top", name, plusargs,
                                build / f"{name}_rtl.log", RTL_TIMEOUT)
        end, reason, seconds = results[name]
        if reason:
            print(f"FAIL   {name} on the RTL: {reason}")
        else:
            print(f"PASS   {name} on the RTL at cycle {end[2]} ({seconds:.0f} s)")
    return results


# Returns the end line's commands submitted, completed and cycle, or a reason
def run_top(binary, name, plusargs, log_path, timeout):
    command = [str(binary), "+verilator+rand+reset+2",
               f"+verilator+seed+{seed_of(name)}"] + plusargs
    start = time.time()
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return None, f"time-out after {timeout} s, see {log_path}", time.time() - start
    except OSError as error:
        return None, str(error), 0.0
    seconds = time.time() - start
    text = log_path.read_text(errors="replace")
    ends = TEST_END.findall(text)
    reason = verdict(code, text.splitlines())
    if not reason and not ends:
        reason = "no line with the end cycle"
    if not reason:
        return tuple(int(figure) for figure in ends[-1]), "", seconds
    return None, f"{reason}, see {log_path}", seconds


# Runs a long step in a process group of its own, so that a time-out also
# ends the compilers that make starts.
def limited(command, log_path, step, environment=None, cwd=None, check=True):
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                   env=environment, start_new_session=True)
        try:
            code = process.wait(timeout=TOP_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            fail(f"{step} time-out after {TOP_TIMEOUT} s, see {log_path}")
    if check and code != 0:
        fail(f"{step}, see {log_path}")
    return code


# Every flop cell must come out as one flop of the same kind, DFFASRHQN with
# its asynchronous set and reset, and every macro as itself.
def check_cells(logic):
    before = json.loads(Path(f"{logic}.cells.json").read_text())["modules"]
    after = json.loads(Path(f"{logic}.logic.json").read_text())["modules"]
    kinds = (("flops with asynchronous set and reset", "DFFASR", ("$_DFFSR_PPP_",)),
             ("flops without reset", "DFFH", ("$_DFF_P_",)),
             ("sequential cells in all", "DFF",
              ("$_DFF", "$_SDFF", "$_ALDFF", "$_DLATCH", "$_SR_")),
             ("macros", "fake", ("fake",)))
    for module, figures in after.items():
        cells = before[module]["num_cells_by_type"]
        logic_cells = figures["num_cells_by_type"]
        unchecked = [kind for kind in cells
                     if kind.startswith(("DFFL", "DHL", "DLL", "SDF", "ICG"))]
        if unchecked:
            fail(f"{module[1:]}: no check for {', '.join(unchecked)} after Yosys")
        for kind, cell_prefix, logic_prefixes in kinds:
            expected = sum(n for name, n in cells.items() if name.startswith(cell_prefix))
            seen = sum(n for name, n in logic_cells.items() if name.startswith(logic_prefixes))
            if expected != seen:
                fail(f"{module[1:]}: {expected} {kind} in the netlist, {seen} after Yosys")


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
    # A whole-block run takes most of an hour, so each line goes out as it is printed
    sys.stdout.reconfigure(line_buffering=True)
    main()
