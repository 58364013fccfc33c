#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TIMEOUT = 1800


def fail(message):
    print(f"FAIL   {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("top", help="synthesized module, for example hnv_irq_coalesce")
    parser.add_argument("netlist", type=Path)
    args = parser.parse_args()

    unit = args.top.removeprefix("hnv_")
    testbench = ROOT / "dv" / "gate" / f"tb_gate_{unit}.sv"
    models = ROOT / "dv" / "gate" / "fakeram_models.v"
    cells = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"

    # INPUTS
    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail(f"{tool} is not installed")
    for path in (testbench, models, args.netlist):
        if not path.is_file():
            fail(f"{path} is missing")
    cell_files = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    if not all(path.is_file() for path in cell_files) or len(cell_files) < 2:
        fail(f"no ASAP7 cell models in {cells}")

    # BUILD
    build = ROOT / "build" / "gate" / args.top
    build.mkdir(parents=True, exist_ok=True)
    image = build / "sim.vvp"
    sources = [testbench, args.netlist, models] + cell_files
    command = ["iverilog", "-g2012", "-I", str(testbench.parent), "-o", str(image),
               "-s", f"tb_gate_{unit}"] + [str(path) for path in sources]
    with open(build / "build.log", "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            fail(f"iverilog, see {build / 'build.log'}")

    # RUN
    log_path = build / "run.log"
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(["vvp", "-n", str(image)], stdout=log,
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        fail(f"time-out after {TIMEOUT} s, see {log_path}")
    text = log_path.read_text()
    if result.returncode != 0 or "ERROR" in text or "TEST PASSED" not in text:
        fail(f"{args.top} gate-level test, see {log_path}")
    print(f"PASS   {args.top} gate-level test on {args.netlist}")


if __name__ == "__main__":
    main()
