#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CLOCK_NAME = "core_clock"
CLOCK_PERIOD = 2083.0
CORNERS = {"WC": "_SS_", "BC": "_FF_"}

# Steps of one layout in the order the flow runs them, with the files each
# writes to the log folder, its log last. Every file must be there and no older
# than the log of the step before, so that no report of an earlier run passes
# for this one.
FLOW_STEPS = ["1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
              "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
              "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
              "5_3_fillcell", "6_1_fill", "6_report"]
STEPS = ([("1_1_yosys_canonicalize", [".log"]), ("1_2_yosys", [".log"])]
         + [(step, [".json", ".log"]) for step in FLOW_STEPS]
         + [("6_timing", [".sdc", "_ports.txt", ".log"])])

# Metrics of the global route, the detail route and the final report. The
# final report's slacks are the worst over the WC and BC corners.
METRICS = [
    ("5_1_grt", "globalroute__design__violations", lambda value: value == 0,
     "global route violations"),
    ("5_2_route", "detailedroute__route__drc_errors", lambda value: value == 0,
     "router DRC violations"),
    ("5_2_route", "detailedroute__antenna__violating__nets", lambda value: value == 0,
     "antenna violations"),
    ("6_report", "finish__timing__setup__ws", lambda value: value >= 0, "setup slack"),
    ("6_report", "finish__timing__hold__ws", lambda value: value >= 0, "hold slack"),
]

# Error lines of OpenROAD, Yosys and Tcl
ERROR = re.compile(r"^(\[ERROR [A-Z]+-\d+\]|ERROR: |Error: )", re.M)

# Lines of syn/final_timing.tcl and of the tools it runs
CORNER_SLACK = re.compile(r"^final_timing: (\w+) (setup|hold) slack (\S+)$", re.M)
ROUTED = re.compile(r"^final_timing: routed (\d)$", re.M)
PARTIAL = re.compile(r"^Found (\d+) partially unannotated drivers\.$", re.M)
SETUP_CHECK = re.compile(r"^final_timing: setup check (\w+)$", re.M)
LIBERTY = re.compile(r"^read_liberty -corner (\w+) (\S+)$", re.M)

# The SDC as the final timing run read it
CLOCK = re.compile(r"^create_clock -name (\S+) -period (\S+).*\[get_ports \{([^}]*)\}\]$")
PORT_DELAY = re.compile(r"^set_(input|output)_delay (\S+) -clock \[get_clocks \{(\S+)\}\](.*)"
                        r"\[get_ports \{([^}]*)\}\]$")
# Every command that syn/constraints.sdc gives, as write_sdc puts it. Any other
# command, a timing exception for one, needs its reason and a place here.
COMMANDS = ("current_design", "create_clock", "set_propagated_clock", "set_input_delay",
            "set_output_delay", "set_driving_cell", "set_load")

failed = False


def report(passes, check, detail):
    global failed
    failed |= not passes
    print(f"{'PASS' if passes else 'FAIL'}   {check}: {detail}")


def read(path):
    return path.read_text(errors="replace") if path.is_file() else ""


# STEPS AND LOGS
def check_steps(log_dir):
    missing = []
    older = []
    previous = None
    for step, suffixes in STEPS:
        files = [log_dir / f"{step}{suffix}" for suffix in suffixes]
        for path in files:
            if not path.is_file():
                missing.append(path.name)
            elif previous is not None and path.stat().st_mtime < previous[1]:
                older.append(f"{path.name} before {previous[0]}")
        if files[-1].is_file():
            previous = (files[-1].name, files[-1].stat().st_mtime)
    report(not missing, "every step of the flow has its log, metrics and reports",
           f"missing {', '.join(missing)}" if missing else f"{len(STEPS)} steps")
    report(not older, "every step is no older than the step before it",
           ", ".join(older) if older else "in flow order")

    stopped = sorted(path.name for path in log_dir.glob("*.tmp.log"))
    report(not stopped, "no step was cut off", ", ".join(stopped) or "no .tmp.log")

    logs = sorted(log_dir.glob("*.log"))
    refused = [path.name for path in logs if "STA-1140" in read(path)]
    report(logs and not refused, "Liberty read at every corner",
           f"STA-1140 in {', '.join(refused)}" if refused else f"no STA-1140 in {len(logs)} logs")
    errors = [path.name for path in logs if ERROR.search(read(path))]
    report(logs and not errors, "every step ended without error",
           f"errors in {', '.join(errors)}" if errors else f"no error line in {len(logs)} logs")


# METRICS
def check_metrics(log_dir):
    for step, name, passes, meaning in METRICS:
        path = log_dir / f"{step}.json"
        metrics = json.loads(path.read_text()) if path.is_file() else {}
        if name not in metrics:
            report(False, meaning, f"{name} not found in {path}")
        else:
            report(passes(metrics[name]), meaning, metrics[name])


# POWER GRID
# The final report stops on a PSM error, but only warns on some faults, and
# skips the analysis when the platform names no supply voltage.
def check_power_grid(log_dir):
    text = read(log_dir / "6_report.log")
    for net in ("VDD", "VSS"):
        connected = f"[INFO PSM-0040] All shapes on net {net} are connected." in text
        analysed = re.search(rf"^Net\s+: {net}$", text, re.M) is not None
        report(connected and analysed, f"power grid of {net}",
               "connected and analysed" if connected and analysed
               else "PSM-0040 or IR report missing in 6_report.log")
    warnings = re.findall(r"^\[WARNING PSM-\d+\].*$", text, re.M)
    skipped = re.findall(r"^IR drop analysis .* skipped.*$", text, re.M)
    found = skipped + warnings
    report(not found, "power grid analysis without warning",
           f"{len(found)} lines, the first {found[0]}" if found else "none")


# CORNERS AND SLACK
def check_timing(log_dir):
    path = log_dir / "6_timing.log"
    text = read(path)
    report("final_timing: done" in text, "final timing run finished",
           "final_timing: done" if "final_timing: done" in text else f"not in {path}")

    libraries = {}
    for corner, library in LIBERTY.findall(text):
        libraries.setdefault(corner, []).append(Path(library).name)
    for corner, tag in CORNERS.items():
        cells = [name for name in libraries.get(corner, []) if name.startswith("asap7sc7p5t_")]
        wrong = [name for name in cells if tag not in name]
        report(cells and not wrong, f"cell libraries of {corner}",
               f"{len(cells)} {tag.strip('_')} libraries" if cells and not wrong
               else f"not {tag.strip('_')}: {', '.join(wrong)}" if wrong else "none read")
    extra = sorted(set(libraries) - set(CORNERS))
    report(not extra, "no other corner", ", ".join(extra) or f"{' and '.join(CORNERS)} only")

    slacks = {}
    for corner, check, value in CORNER_SLACK.findall(text):
        slacks.setdefault((corner, check), []).append(value)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            meaning = f"{check} slack at {corner}, extracted parasitics"
            values = slacks.get((corner, check), [])
            if len(values) != 1:
                report(False, meaning, f"{len(values)} values in {path}")
            elif not re.fullmatch(r"-?\d+(\.\d+)?", values[0]):
                report(False, meaning, f"{values[0]} (INF when no path is timed)")
            else:
                report(float(values[0]) >= 0, meaning, values[0])


# ROUTING
def check_routing(log_dir):
    text = read(log_dir / "6_timing.log")
    routed = ROUTED.findall(text)
    report(routed == ["1"], "every net with two or more pins has a route",
           f"design_is_routed {routed[0]}" if routed else "design_is_routed not in 6_timing.log")
    partial = PARTIAL.findall(text)
    report(partial == ["0"], "every load of every net is reached by its route",
           f"{partial[0]} partially unannotated drivers" if partial
           else "parasitic annotation not in 6_timing.log")


# CONSTRAINTS
def check_constraints(log_dir):
    text = read(log_dir / "6_timing.log")
    setup = SETUP_CHECK.findall(text)
    report(setup == ["clean"], "no unclocked flop, unconstrained endpoint, port without delay or loop",
           f"check_setup {setup[0]}" if setup else "check_setup not in 6_timing.log")

    sdc_path = log_dir / "6_timing.sdc"
    ports_path = log_dir / "6_timing_ports.txt"
    if not sdc_path.is_file() or not ports_path.is_file():
        report(False, "clock and port delays", f"{sdc_path.name} or {ports_path.name} missing")
        return

    clocks = []
    delays = {}
    foreign = []
    others = []
    text = sdc_path.read_text().replace("\\\n", " ")
    for line in text.splitlines():
        line = " ".join(line.split())
        if not line or line.startswith("#"):
            continue
        if (match := CLOCK.match(line)):
            clocks.append((match.group(1), match.group(2), match.group(3).split()))
        elif (match := PORT_DELAY.match(line)):
            direction, _, clock, flags, ports = match.groups()
            flags = flags.split()
            if clock != CLOCK_NAME or "-clock_fall" in flags:
                foreign.append(line)
            limits = [limit for limit in ("min", "max") if f"-{limit}" in flags] or ["min", "max"]
            edges = [edge for edge in ("rise", "fall") if f"-{edge}" in flags] or ["rise", "fall"]
            for port in ports.split():
                entry = delays.setdefault((direction, port), set())
                entry.update((limit, edge) for limit in limits for edge in edges)
        elif line.startswith(("create_clock", "set_input_delay", "set_output_delay")):
            foreign.append(line)
        elif line.split()[0] not in COMMANDS:
            others.append(line)

    sources = [port for _, _, ports in clocks for port in ports]
    single = len(clocks) == 1 and clocks[0][0] == CLOCK_NAME and float(clocks[0][1]) == CLOCK_PERIOD
    report(single, f"one clock {CLOCK_NAME} of {CLOCK_PERIOD:.0f} ps",
           ", ".join(f"{name} {period} ps on {' '.join(ports)}" for name, period, ports in clocks)
           or "no create_clock")
    report(not foreign, f"every port delay is relative to {CLOCK_NAME} and parsed",
           "; ".join(foreign[:3]) or "yes")
    report(not others, "no constraint in the routed SDC beyond those of syn/constraints.sdc",
           "; ".join(others[:3]) or "none")

    needed = {(limit, edge) for limit in ("min", "max") for edge in ("rise", "fall")}
    short = []
    counted = 0
    for line in ports_path.read_text().splitlines():
        direction, port = line.split(" ", 1)
        if direction in ("power", "ground") or port in sources:
            continue
        kinds = {"input": ["input"], "output": ["output"]}.get(direction, ["input", "output"])
        counted += 1
        for kind in kinds:
            have = delays.get((kind, port), set())
            if not needed <= have:
                lacking = sorted({limit for limit, _ in needed - have})
                short.append(f"{port} ({kind} {'/'.join(lacking)})")
    report(counted and not short, "a minimum and a maximum delay on every port but the clock",
           f"{len(short)} of {counted} ports lack one: {', '.join(short[:8])}" if short
           else f"{counted} ports")


def main():
    log_dir = Path(sys.argv[1])
    check_steps(log_dir)
    check_metrics(log_dir)
    check_power_grid(log_dir)
    check_timing(log_dir)
    check_routing(log_dir)
    check_constraints(log_dir)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
