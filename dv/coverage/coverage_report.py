#!/usr/bin/env python3
import argparse
import csv
import pathlib
import re
import subprocess
import sys

# unit of a module by the longest prefix of its name after pmap_
UNITS = {
    "ingress": "ingress",
    "parser": "parser",
    "tcam": "tcam",
    "classifier": "classifier",
    "lookup": "lookup",
    "ctx": "ctx_engine",
    "lsb": "ctx_engine",
    "compress": "compress",
    "decompress": "decompress",
    "crc": "crc",
    "deparser": "deparser",
    "realigner": "realigner",
    "egress": "egress",
    "feedback": "feedback",
    "timebase": "timebase",
    "ctrl": "ctrl",
    "ram_1r1w": "ram_1r1w",
    "reset_sync": "reset_sync",
    "pipe_delay": "pipe_delay",
    "pkg": "top",
    "top": "top",
}
KINDS = ("line", "branch")
DESIGN_FILE = re.compile(r"^rtl/pmap_\w+\.sv$")


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def unit_of(module):
    name = module.removeprefix("pmap_")
    matches = [prefix for prefix in UNITS if name == prefix or name.startswith(prefix + "_")]
    if not matches:
        fail(f"module {module} belongs to no unit")
    return UNITS[max(matches, key=len)]


def read_points(path):
    points = []
    for line in path.read_text(encoding="latin-1").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"unparsed line in {path}: {line[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    with path.open(newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    ranges = {}
    for row in rows:
        if not all(row.get(column) for column in ("file", "lines", "text", "reason")):
            fail(f"exclusion without file, lines, text or reason: {row}")
        first, _, last = row["lines"].partition("-")
        first, last = int(first), int(last or first)
        source = pathlib.Path(row["file"]).read_text().splitlines()
        if last < first or last > len(source) or row["text"] not in source[first - 1]:
            fail(f"exclusion out of date: {row['file']}:{row['lines']} does not start with {row['text']!r}")
        ranges.setdefault(row["file"], []).append([first, last, 0])
    return rows, ranges


def excluded(fields, ranges):
    if fields["t"] not in KINDS:
        return False
    for bounds in ranges.get(fields["f"], []):
        if bounds[0] <= int(fields["l"]) <= bounds[1]:
            bounds[2] += 1
            return True
    return False


def report(arguments, data):
    output = subprocess.run(
        [arguments.verilator_coverage, "--report", "summary,hier", str(data)],
        capture_output=True, text=True, check=False)
    if output.returncode != 0:
        fail(f"verilator_coverage --report failed: {output.stderr.strip()}")
    total, modules, section, module = {}, {}, None, None
    for line in output.stdout.splitlines():
        if line.endswith("Summary:"):
            section = line
            continue
        figure = re.fullmatch(r"\s+(\w+)\s*: +[\d.]+% \(\s*(\d+)/\s*(\d+)\)", line)
        if section == "Coverage Summary:" and figure:
            total[figure.group(1)] = (int(figure.group(2)), int(figure.group(3)))
        elif section == "Design Unit Coverage Summary:":
            if figure:
                modules.setdefault(module, {})[figure.group(1)] = (int(figure.group(2)), int(figure.group(3)))
            elif re.fullmatch(r"  \w+", line):
                module = line.strip()
            else:
                fail(f"unparsed report line: {line!r}")
    return total, modules


def percent(figure):
    hit, count = figure
    return 100.0 * hit / count


def main():
    parser = argparse.ArgumentParser(description="Merged RTL line and branch coverage against a target")
    parser.add_argument("data", type=pathlib.Path)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    arguments = parser.parse_args()

    if not arguments.data.is_file():
        fail(f"no coverage data {arguments.data}")
    exclusions, ranges = read_exclusions(arguments.exclusions)

    # one point per source location, so instances and parameter sets of a module add up
    points, dropped = {}, set()
    for fields, count in read_points(arguments.data):
        if fields["t"] in KINDS and (not DESIGN_FILE.match(fields["f"]) or fields["f"].endswith("_checker.sv")):
            fail(f"{fields['t']} point outside the design: {fields['f']}:{fields['l']}")
        if excluded(fields, ranges):
            dropped.add((fields["f"], fields["l"], fields["n"], fields["o"]))
            continue
        kind, module = fields["page"].split("/", 1)
        fields["page"] = f"{kind}/{module.split('__')[0]}"
        fields["h"] = module.split("__")[0]
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
        points[key] = points.get(key, 0) + count
    for file, bounds_list in ranges.items():
        for first, last, used in bounds_list:
            if not used:
                fail(f"exclusion {file}:{first}-{last} covers no point")

    filtered = arguments.out / "rtl.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "".join(f"C '{key}' {count}\n" for key, count in points.items()),
                        encoding="latin-1")
    subprocess.run([arguments.verilator_coverage, "--annotate", str(arguments.out / "annotate"),
                    "--annotate-min", "1", str(filtered)], capture_output=True, check=False)
    total, modules = report(arguments, filtered)

    units = {}
    for module, figures in modules.items():
        unit = units.setdefault(unit_of(module), {kind: [0, 0] for kind in KINDS})
        for kind in KINDS:
            hit, count = figures.get(kind, (0, 0))
            unit[kind][0] += hit
            unit[kind][1] += count
    for kind in KINDS:
        if total.get(kind, (0, 0))[1] == 0:
            fail(f"no {kind} points in {filtered}")
        if sum(unit[kind][1] for unit in units.values()) != total[kind][1]:
            fail(f"unit {kind} points do not add up to the total")
    missing = sorted(set(UNITS.values()) - set(units))
    if missing:
        fail(f"no coverage data for {', '.join(missing)}")

    lines = ["| Unit | Lines | Branches |", "|---|---|---|"]
    short = []
    for name, unit in sorted(units.items()) + [("total", {kind: total[kind] for kind in KINDS})]:
        cells = []
        for kind in KINDS:
            if not unit[kind][1]:
                cells.append("none")
                continue
            figure = percent(unit[kind])
            cells.append(f"{unit[kind][0]}/{unit[kind][1]} ({figure:.1f}%)")
            if figure < arguments.target:
                short.append(f"{name} {kind} {figure:.1f}%")
        lines.append(f"| {name} | {cells[0]} | {cells[1]} |")
    lines.append(f"excluded: {len(dropped)} points in {len(exclusions)} ranges")

    covers = [(fields, count) for fields, count in read_points(filtered) if fields["t"] == "user"]
    missed = sorted(f"{fields['f']}:{fields['l']} {fields['o']}" for fields, count in covers if count == 0)
    hit = len(covers) - len(missed)
    lines.append(f"cover points: {hit}/{len(covers)} hit")
    lines += [f"cover point not hit: {point}" for point in missed]
    short += [f"cover point {point}" for point in missed]

    modules_table = [f"{module:<28} " + " ".join(
        f"{kind} {figures[kind][0]}/{figures[kind][1]} {percent(figures[kind]):.1f}%"
        for kind in KINDS if figures.get(kind, (0, 0))[1]) for module, figures in sorted(modules.items())]
    (arguments.out / "modules.txt").write_text("\n".join(modules_table) + "\n")
    (arguments.out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if not covers:
        fail("no cover points")
    if short:
        fail(f"below the {arguments.target:g}% target or not hit: " + ", ".join(short))
    print(f"PASS coverage: lines {percent(total['line']):.1f}%, branches {percent(total['branch']):.1f}%, "
          f"every unit at or above {arguments.target:g}%")


if __name__ == "__main__":
    main()
