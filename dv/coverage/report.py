#!/usr/bin/env python3
"""Coverage report of the shipped RTL."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
COVER_FILE = Path(__file__).resolve().parent / "hm_top_cover.sv"
BUILD = Path(os.environ.get("HM_BUILD_ROOT", ROOT / "build"))
TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")


class CoverageError(Exception):
    pass


def parse_point(key):
    """Split one coverage key into its fields."""
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, separator, value = item.partition("\x02")
        if not separator:
            raise CoverageError(f"field without a value in key {key!r}")
        fields[name] = value
    return fields


def read_data(path):
    """Every point of one coverage data file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), 1):
        if not line or line == HEADER:
            continue
        match = RECORD.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot parse {line[:80]!r}")
        fields = parse_point(match["key"])
        for required in ("t", "page"):
            if required not in fields:
                raise CoverageError(f"{path}:{number}: point has no {required!r} field")
        points.append((fields, int(match["count"])))
    return points


def line_set(text):
    """Lines of an S field such as '12,14-16'."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def split_anchor(text):
    """Split `{anchor text} reason` into the anchor and the reason."""
    if not text.startswith("{") or "}" not in text:
        return None, text
    anchor, _, reason = text[1:].partition("}")
    return anchor.strip(), reason.strip()


def anchor_problem(name, number, file, lines, anchor):
    """None when the anchor text is on the first line of the span, else a message naming the lines that hold it now."""
    source = (ROOT / file).read_text().splitlines()
    if anchor in source[min(lines) - 1]:
        return None
    found = [str(index) for index, text in enumerate(source, 1) if anchor in text]
    where = f"it is on line {', '.join(found)}" if found else "it is not in the file"
    return (f"{name}:{number}: {file}:{min(lines)}-{max(lines)} does not hold {{{anchor}}} ({where}), "
            "so the source has moved and the span is counted as code until it is updated")


def read_exclusions(path):
    """Excluded line ranges, source regions, cover points and the spans whose text has moved."""
    ranges = defaultdict(list)
    regions = []
    covers = {}
    moved = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            raise CoverageError(f"{path.name}:{number}: an exclusion needs a kind, a target and a reason")
        kind, target, reason = parts
        if kind in ("lines", "reset-lines"):
            file, _, span = target.rpartition(":")
            if not (ROOT / file).is_file():
                raise CoverageError(f"{path.name}:{number}: {file} is not in the tree")
            lines = line_set(span)
            if not lines or max(lines) > len((ROOT / file).read_text().splitlines()):
                raise CoverageError(f"{path.name}:{number}: {target} is not a span of lines of {file}")

            # Tie the span to its text, because line numbers move whenever the file changes
            anchor, reason = split_anchor(reason)
            if not anchor or not reason:
                raise CoverageError(f"{path.name}:{number}: a lines exclusion needs {{anchor text}} and a reason")
            problem = anchor_problem(path.name, number, file, lines, anchor)
            if problem:
                moved.append(problem)
                continue
            ranges[file].append((lines, reason, kind == "lines"))
        elif kind == "region":
            regions.append((target, reason))
        elif kind == "cover":
            covers[target] = reason
        else:
            raise CoverageError(f"{path.name}:{number}: unknown exclusion kind {kind!r}")
    return ranges, regions, covers, moved


def region_lines(file, start, end):
    """Lines from each `start` directive to the matching `end` in one source file."""
    lines = set()
    depth = 0
    for number, text in enumerate((ROOT / file).read_text().splitlines(), 1):
        stripped = text.strip()
        if depth == 0 and stripped.startswith(start):
            depth = 1
        elif depth and stripped.startswith("`if"):
            depth += 1
        elif depth and stripped.startswith(end):
            depth -= 1
        if depth or stripped.startswith(end):
            lines.add(number)
    return lines


REGIONS = {"ifndef-synthesis": ("`ifndef SYNTHESIS", "`endif")}

# Line points that are arms of an if or case, beside the branch points of if-else and ?:
BRANCH_ARMS = ("if", "elsif", "else", "case")


def source_name(fields):
    """The file of a point relative to the repository root, or None outside rtl/."""
    file = fields.get("f")
    if not file:
        return None
    path = Path(file)
    if not path.is_absolute():
        path = (ROOT / path).resolve()
    try:
        path.relative_to(RTL)
    except ValueError:
        return None
    return str(path.relative_to(ROOT))


def check_lines(path):
    """Fail on any line of a data file that is neither the header nor a point."""
    with path.open(errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line and line != HEADER and not RECORD.match(line):
                raise CoverageError(f"{path}:{number}: cannot parse {line[:80]!r}")


def missing_data(data_dir):
    """Problems with the set of data files: an unfinished collection or a run that wrote no data."""
    problems = []
    if not (data_dir / ".complete").exists():
        problems.append(f"{data_dir} has no .complete marker, so make test did not finish the collection")
    for run in sorted(data_dir.glob("*.run")):
        if not run.with_suffix(".dat").exists():
            problems.append(f"simulation {run.stem} wrote no coverage data")
    return problems


def merge(data_dir, merged):
    """Check every data file of data_dir and merge them into one with verilator_coverage."""
    files = sorted(data_dir.glob("*.dat"))
    if not files:
        raise CoverageError(f"no coverage data in {data_dir}; run make test with HM_COVERAGE=1")
    print(f"coverage: checking {len(files)} data files", flush=True)
    for path in files:
        check_lines(path)
    print(f"coverage: merging {len(files)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    return files


def code_coverage(points, ranges, regions):
    """Per-unit line and branch counts as {unit: [lines hit, lines, branches hit, branches]}."""
    merged = {}
    excluded = defaultdict(int)
    hit_exclusions = set()
    region_cache = {}
    for fields, count in points:
        if fields["t"] not in ("line", "branch"):
            continue
        file = source_name(fields)
        if file is None:
            continue
        if file not in region_cache:
            region_cache[file] = set()
            for name, _ in regions:
                region_cache[file] |= region_lines(file, *REGIONS[name])
        lines = line_set(fields.get("S", fields.get("l", "")))
        skipped = set(region_cache[file])
        for span, _, strict in ranges.get(file, []):
            skipped |= span
            if count and lines and lines <= span:
                hit_exclusions.add((f"{file}:{min(span)}-{max(span)}", strict))
        lines -= skipped
        if not lines:
            excluded[file] += 1
            continue

        # Sum each point over instances and parameter sets
        key = (file, fields.get("l"), fields.get("n"), fields["t"], fields.get("o", ""))
        previous = merged.get(key, (frozenset(), 0))
        merged[key] = (previous[0] | frozenset(lines), previous[1] + count)

    # Count a line as hit only when every point that lists it was hit
    line_hits = defaultdict(dict)
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (file, _, _, kind, comment), (lines, count) in merged.items():
        for line in lines:
            line_hits[file][line] = line_hits[file].get(line, True) and count > 0
        if kind == "branch" or comment in BRANCH_ARMS:
            unit = Path(file).parts[1]
            units[unit][2] += count > 0
            units[unit][3] += 1
    for file, lines in line_hits.items():
        unit = Path(file).parts[1]
        units[unit][0] += sum(lines.values())
        units[unit][1] += len(lines)
    return units, excluded, hit_exclusions


def cover_points(points):
    """Cover properties and covergroup bins as {name: count}, summed over instances and builds."""
    covers = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "user":
            name = fields.get("h", fields.get("o", "")).split("u_cover.")[-1]
        elif fields["t"] == "covergroup":
            name = fields.get("h", "")
        else:
            continue
        if not name:
            raise CoverageError(f"cover point without a name: {fields}")
        covers[name] += count
    return covers


def declared_covers(path):
    """Cover property labels and covergroup names declared in one cover file."""
    labels = set()
    groups = set()
    for line in path.read_text().splitlines():
        label = re.match(r"^\s*(c_\w+)\s*:\s*$", line)
        group = re.match(r"^\s*covergroup\s+(\w+)", line)
        if label:
            labels.add(label[1])
        if group:
            groups.add(group[1])
    return labels, groups


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=BUILD / "coverage" / "data")
    parser.add_argument("--out", type=Path, default=BUILD / "coverage")
    args = parser.parse_args()

    try:
        args.out.mkdir(parents=True, exist_ok=True)
        merged = args.out / "merged.dat"
        merge(args.data, merged)
        points = read_data(merged)
        print(f"coverage: {len(points)} points read from {merged}", flush=True)
        ranges, regions, waived, moved = read_exclusions(EXCLUSIONS)
        units, excluded, hit_exclusions = code_coverage(points, ranges, regions)
        covers = cover_points(points)
        labels, groups = declared_covers(COVER_FILE)
        missing = missing_data(args.data)
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    report = []
    failures = list(missing) + moved

    # Line and branch table
    report.append(f"{'unit':<10} {'lines':>13} {'%':>7} {'branches':>13} {'%':>7}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        lines_hit, lines, branches_hit, branch_count = units[unit]
        totals = [a + b for a, b in zip(totals, units[unit])]
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branch_count)
        mark = ""
        if min(line_pct, branch_pct) < TARGET:
            mark = "  below 90%"
            failures.append(f"unit {unit} is below {TARGET:.0f}% "
                            f"(lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
        report.append(f"{unit:<10} {f'{lines_hit}/{lines}':>13} {line_pct:>6.1f}% "
                      f"{f'{branches_hit}/{branch_count}':>13} {branch_pct:>6.1f}%{mark}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f"{'design':<10} {f'{totals[0]}/{totals[1]}':>13} {line_total:>6.1f}% "
                  f"{f'{totals[2]}/{totals[3]}':>13} {branch_total:>6.1f}%")
    if not totals[1]:
        failures.append("the data holds no line of the RTL")
    if line_total < TARGET:
        failures.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if branch_total < TARGET:
        failures.append(f"branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")
    if excluded:
        report.append(f"points wholly inside exclusions: {sum(excluded.values())}")
    for span, strict in sorted(hit_exclusions):
        if strict:
            failures.append(f"excluded lines {span} were run, so their reason does not hold")
        else:
            report.append(f"reset-lines {span} were run, which only the random state before reset can do")

    # Cover points
    report.append("")
    report.append(f"{'cover point':<58} {'count':>10}  result")
    missed = []
    for name in sorted(covers):
        count = covers[name]
        if count:
            result = "hit"
        elif name in waived:
            result = f"missed, waived: {waived[name]}"
        else:
            result = "missed"
            missed.append(name)
        report.append(f"{name:<58} {count:>10}  {result}")
    for label in sorted(labels - set(covers)):
        failures.append(f"cover property {label} is not in the data")
    for group in sorted(groups):
        if not any(name.startswith(f"{group}.") for name in covers):
            failures.append(f"covergroup {group} is not in the data")
    for name in sorted(set(waived) - set(covers)):
        failures.append(f"exclusion names cover point {name}, which the data does not have")
    hit = sum(1 for count in covers.values() if count)
    report.append(f"{hit} of {len(covers)} cover points hit, {len(missed)} missed without a reason")
    if missed:
        failures.append(f"{len(missed)} cover points missed without a reason (marked missed in the table)")

    # Exclusions with their reasons
    report.append("")
    report.append("exclusions")
    for name, reason in regions:
        report.append(f"  region {name}: {reason}")
    for file in sorted(ranges):
        for span, reason, strict in ranges[file]:
            kind = "lines" if strict else "reset-lines"
            report.append(f"  {kind} {file}:{min(span)}-{max(span)}: {reason}")
    for name in sorted(waived):
        report.append(f"  cover {name}: {waived[name]}")

    text = "\n".join(report) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text, end="", flush=True)
    for failure in failures:
        print(f"coverage: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
