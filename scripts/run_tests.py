#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
WAIVERS = "rtl/lint_waivers.vlt"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
FAILURE = re.compile(r"%Error|%Fatal|FAIL|Assertion failed")
VERILATOR = ["verilator", "--binary", "--timing", "--assert",
             "--x-initial", "unique", "--x-assign", "unique", WAIVERS]


def set_root(root):
    global ROOT, BUILD, KNOWN_ISSUES
    ROOT = root.resolve()
    BUILD = ROOT / "build" / "test"
    KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"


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
        for line in read_lines(directory / "tests.txt"):
            words = line.split()
            if len(words) < 2:
                errors.append(f"{relative}/tests.txt: needs a top and a name: {line}")
                continue
            tests.append(Test(directory, words[0], words[1], words[2:]))
    names = [test.name for test in tests]
    for name in sorted({n for n in names if names.count(n) > 1}):
        errors.append(f"test name {name} is used twice")
    return tests


def read_known_issues():
    known = {}
    if KNOWN_ISSUES.is_file():
        for line in read_lines(KNOWN_ISSUES):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def build(key, jobs):
    directory, top = key
    build_dir = BUILD / directory.relative_to(ROOT / "dv") / top
    build_dir.mkdir(parents=True, exist_ok=True)
    command = VERILATOR + ["-f", str((directory / "files.f").relative_to(ROOT)),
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
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        test.reason = f"timed out after {timeout} s"
        return
    text = log_path.read_text(errors="replace").splitlines()
    failures = [line for line in text if FAILURE.search(line)]
    if code != 0:
        test.reason = f"exit code {code}" + (f", {failures[0].strip()}" if failures else "")
    elif failures:
        test.reason = failures[0].strip()
    elif not any("TEST PASSED" in line for line in text):
        test.reason = "no TEST PASSED line"
    else:
        test.passed = True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--root", type=Path, default=ROOT)
    arguments = parser.parse_args()
    set_root(arguments.root)

    errors = []
    tests = discover(errors)
    if arguments.only:
        names = {test.name for test in tests}
        errors = [f"no test named {name}" for name in arguments.only if name not in names]
        tests = [test for test in tests if test.name in arguments.only]
    known = read_known_issues()

    # BUILD
    keys = sorted({(test.directory, test.top) for test in tests})
    workers = max(1, min(len(keys), arguments.jobs))
    with ThreadPoolExecutor(workers) as pool:
        built = dict(zip(keys, pool.map(
            lambda key: build(key, max(1, arguments.jobs // workers)), keys)))

    # RUN
    runnable = []
    for test in tests:
        if built[(test.directory, test.top)]:
            runnable.append(test)
        else:
            log = test.build_dir / "build.log"
            first = next((line for line in log.read_text(errors="replace").splitlines()
                          if line.startswith(("%Error", "%Warning"))), "")
            test.reason = f"build failed ({log.relative_to(ROOT)}) {first}".strip()
    with ThreadPoolExecutor(arguments.jobs) as pool:
        list(pool.map(lambda test: run(test, arguments.timeout), runnable))

    # SUMMARY
    passed = failed = known_failed = 0
    for test in tests:
        if test.passed and test.name in known:
            passed += 1
            print(f"PASS   {test.name} (listed as a known issue, now passes)")
        elif test.passed:
            passed += 1
            print(f"PASS   {test.name}")
        elif test.name in known:
            known_failed += 1
            print(f"KNOWN  {test.name}: {test.reason} (known issue: {known[test.name]})")
        else:
            failed += 1
            print(f"FAIL   {test.name}: {test.reason}")
    for error in errors:
        failed += 1
        print(f"FAIL   {error}")
    if not arguments.only:
        for name in sorted(set(known) - {test.name for test in tests}):
            print(f"NOTE   known issue {name} names no test")
    if known_failed:
        print(f"{known_failed} known issue{'s' if known_failed > 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
