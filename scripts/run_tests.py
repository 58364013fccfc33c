#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
WAIVERS = "rtl/lint_waivers.vlt"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
FAILURE = re.compile(r"%Error|%Fatal|FAIL|\bERROR\b|Assertion failed")
VERILATOR = ["verilator", "--binary", "--timing", "--assert",
             "--x-initial", "unique", "--x-assign", "unique", WAIVERS]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
COVER_POINTS = ROOT / "dv" / "top" / "hnv_tb_cover.sv"
DESIGN_LIST = ROOT / "rtl" / "hnv.f"
COVERAGE_TARGET = 90.0
INFO_RECORDS = ("TN:", "SF:", "FN:", "FNDA:", "FNF:", "FNH:", "DA:", "BRDA:", "BRF:", "BRH:",
                "LF:", "LH:", "end_of_record")
coverage = False


def set_root(root, with_coverage):
    global ROOT, BUILD, KNOWN_ISSUES, COVERAGE_EXCLUSIONS, COVER_POINTS, DESIGN_LIST, coverage
    ROOT = root.resolve()
    coverage = with_coverage
    BUILD = ROOT / "build" / ("coverage" if coverage else "test")
    KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
    COVERAGE_EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
    COVER_POINTS = ROOT / "dv" / "top" / "hnv_tb_cover.sv"
    DESIGN_LIST = ROOT / "rtl" / "hnv.f"


class Test:
    def __init__(self, directory, top, name, plusargs):
        self.directory = directory
        self.top = top
        self.name = name
        self.plusargs = plusargs
        self.build_dir = BUILD / directory.relative_to(ROOT / "dv") / top
        self.passed = False
        self.reason = ""


def read_lines(path):
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            yield line


def discover(errors):
    directories = sorted(p for p in (ROOT / "dv" / "unit").glob("*") if p.is_dir())
    if (ROOT / "dv" / "top").is_dir():
        directories.append(ROOT / "dv" / "top")
    if not directories:
        errors.append("no test directory under dv/unit or dv/top")
    tests = []
    for directory in directories:
        relative = directory.relative_to(ROOT)
        for required in ("files.f", "tests.txt"):
            if not (directory / required).is_file():
                errors.append(f"{relative}: {required} is missing")
        if not (directory / "tests.txt").is_file():
            continue
        count = len(tests)
        for line in read_lines(directory / "tests.txt"):
            words = line.split()
            if len(words) < 2:
                errors.append(f"{relative}/tests.txt: needs a top and a name: {line}")
                continue
            tests.append(Test(directory, words[0], words[1], words[2:]))
        if len(tests) == count:
            errors.append(f"{relative}/tests.txt lists no test")
    names = [test.name for test in tests]
    for name in sorted({n for n in names if names.count(n) > 1}):
        errors.append(f"test name {name} is used twice")
    return tests


def read_known_issues(errors):
    known = {}
    if KNOWN_ISSUES.is_file():
        for line in read_lines(KNOWN_ISSUES):
            name, _, reason = line.partition(" ")
            if not reason.strip():
                errors.append(f"known issue {name} gives no reason")
            if name in known:
                errors.append(f"known issue {name} is listed twice")
            known[name] = reason.strip()
    return known


def build(key, jobs):
    directory, top = key
    build_dir = BUILD / directory.relative_to(ROOT / "dv") / top
    build_dir.mkdir(parents=True, exist_ok=True)
    command = VERILATOR + (COVERAGE_FLAGS if coverage else []) + [
               "-f", str((directory / "files.f").relative_to(ROOT)),
                           "--top-module", top, "-Mdir", str(build_dir), "-j", str(jobs)]
    with open(build_dir / "build.log", "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0


def seed_of(name):
    # Verilator treats seed 0 as a request for a random seed.
    return zlib.crc32(name.encode()) % 0x7FFFFFFE + 1


def run(test, timeout):
    log_path = test.build_dir / f"{test.name}.log"
    command = [str(test.build_dir / f"V{test.top}"), "+verilator+rand+reset+2",
               f"+verilator+seed+{seed_of(test.name)}"] + test.plusargs
    if coverage:
        command.append(f"+verilator+coverage+file+{test.build_dir / test.name}.dat")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        test.reason = f"timed out after {timeout} s"
        return
    test.reason = verdict(code, log_path.read_text(errors="replace").splitlines())
    test.passed = not test.reason


# The reason a run failed, or "" when it passed
def verdict(code, lines):
    failures = [line.strip() for line in lines if FAILURE.search(line)]
    if code != 0:
        return f"exit code {code}" + (f", {failures[0]}" if failures else "")
    if failures:
        return failures[0]
    if not any("TEST PASSED" in line for line in lines):
        return "no TEST PASSED line"
    return ""


# COVERAGE
# verilator_coverage merges the data of every test and writes it as lcov
# records: DA for lines and BRDA for branch arms. Only files under rtl/ count.

# An entry names lines, whose line and branch records leave the count, or
# one branch arm on a line that is itself hit.
def read_exclusions(errors):
    lines, arms = {}, {}
    if not COVERAGE_EXCLUSIONS.is_file():
        errors.append(f"{COVERAGE_EXCLUSIONS.relative_to(ROOT)} is missing")
        return lines, arms
    for line in read_lines(COVERAGE_EXCLUSIONS):
        where, _, reason = line.partition(" ")
        match = re.fullmatch(r"(rtl/\S+?):(\d+)(?:-(\d+)|:(\w+))?", where)
        if not match or not reason.strip():
            errors.append("coverage exclusion needs rtl/<file>:<line>[-<line>] or "
                          f"rtl/<file>:<line>:<arm> and a reason: {line}")
            continue
        source, first = match.group(1), int(match.group(2))
        if match.group(4):
            if (source, first, match.group(4)) in arms:
                errors.append(f"coverage exclusion {where} is listed twice")
            arms[(source, first, match.group(4))] = reason.strip()
            continue
        last = int(match.group(3) or first)
        if last < first:
            errors.append(f"coverage exclusion range runs backwards: {line}")
        for number in range(first, last + 1):
            if (source, number) in lines:
                errors.append(f"coverage exclusion {source}:{number} is listed twice")
            lines[(source, number)] = reason.strip()
    return lines, arms


def read_info(path, errors):
    lines, branches = {}, {}
    source = None
    for text in path.read_text().splitlines():
        if not text.startswith(INFO_RECORDS):
            errors.append(f"{path.name}: unparsed line: {text[:80]}")
            continue
        try:
            if text.startswith("SF:"):
                source = Path(text[3:])
                if source.is_absolute() and source.is_relative_to(ROOT):
                    source = source.relative_to(ROOT)
                source = str(source)
            elif text.startswith("DA:") and source.startswith("rtl/"):
                number, count = text[3:].split(",")[:2]
                key = (source, int(number))
                lines[key] = lines.get(key, 0) + int(count)
            elif text.startswith("BRDA:") and source.startswith("rtl/"):
                number, block, arm, count = text[5:].split(",")
                key = (source, int(number), block, arm)
                branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
        except (ValueError, AttributeError):
            errors.append(f"{path.name}: unparsed line: {text[:80]}")
    return lines, branches


def read_cover_points(path, errors):
    points = {}
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            errors.append(f"{path.name}: unparsed line: {text[:80]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") == "user" and fields.get("h", "").startswith("tb_top.u_cover."):
            points[fields["o"]] = points.get(fields["o"], 0) + int(match.group(2))
    return points


# The test plan's points are the ones that hnv_tb_cover declares
def planned_cover_points(errors):
    if not COVER_POINTS.is_file():
        errors.append(f"{COVER_POINTS.relative_to(ROOT)} is missing")
        return []
    names = re.findall(r"^\s*`HNV_TB_COVER\((\w+),", COVER_POINTS.read_text(), re.M)
    if not names:
        errors.append(f"{COVER_POINTS.relative_to(ROOT)} declares no cover point")
    return names


def design_files(path, errors):
    if not path.is_file():
        errors.append(f"{path.relative_to(ROOT)} is missing")
        return []
    files = []
    for entry in read_lines(path):
        if entry.startswith("-f "):
            files += design_files(ROOT / entry[3:].strip(), errors)
        elif entry.endswith(".sv"):
            files.append(entry)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def coverage_report(tests, errors):
    data = []
    for test in tests:
        path = test.build_dir / f"{test.name}.dat"
        if path.is_file():
            data.append(str(path))
        else:
            errors.append(f"{test.name} wrote no coverage data")
    if not data:
        errors.append("no coverage data")
        return
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    merged.unlink(missing_ok=True)
    info.unlink(missing_ok=True)
    for command in (["verilator_coverage", "--write", str(merged)] + data,
                    ["verilator_coverage", "--write-info", str(info), str(merged)],
                    ["verilator_coverage", "--annotate", str(BUILD / "annotate"), str(merged)]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            errors.append(f"{command[1]} failed: {result.stderr.strip()[:200]}")
            return

    if not info.is_file() or not merged.is_file():
        errors.append("verilator_coverage wrote no merged data or lcov report")
        return
    exclusions, excluded_arms = read_exclusions(errors)
    lines, branches = read_info(info, errors)
    if not lines:
        errors.append(f"{info.name} holds no line record of a file under rtl/")
    if not branches:
        errors.append(f"{info.name} holds no branch record of a file under rtl/")

    # A design file with procedural code but no line record was built into no
    # bench, or under another path, and would drop out of the count unseen.
    covered = {key[0] for key in lines}
    for source in design_files(DESIGN_LIST, errors):
        path = ROOT / source
        if not path.is_file():
            errors.append(f"{source} of {DESIGN_LIST.relative_to(ROOT)} is missing")
        elif source not in covered and re.search(r"^\s*always", path.read_text(), re.M):
            errors.append(f"{source} has no line record in {info.name}")
    for key, reason in sorted(exclusions.items()):
        if key not in lines:
            errors.append(f"coverage exclusion {key[0]}:{key[1]} names no coverage point")
        elif lines[key] > 0:
            errors.append(f"coverage exclusion {key[0]}:{key[1]} is hit {lines[key]} times")
    for (source, number, arm) in sorted(excluded_arms):
        counts = [count for key, count in branches.items() if key[:2] == (source, number)
                  and key[3] == arm]
        if not counts:
            errors.append(f"coverage exclusion {source}:{number}:{arm} names no branch arm")
        elif any(counts):
            errors.append(f"coverage exclusion {source}:{number}:{arm} is hit {sum(counts)} times")
    lines = {key: count for key, count in lines.items() if key not in exclusions}
    branches = {key: count for key, count in branches.items() if key[:2] not in exclusions
                and (key[0], key[1], key[3]) not in excluded_arms}

    print(f"{'file':40} {'lines':>15} {'branches':>15}")
    for source in sorted({key[0] for key in lines}):
        line_hit = sum(1 for key, count in lines.items() if key[0] == source and count)
        line_all = sum(1 for key in lines if key[0] == source)
        branch_hit = sum(1 for key, count in branches.items() if key[0] == source and count)
        branch_all = sum(1 for key in branches if key[0] == source)
        print(f"{source:40} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all):5.1f}%")
    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    line_cov = percent(line_hit, len(lines))
    branch_cov = percent(branch_hit, len(branches))
    print(f"COVERAGE lines {line_hit}/{len(lines)} {line_cov:.1f}%, "
          f"branches {branch_hit}/{len(branches)} {branch_cov:.1f}%, "
          f"{len(exclusions)} lines and {len(excluded_arms)} branch arms excluded")
    if line_cov < COVERAGE_TARGET:
        errors.append(f"line coverage {line_cov:.1f}% is below {COVERAGE_TARGET:.0f}%")
    if branch_cov < COVERAGE_TARGET:
        errors.append(f"branch coverage {branch_cov:.1f}% is below {COVERAGE_TARGET:.0f}%")

    points = read_cover_points(merged, errors)
    planned = planned_cover_points(errors)
    for name in planned:
        count = points.get(name)
        print(f"COVER  {name:32} {'missing' if count is None else count}")
        if count is None:
            errors.append(f"cover point {name} is not in the coverage data")
        elif count == 0:
            errors.append(f"cover point {name} not hit")
    for name in sorted(set(points) - set(planned)):
        errors.append(f"cover point {name} is in the coverage data but not in the test plan")


# ACCEPTANCE
# The random mix of the acceptance test, split into jobs of fixed seeds

def acceptance(commands, parts, jobs, timeout, errors):
    directory = ROOT / "dv" / "top"
    per_part = -(-commands // parts)
    tests = [Test(directory, "tb_top", f"acceptance_{part}",
                  ["+TEST=acceptance", f"+COUNT={per_part}", f"+JOB={part}",
                   "+MAX_CYCLES=200000000"]) for part in range(parts)]
    if not build((directory, "tb_top"), jobs):
        errors.append(f"build failed ({(tests[0].build_dir / 'build.log').relative_to(ROOT)})")
        return tests, 0
    start = time.monotonic()
    with ThreadPoolExecutor(jobs) as pool:
        list(pool.map(lambda test: run(test, timeout), tests))
    minutes = (time.monotonic() - start) / 60
    total = worst_io = worst_admin = admin = 0
    for test in tests:
        text = (test.build_dir / f"{test.name}.log").read_text(errors="replace")
        match = re.search(r"ACCEPT job \d+: (\d+) of (\d+) commands completed", text)
        completed = int(match.group(1)) if match else 0
        total += completed
        io = re.search(r"ACCEPT job \d+ worst SQE read to CQE: (\d+) cycles", text)
        adm = re.search(r"ACCEPT job \d+ admin: (\d+) commands, worst doorbell to CQE (\d+)", text)
        figures = "no latency figures"
        if io and adm:
            worst_io = max(worst_io, int(io.group(1)))
            admin += int(adm.group(1))
            worst_admin = max(worst_admin, int(adm.group(2)))
            figures = (f"worst SQE read to CQE {io.group(1)} cycles, {adm.group(1)} admin "
                       f"commands, worst {adm.group(2)} cycles")
        elif test.passed:
            errors.append(f"{test.name} printed no latency figures")
        print(f"ACCEPT {test.name}: {completed} commands completed, {figures}"
              + ("" if test.passed else f", failed: {test.reason}"))
    print(f"ACCEPT total {total} commands completed, {commands} required, "
          f"{minutes:.0f} minutes with {jobs} jobs at a time")
    print(f"ACCEPT worst SQE read to CQE {worst_io} cycles, {admin} admin commands, "
          f"worst doorbell to CQE {worst_admin} cycles")
    if total < commands:
        errors.append(f"acceptance completed {total} commands, fewer than {commands}")
    return tests, total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--acceptance", type=int, metavar="COMMANDS", default=0)
    parser.add_argument("--parts", type=int, default=16)
    arguments = parser.parse_args()
    set_root(arguments.root, arguments.coverage)

    errors = []
    tools = ["verilator"] + (["verilator_coverage"] if arguments.coverage else [])
    missing = [tool for tool in tools if shutil.which(tool) is None]
    if missing:
        for tool in missing:
            print(f"FAIL   {tool} is not installed")
        return 1
    if arguments.acceptance:
        tests, _ = acceptance(arguments.acceptance, arguments.parts, arguments.jobs,
                              arguments.timeout, errors)
        failed = [test for test in tests if not test.passed]
        for error in errors:
            print(f"FAIL   {error}")
        print(f"{len(tests) - len(failed)} passed, {len(failed) + len(errors)} failed")
        return 1 if failed or errors else 0
    tests = discover(errors)
    names = {test.name for test in tests}
    if arguments.only:
        errors += [f"no test named {name}" for name in arguments.only if name not in names]
        tests = [test for test in tests if test.name in arguments.only]
    known = read_known_issues(errors)
    for name in sorted(set(known) - names):
        errors.append(f"known issue {name} names no test")

    # Data left by an earlier run must not stand in for a test that does not
    # build or writes none
    if coverage:
        for test in tests:
            (test.build_dir / f"{test.name}.dat").unlink(missing_ok=True)

    # BUILD AND RUN
    # The tests of a bench start as soon as it is built. The top-level bench
    # takes longest to build and to run, so it is built first with at least
    # half of the compile jobs.
    keys = sorted({(test.directory, test.top) for test in tests},
                  key=lambda key: (key[0].name != "top", key))
    runs = []
    lock = threading.Lock()

    def build_then_run(key, threads):
        members = [test for test in tests if (test.directory, test.top) == key]
        if build(key, threads):
            with lock:
                runs.extend(pool.submit(run, test, arguments.timeout) for test in members)
            return
        log = members[0].build_dir / "build.log"
        first = next((line for line in log.read_text(errors="replace").splitlines()
                      if line.startswith(("%Error", "%Warning"))), "")
        for test in members:
            test.reason = f"build failed ({log.relative_to(ROOT)}) {first}".strip()

    share = max(1, arguments.jobs // len(keys)) if keys else 1
    top_share = arguments.jobs if len(keys) == 1 else max(share, arguments.jobs // 2)
    with ThreadPoolExecutor(arguments.jobs) as pool:
        builds = [pool.submit(build_then_run, key, top_share if key[0].name == "top" else share)
                  for key in keys]
        for future in builds:
            future.result()
        with lock:
            pending = list(runs)
        for future in pending:
            future.result()

    # SUMMARY
    passed = failed = known_failed = 0
    for test in tests:
        if test.passed and test.name in known:
            failed += 1
            print(f"FAIL   {test.name}: passes but is listed as a known issue")
        elif test.passed:
            passed += 1
            print(f"PASS   {test.name}")
        elif test.name in known:
            known_failed += 1
            print(f"KNOWN  {test.name}: {test.reason} (known issue: {known[test.name]})")
        else:
            failed += 1
            print(f"FAIL   {test.name}: {test.reason}")
    if coverage:
        coverage_report(tests, errors)
    for error in errors:
        failed += 1
        print(f"FAIL   {error}")
    if known_failed:
        print(f"{known_failed} known issue{'s' if known_failed > 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
