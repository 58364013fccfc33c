#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COUNT = 30
MAX_WAIVERS = 2
SEED = "hualalai-nvme mutants"
COLUMNS = ["id", "file", "line", "old", "new", "above", "below", "unit", "kind", "tests",
           "waiver"]
NOTE = ("# Deliberate test bugs: each row is applied to a copy under build/mutants "
        "by scripts/mutants.py, never to the product.")
EXCLUDED = {"rtl/hnv_pkg.sv", "rtl/hnv_top.sv"}

CONTROL_WORDS = set("state next valid ready busy pending grant credit count cnt left remaining "
                    "head tail ptr pointer timer done free halt flush active running stop "
                    "stopped take fire accept empty full idle".split())
DECLARATION = re.compile(r"(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|"
                         r"typedef|automatic|\w+_t)\b")
CONDITION = re.compile(r"(end\s+)?(else\s+)?if\s*\(")
CASE = re.compile(r"(unique\s+|priority\s+)?case[zx]?\s*\(")
ASSIGNMENT = re.compile(r"(?<![=!<>])(<=|=)(?!=)")


# OPERATORS
# The first operator that matches inside the line's logic is used.
def bump(match):
    width, base, digits = match.group("width", "base", "digits")
    if base is None:
        return str(int(match.group("bare")) + 1)
    radix = 16 if base in "hH" else 10
    value = int(digits.replace("_", ""), radix)
    value = value + 1 if value + 1 < 2 ** int(width) else value - 1
    return f"{width}'{base}{value:x}" if radix == 16 else f"{width}'{base}{value}"


OPERATORS = [
    ("==", r"==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("+ 1", r"\+ (\d*'[bdh])?1(?![\w'])", lambda m: "- " + (m.group(1) or "") + "1"),
    ("- 1", r"(?<=\s)- (\d*'[bdh])?1(?![\w'])", lambda m: "+ " + (m.group(1) or "") + "1"),
    ("<", r"(?<![<])<(?![<=])", "<="),
    ("<=", r"(?<![<])<=", "<"),
    (">", r"(?<![>\-=|])>(?![>=])", ">="),
    (">=", r"(?<![>])>=", ">"),
    ("!", r"!(?!=)", ""),
    ("~", r"~(?![&|^])", ""),
    ("1'b1", r"1'b1", "1'b0"),
    ("1'b0", r"1'b0", "1'b1"),
    ("condition", None, "1'b0"),
    ("&", r"(?<![&~])&(?![&=])", "|"),
    ("|", r"(?<![|~])\|(?![|=\->])", "&"),
    ("+", r"(?<![+])\+(?![+:=])", "-"),
    ("-", r"(?<![-\w])-(?![-:=>])|(?<=\s)-(?=\s)", "+"),
    ("<<", r"<<(?!<)", ">>"),
    (">>", r">>(?!>)", "<<"),
    ("constant", r"(?<![\w'$.])(?:(?P<width>\d+)'(?P<base>[dDhH])(?P<digits>[0-9a-fA-F_]+)"
                 r"|(?P<bare>\d+))(?![\w'.{])", bump),
]


def depth_at(text, position, pairs="[]"):
    return text.count(pairs[0], 0, position) - text.count(pairs[1], 0, position)


def in_width(code, position):
    # True inside brackets or inside the width of a cast such as (W + 1)'(x),
    # where a change would alter a width rather than a value.
    if depth_at(code, position) > 0:
        return True
    level = 0
    for index in range(position, len(code)):
        level += {"(": 1, ")": -1}.get(code[index], 0)
        if level < 0:
            return code[index + 1:index + 2] == "'"
    return False


def condition_span(code, start, end):
    # A ternary select runs up to the first '?' at the level of the right side.
    level = depth_at(code, start, "()")
    for position in range(start, end):
        if code[position] == "?" and depth_at(code, position, "()") == level:
            return start, position
    return None


def mutate(code, start, end, role):
    region = code[start:end]
    for name, pattern, replacement in OPERATORS:
        if name == "condition":
            span = (start, end) if role == "if" else condition_span(code, start, end)
            if role == "case" or span is None:
                continue
            inner = code[span[0]:span[1]].strip()
            if inner in ("", "1'b0", "(1'b0)") or inner.count("(") != inner.count(")"):
                continue
            lead = span[0] + code[span[0]:span[1]].index(inner)
            new = "(1'b0)" if role == "if" else "1'b0"
            return name, code[:lead] + new + code[lead + len(inner):]
        for match in re.finditer(pattern, region):
            position = start + match.start()
            if in_width(code, position) and name in ("constant", "+ 1", "- 1", "+", "-"):
                continue
            text = replacement(match) if callable(replacement) else replacement
            return name, code[:position] + text + code[start + match.end():]
    return None


# CANDIDATE LINES
def closing(code, start, balance):
    """Returns where the open parenthesis closes on this line, and the balance left."""
    for position in range(start, len(code)):
        balance += {"(": 1, ")": -1}.get(code[position], 0)
        if balance == 0:
            return position, 0
    return len(code), balance


def logic_lines(path):
    """Yields (line number, code, region start, region end, role, kind) for every
    line of logic. The region is the part that may be mutated, the role is if,
    case or rhs."""
    stack = []
    in_comment = False
    typedef = 0
    statement = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code = raw
        if in_comment:
            if "*/" not in code:
                continue
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), code)
        if "/*" in code:
            code, in_comment = code[:code.index("/*")], True
        code = code.split("//", 1)[0].rstrip()
        word = code.strip()
        indent = len(code) - len(word)

        # Assertions, types and blank lines
        if word.startswith("`"):
            directive = word.split()
            if directive[0] in ("`ifdef", "`ifndef"):
                stack.append(directive[0] == "`ifndef" and directive[1:2] == ["SYNTHESIS"])
            elif directive[0] == "`else" and stack:
                stack[-1] = not stack[-1]
            elif directive[0] == "`endif" and stack:
                stack.pop()
            continue
        if typedef or word.startswith("typedef"):
            typedef += word.count("{") - word.count("}")
            continue
        if any(stack) or not word or "\t" in raw:
            statement = None
            continue

        # Continued statements
        if statement is not None:
            kind, role, balance = statement
            end = len(code)
            if balance:
                end, balance = closing(code, indent, balance)
                statement = (kind, role, balance) if balance else None
            elif word.endswith(";"):
                statement = None
            yield number, code, indent, end, role, kind
            continue

        # New statements
        # An inverted reset test turns the flop into a different template
        # rather than a logic fault, so reset conditions are skipped.
        if re.search(r"if \(!rst_ni\)", word):
            continue
        condition = CONDITION.match(word)
        if condition or CASE.match(word):
            opening = indent + word.index("(")
            end, balance = closing(code, opening, 0)
            statement = ("control", "if" if condition else "case", balance) if balance else None
            yield number, code, opening, end + 1, "if" if condition else "case", "control"
            continue
        if word.startswith("return "):
            statement = None if word.endswith(";") else ("data", "rhs", 0)
            yield number, code, indent + len("return "), len(code), "rhs", "data"
            continue
        if word.startswith(("for ", "for(", ".", "assert", "cover", "$")):
            continue
        operator = next((m for m in ASSIGNMENT.finditer(code)
                         if depth_at(code, m.start(), "()") == 0 and depth_at(code, m.start()) == 0),
                        None)
        if operator is None:
            continue
        target = re.sub(r"^assign\s+", "", code[:operator.start()].strip())
        label = re.match(r"[^\[]*?:\s*", target)
        if label:
            target = target[label.end():]
        if DECLARATION.match(target) or target.startswith("unused") or " " in target.split("[")[0]:
            continue
        name = target.split("[")[0]
        counter = re.search(rf"(?<![\w.]){re.escape(name)}\S* [+-] ", code[operator.end():])
        control = CONTROL_WORDS.intersection(re.split(r"[_.]", name)) or counter
        kind = "control" if control else "data"
        statement = None if word.endswith(";") else (kind, "rhs", 0)
        yield number, code, operator.end(), len(code), "rhs", kind


# UNITS
def read_list(path):
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            yield line


def unit_map():
    """Maps every unit RTL file to the unit test directories that compile it."""
    owners = {}
    for directory in sorted((ROOT / "dv" / "unit").iterdir()):
        files = directory / "files.f"
        if not files.is_file() or not (directory / "tests.txt").is_file():
            continue
        for entry in read_list(files):
            if re.fullmatch(r"rtl/hnv_\w+\.sv", entry) and entry not in EXCLUDED:
                owners.setdefault(entry, []).append(directory.name)
    return owners


def test_names(directory):
    path = ROOT / "dv" / directory / "tests.txt"
    if not path.is_file():
        return []
    return [line.split()[1] for line in read_list(path) if len(line.split()) > 1]


# TABLE
def read_table():
    rows, header = [], []
    if TABLE.is_file():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#"):
                header.append(line)
            elif line and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows, header


def joined_units(header):
    for line in header:
        if line.startswith("# joined:"):
            return set(line.split(":", 1)[1].split())
    return None


def write_table(rows, header):
    lines = header + ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


# LOCATING A ROW
# Lines compare with their runs of white space folded, so that a realigned
# line still matches.
def flat(text):
    return " ".join(text.split())


def neighbours(lines, index):
    """Returns the nearest non-blank lines above and below lines[index]."""
    above = next((flat(line) for line in reversed(lines[:index]) if line.strip()), "")
    below = next((flat(line) for line in lines[index + 1:] if line.strip()), "")
    return above, below


def locate(row, root):
    """Returns (line number, "") for the row's line in the copy under root, or
    (None, reason). Edits move lines, so the row is found by its text and the
    neighbours it had when it was drawn, not by its line number. A text that
    occurs on several lines is taken where the most neighbours still match,
    and a tie or no match at all fails the row rather than guessing."""
    lines = (root / row["file"]).read_text().split("\n")
    old = flat(row["old"])
    places = [index for index, line in enumerate(lines) if flat(line) == old]
    if not places:
        for path in sorted((root / "rtl").rglob("*.sv")):
            if any(flat(line) == old for line in path.read_text().splitlines()):
                return None, f"failed: text now in {path.relative_to(root)}"
        return None, "line gone"
    drawn = (row["above"], row["below"])
    fit = {index: sum(now == then for now, then in zip(neighbours(lines, index), drawn))
           for index in places}
    best = max(fit.values())
    chosen = [index for index in places if fit[index] == best]
    if best == 0 or len(chosen) > 1:
        where = ", ".join(str(index + 1) for index in chosen)
        match = "none" if best == 0 else "several"
        return None, f"failed: text on line {where}, neighbours fit {match}"
    return chosen[0] + 1, ""


# DRAW
def random_source(name):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{name}"
    stream = b"".join(hashlib.sha256(f"{SEED} {name} {block}".encode()).digest()
                      for block in range(8192))
    path.write_bytes(stream)
    return path


def shuffled(items, name):
    result = subprocess.run(["shuf", f"--random-source={random_source(name)}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def draw_row(unit, kind, owners, rows, used, retired):
    lines = {}
    for file in sorted(f for f, units in owners.items() if units[0] == unit):
        for number, code, start, end, role, line_kind in logic_lines(ROOT / file):
            if line_kind == kind:
                lines[f"{file}:{number}"] = (code, start, end, role)
    for key in shuffled(list(lines), f"{unit}-{kind}"):
        file, number = key.split(":")
        code, start, end, role = lines[key]
        result = mutate(code, start, end, role)
        if result is None or (file, code.strip()) in used:
            continue
        units = {names[0] for names in owners.values()}
        tests = [name for u in owners[file] if u in units for name in test_names(f"unit/{u}")]
        next_id = 1 + max([int(row["id"][1:]) for row in rows + retired] + [0])
        above, below = neighbours((ROOT / file).read_text().split("\n"), int(number) - 1)
        rows.append({"id": f"m{next_id:02d}", "file": file, "line": number,
                     "old": code.strip(), "new": result[1].strip(), "above": above,
                     "below": below, "unit": unit, "kind": kind,
                     "tests": ",".join(tests + test_names("top")[:1]), "waiver": "-"})
        used.add((file, code.strip()))
        return len(lines)
    return 0


def draw():
    rows, header = read_table()
    if not header:
        header = [NOTE, "# joined:"]
    removed = [dict(zip(COLUMNS, line.split("\t")[1:])) for line in header
               if line.startswith("# removed\t")]
    used = {(row["file"], row["old"]) for row in rows + removed}
    owners = unit_map()
    units = sorted({names[0] for names in owners.values()})

    # One control and one data row for every unit. A unit that has no line
    # of a kind that takes a fault gives its row to the unit with the most
    # lines of that kind.
    size = {}
    for kind in ("control", "data"):
        for unit in units:
            if any(row["unit"] == unit and row["kind"] == kind for row in rows):
                continue
            size[unit, kind] = draw_row(unit, kind, owners, rows, used, removed)
            if not size[unit, kind]:
                print(f"draw: no {kind} line of {unit} takes a fault", file=sys.stderr)
    for kind in ("control", "data"):
        spare = sorted(units, key=lambda unit: -size.get((unit, kind), 0))
        while sum(row["kind"] == kind for row in rows) < COUNT // 2 and spare:
            if not draw_row(spare.pop(0), kind, owners, rows, used, removed):
                break

    for row in rows:
        row["line"] = str(row["line"])
    write_table(rows, header)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


# RUN
def run_tests(root, tests, jobs, timeout):
    command = [sys.executable, str(ROOT / "scripts" / "run_tests.py"), "--root", str(root),
               "--jobs", str(jobs), "--timeout", str(timeout), "--only"] + tests
    result = subprocess.run(command, capture_output=True, text=True)
    (root / "run.log").open("a").write(result.stdout + result.stderr)
    outcome = {}
    for line in result.stdout.splitlines():
        match = re.match(r"(PASS|FAIL|KNOWN)\s+(\S+?):?(?:\s+(.*))?$", line)
        if match and match.group(2) in tests:
            outcome[match.group(2)] = (match.group(1), match.group(3) or "")
    return outcome


def make_copy(name):
    # The copy holds every folder that a file list names, and the register
    # header that a testbench includes.
    folders = {"rtl", "dv", "include"}
    for files in (ROOT / "dv").rglob("files.f"):
        for entry in read_list(files):
            folders.add(Path(re.sub(r"^(-f\s+|\+incdir\+)", "", entry)).parts[0])
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    for folder in sorted(folders):
        if (ROOT / folder).is_dir():
            shutil.copytree(ROOT / folder, copy / folder)
    return copy


def apply_row(row, root, target):
    """Writes the file of the row under root, with the fault applied, to target."""
    number, reason = locate(row, root)
    if number is not None:
        lines = (root / row["file"]).read_text().split("\n")
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"]
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text("\n".join(lines))
    return number, reason


def run_row(row, jobs, timeout):
    copy = make_copy(row["id"])
    number, reason = apply_row(row, copy, copy / row["file"])
    if number is None:
        return reason.split(": ", 1)[0], reason.partition(": ")[2]

    # The unit tests run first, and the top-level test only if they all pass.
    # A test listed as a known issue fails anyway, so it kills nothing.
    tests = row["tests"].split(",")
    top = set(test_names("top"))
    groups = [[t for t in tests if t not in top], [t for t in tests if t in top]]
    for group in filter(None, groups):
        outcome = run_tests(copy, group, jobs, timeout)
        failed = {n: r for n, (s, r) in outcome.items() if s == "FAIL"}
        missing = [n for n in group if n not in outcome]
        if missing:
            return "no build", f"{missing[0]} did not report"
        real = {n: r for n, r in failed.items()
                if not r.startswith(("build failed", "timed out"))}
        if real:
            name = sorted(real)[0]
            return "killed", f"{name}: {real[name]}"[:90]
        if any(r.startswith("build failed") for r in failed.values()):
            return "no build", next(r for r in failed.values() if r.startswith("build failed"))[:90]
        if failed:
            return "timeout", next(iter(failed.values()))[:90]
    return "survived", ""


def run(ids, jobs, per_row, timeout):
    rows, header = read_table()
    if not rows:
        print(f"run: {TABLE.relative_to(ROOT)} has no rows", file=sys.stderr)
        return 1
    unknown = set(ids) - {row["id"] for row in rows}
    if unknown:
        print(f"run: no row {' '.join(sorted(unknown))}", file=sys.stderr)
        return 1
    selected = [row for row in rows if not ids or row["id"] in ids]
    joined = joined_units(header)
    if joined is None:
        print(f"run: {TABLE.relative_to(ROOT)} has no '# joined:' line", file=sys.stderr)
        return 1
    waived = [row for row in rows if row["waiver"] not in ("", "-")]

    # TABLE CHECKS
    problems = [f"'# joined:' names {unit}, which has no row"
                for unit in sorted(joined - {row["unit"] for row in rows})]
    if not ids:
        kinds = {kind: sum(row["kind"] == kind for row in rows) for kind in ("control", "data")}
        if len(rows) < COUNT or min(kinds.values()) < COUNT // 2:
            problems.append(f"{len(rows)} rows, {kinds['control']} control and {kinds['data']} "
                            f"data, fewer than {COUNT} with half of each kind")

    # A kill means nothing if the test fails without the fault, so the
    # unchanged design runs every test first.
    tests = sorted({test for row in selected for test in row["tests"].split(",")})
    baseline = run_tests(make_copy("base"), tests, jobs, timeout)
    broken = {test for test in tests if baseline.get(test, ("FAIL",))[0] != "PASS"}
    for test in sorted(broken):
        print(f"run: {test} does not pass without a fault: {baseline.get(test, ('', 'no result'))[1]}")
    runnable = [row for row in selected if not broken.intersection(row["tests"].split(","))]

    # A unit joins CI in the landing where its tests first pass
    for unit in sorted({row["unit"] for row in selected} - joined):
        if all(row in runnable for row in selected if row["unit"] == unit):
            problems.append(f"the tests of {unit} pass, but {unit} is not on the '# joined:' line")

    workers = max(1, jobs // per_row)
    with ThreadPoolExecutor(workers) as pool:
        outcome = dict(zip((row["id"] for row in runnable),
                           pool.map(lambda row: run_row(row, per_row, timeout), runnable)))
    results = [outcome.get(row["id"], ("no baseline", "")) for row in selected]

    # SUMMARY
    # Anything but a kill or a waived survivor fails a unit that has joined CI.
    failed = 0
    print(f"{'id':4} {'unit':13} {'kind':8} {'line':26} {'result':24} detail")
    for row, (status, detail) in zip(selected, results):
        if status == "survived" and row in waived:
            status = "survived (waived)"
        elif status != "killed" and row["unit"] in joined:
            failed += 1
        elif status != "killed":
            status += " (not in CI)"
        number, _ = locate(row, ROOT)
        where = f"{Path(row['file']).name}:{number or row['line']}"
        print(f"{row['id']:4} {row['unit']:13} {row['kind']:8} {where:26} {status:24} {detail}")
    counts = {s: sum(1 for r in results if r[0] == s)
              for s in ("killed", "survived", "timeout", "no build", "line gone", "failed",
                        "no baseline")}
    print(", ".join(f"{count} {status}" for status, count in counts.items()))
    if failed:
        print(f"run: {failed} row{'s' if failed > 1 else ''} of units in CI not killed")
    if len(waived) > MAX_WAIVERS:
        print(f"run: {len(waived)} rows are waived, at most {MAX_WAIVERS} may be")
        failed += 1
    for problem in problems:
        print(f"run: {problem}")
    return 1 if failed or problems else 0


# PROOF
# A survivor that no test can reach is shown equivalent by the tasks of
# formal/mutants/<file>.sby, which read the faulty copy written here under the
# module name with _mutant appended.
def prove(row_id, timeout):
    rows, _ = read_table()
    row = next((row for row in rows if row["id"] == row_id), None)
    if row is None:
        print(f"prove: no row {row_id}", file=sys.stderr)
        return 1
    module = Path(row["file"]).stem
    config = ROOT / "formal" / "mutants" / f"{module.removeprefix('hnv_')}.sby"
    if not config.is_file():
        print(f"prove: {config.relative_to(ROOT)} is missing", file=sys.stderr)
        return 1
    copy = WORK / "prove" / f"{module}_mutant.sv"
    number, reason = apply_row(row, ROOT, copy)
    if number is None:
        print(f"prove: {row_id} {reason}", file=sys.stderr)
        return 1
    copy.write_text(re.sub(rf"^module {module}$", f"module {module}_mutant", copy.read_text(),
                           count=1, flags=re.M))

    # Anything but PASS fails, an undecided proof included.
    tasks = re.search(r"^\[tasks\]\n((?:\w+\n)+)", config.read_text(), re.M).group(1).split()
    failed = 0
    for task in tasks:
        workdir = WORK / "prove" / f"{row_id}_{task}"
        # A proof past the time-out is stopped with its solvers.
        proof = subprocess.Popen(["sby", "-f", "-d", str(workdir), config.name, task],
                                 cwd=config.parent, stdout=subprocess.DEVNULL,
                                 stderr=subprocess.DEVNULL, start_new_session=True)
        try:
            proof.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proof.pid, signal.SIGKILL)
            proof.wait()
        log = (workdir / "logfile.txt").read_text() if (workdir / "logfile.txt").is_file() else ""

        # A task whose read lost every assertion passes with nothing proved
        model = workdir / "model" / "design_prep.il"
        asserts = model.read_text().count("cell $assert ") if model.is_file() else 0
        passed = "DONE (PASS, rc=0)" in log and asserts > 0
        failed += not passed
        print(f"{'PASS' if passed else 'FAIL'}   {row_id} {task}, {asserts} "
              f"assertion{'' if asserts == 1 else 's'} (see {workdir.relative_to(ROOT)})")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("draw")
    runner = commands.add_parser("run")
    runner.add_argument("ids", nargs="*")
    runner.add_argument("--jobs", type=int, default=8)
    runner.add_argument("--per-row", type=int, default=2)
    runner.add_argument("--timeout", type=int, default=300)
    prover = commands.add_parser("prove")
    prover.add_argument("id")
    prover.add_argument("--timeout", type=int, default=3600)
    arguments = parser.parse_args()
    if arguments.command == "draw":
        return draw()
    if arguments.command == "prove":
        return prove(arguments.id, arguments.timeout)
    return run(arguments.ids, arguments.jobs, arguments.per_row, arguments.timeout)


if __name__ == "__main__":
    sys.exit(main())
