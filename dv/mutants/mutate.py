#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw rows into the table, or run them.

draw: picks lines of a unit's RTL with shuf (fixed random source), picks the fault from the fixed
operator list, and appends rows to mutants.tsv. With --since it draws only from lines that changed
after that commit, so a new feature gets rows in its own logic. Rows are never rewritten; a row leaves the table
only by hand, when it does not build or its line is gone.
run: applies each row to a copy of the tree and runs the row's test there. A failing test (the
testbench's checks or its cycle watchdog) kills the mutant; a build error or a wall-clock time-out
does not. A survivor whose waiver column starts with "eqy:" is proved equivalent to the original
on every run, first by yosys elaborating both to the same netlist and otherwise by eqy; at most two
other survivors may be waived, each with its reason.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "test", "old", "new", "waiver"]

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("add-to-sub", r"(?<=\w|\)|\]) \+ (?=\w|\()", " - "),
    ("sub-to-add", r"(?<=\w|\)|\]) - (?=\w|\()", " + "),
    ("lt-to-le", r"(?<=\w|\)|\]) < (?=\w|\()", " <= "),
    ("gt-to-ge", r"(?<=\w|\)|\]) > (?=\w|\()", " >= "),
    ("ge-to-gt", r"(?<=\w|\)|\]) >= (?=\w|\()", " > "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|_en\b|enable|done|busy|lock|last|drop|grant|credit|full|empty|count"
)
SKIP = re.compile(r"^\s*(//|input|output|inout|logic|localparam|parameter|typedef|import|module|endmodule|`)")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                fields += [""] * (len(COLUMNS) - len(fields))
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_rows(rows):
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write("# deliberate test bugs: each row is a one-line fault applied to a copy, never to the product\n")
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def random_source(seed):
    path = os.path.join(ROOT, "build", "mutants", f"random-{seed}")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        handle.write((seed * 8192).encode()[: 1 << 20])
    return path


def shuf(items, seed):
    result = subprocess.run(
        ["shuf", f"--random-source={random_source(seed)}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def unit_files(unit):
    listing = os.path.join(ROOT, "rtl", f"unit_{unit}.f")
    files = []
    with open(listing) as handle:
        for entry in handle:
            entry = entry.strip()
            if entry.endswith(".sv") and "checker" not in entry and "pkg" not in entry and "bind" not in entry:
                path = os.path.basename(entry)
                if path.startswith(f"pmap_{unit}"):
                    files.append(os.path.join("rtl", path))
    return files


def changed_lines(path, since):
    """Line numbers of the file that differ from its text at commit `since`."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(first, first + count))
    return lines


def candidates(unit, since=None):
    found = []
    for path in unit_files(unit):
        changed = changed_lines(path, since) if since else None
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0]
                if SKIP.match(code) or not code.strip():
                    continue
                if changed is not None and number not in changed:
                    continue
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    found.append((kind, path, number, text.rstrip("\n")))
    return found


def mutate_line(text, seed):
    code = text.split("//")[0]
    usable = [op for op in OPERATORS if re.search(op[1], code)]
    name = shuf([op[0] for op in usable], seed)[0]
    _, pattern, replacement = next(op for op in OPERATORS if op[0] == name)
    return re.sub(pattern, replacement, code, count=1) + text[len(code):]


def draw(unit, test, count, seed, since=None):
    rows = read_table()
    existing = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    pool = candidates(unit, since)
    added = []
    for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
        keyed = {f"{path}:{number}": (path, number, text) for k, path, number, text in pool if k == kind}
        for key in shuf(sorted(keyed), f"{seed}-{unit}-{kind}"):
            if share == 0:
                break
            path, number, text = keyed[key]
            if (path, str(number)) in existing:
                continue
            new = mutate_line(text, f"{seed}-{key}")
            if new == text:
                continue
            added.append(dict(id=str(next_id), unit=unit, **{"class": kind}, file=path, line=str(number),
                              test=test, old=text.strip(), new=new.strip(), waiver=""))
            existing.add((path, str(number)))
            next_id += 1
            share -= 1
    write_rows(added)
    for row in added:
        print(f"drew {row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']}")


def apply_row(lines, row):
    """Returns the file's lines with the row's fault applied, or None when its line is gone."""
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return None
    original = lines[number - 1]
    indent = original[: len(original) - len(original.lstrip())]
    return lines[: number - 1] + [indent + row["new"] + "\n"] + lines[number:]


def first_run(row):
    """The make variables that list the test's seeds, runs and builds, each set to its first alone."""
    unit = row["test"].removeprefix("test-")
    listing = os.path.join(ROOT, "dv", "unit", unit, "test.mk")
    if not os.path.exists(listing):
        return []
    with open(listing) as handle:
        matches = re.findall(rf"^({unit.upper()}_(?:SEEDS|RUNS|CONFIGS)) := *(\S+)", handle.read(), re.M)
    return [f"{name}={first}" for name, first in matches]


def run_one(row, timeout, make_args):
    work = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "Makefile", "syn", "sw"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(source):
            shutil.copy(source, work)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = apply_row(handle.readlines(), row)
    if lines is None:
        return row, "line-gone"
    with open(target, "w") as handle:
        handle.writelines(lines)
    # every copy shares the compiler cache of the tree, so unchanged objects are not compiled again
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(ROOT, "build", "ccache"),
                           CCACHE_BASEDIR=ROOT, CCACHE_NOHASHDIR="1",
                           CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    # A test fails when any of its runs fails, so a fault that the first run of the first build
    # catches is killed without the others. A fault that survives it runs the whole test.
    first = first_run(row)
    stages = [first, []] if first else [[]]
    deadline = time.monotonic() + timeout
    log = ""
    for stage in stages:
        try:
            result = subprocess.run(["make", "-C", work, "--no-print-directory", *make_args, *stage, row["test"]],
                                    capture_output=True, text=True, env=environment,
                                    timeout=max(1, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            return row, "timeout"
        log += result.stdout + result.stderr
        if result.returncode != 0:
            break
    # the copy's build takes hundreds of megabytes, so only its log is kept
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(log)
    if result.returncode == 0:
        return row, "survived"
    if re.search(r"^%Error", log, re.M) and not re.search(r"^(PASS|FAIL)\b", log, re.M):
        return row, "no-build"
    # a compiler or machine failure is never a kill
    if re.search(r"No space left on device|internal compiler error|Killed signal terminated|"
                 r"fatal error:|Cannot allocate memory", log):
        return row, "no-build"
    return row, "killed"


def same_netlist(work, top, packages, source, gate):
    """True when yosys elaborates gold and gate to the same netlist, which proves them equivalent."""
    netlists = []
    for side, path in (("gold", source), ("gate", gate)):
        netlist = os.path.join(work, f"{side}.il")
        script = (f"read_slang {' '.join(packages)} {path} --top {top}; prep -top {top}; "
                  f"setattr -unset src; setattr -mod -unset src; write_rtlil {netlist}")
        result = subprocess.run(["yosys", "-q", "-l", os.path.join(work, f"{side}.log"), "-p", script],
                                capture_output=True, text=True, cwd=work, env=dict(os.environ, TMPDIR="/tmp"))
        if result.returncode != 0 or not os.path.exists(netlist):
            return False
        with open(netlist) as handle:
            # the first line names the yosys build, not the design
            netlists.append([line for line in handle if not line.startswith("autoidx")][1:])
    return netlists[0] == netlists[1]


def prove_equivalent(row):
    """Proves a surviving row equivalent: gold is the file, gate its mutated copy."""
    work = os.path.join(ROOT, "build", "mutants", f"eqy{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    source = os.path.join(ROOT, row["file"])
    with open(source) as handle:
        original = handle.readlines()
    lines = apply_row(original, row)
    if lines is None:
        return False
    top = re.search(r"^module\s+(\w+)", "".join(original), re.M).group(1)
    gate = os.path.join(work, os.path.basename(source))
    with open(gate, "w") as handle:
        handle.writelines(lines)
    packages = []
    with open(os.path.join(ROOT, "rtl", f"unit_{row['unit']}.f")) as handle:
        for entry in handle:
            entry = entry.strip()
            if entry.endswith("pkg.sv"):
                packages.append(os.path.join(ROOT, entry))
    if same_netlist(work, top, packages, source, gate):
        return True
    config = os.path.join(work, "equiv.eqy")
    with open(config, "w") as handle:
        for side, path in (("gold", source), ("gate", gate)):
            handle.write(f"[{side}]\nread_slang {' '.join(packages)} {path} --top {top}\nprep -top {top}\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 1\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", config, "-d", os.path.join(work, "run")],
                            capture_output=True, text=True, cwd=work, env=dict(os.environ, TMPDIR="/tmp"))
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def run(jobs, timeout, make_args, ids):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    if not rows:
        print("mutants: the table is empty")
        return 1
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, timeout, make_args), rows):
            # a survivor marked for eqy counts only when the proof passes now
            if outcome == "survived" and row["waiver"].startswith("eqy:"):
                outcome = "equivalent" if prove_equivalent(row) else "survived"
            outcomes[row["id"]] = outcome
            note = ""
            if row["waiver"] and outcome in ("survived", "equivalent"):
                note = " (" + row["waiver"] + ")"
            print(f"mutant {row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} {outcome}{note}")
    killed = sum(1 for o in outcomes.values() if o == "killed")
    equivalent = sum(1 for o in outcomes.values() if o == "equivalent")
    waived = sum(1 for row in rows
                 if row["waiver"] and not row["waiver"].startswith("eqy:") and outcomes[row["id"]] == "survived")
    failed = len(rows) - killed - equivalent - waived
    print(f"mutants: {killed} killed, {equivalent} proved equivalent by eqy, {waived} waived, {failed} not killed")
    return 0 if failed == 0 and waived <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", default="pirongia")
    draw_parser.add_argument("--since", help="draw only from lines changed after this commit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--make-args", default="", help="variables for the make of each copy")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.test, args.count, args.seed, args.since)
        return 0
    return run(args.jobs, args.timeout, shlex.split(args.make_args), args.ids)


if __name__ == "__main__":
    sys.exit(main())
