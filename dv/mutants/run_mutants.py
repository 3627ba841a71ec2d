#!/usr/bin/env python3
"""Draw, apply and run the deliberate test bugs of the mutant table."""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver", "cocotb"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("relational", r"(?<=\()[^;]*?\s<=\s", None),
    ("relational", r"(?<![<>=!])>=", "<"),
    ("equality", r"==", "!="),
    ("equality", r"!=", "=="),
    ("logical", r"&&", "||"),
    ("logical", r"\|\|", "&&"),
    ("arithmetic", r"(?<=\w)\s\+\s(?=\w)", " - "),
    ("arithmetic", r"(?<=\w)\s-\s(?=\w)", " + "),
    ("constant", r"1'b1", "1'b0"),
    ("constant", r"1'b0", "1'b1"),
    ("bitwise", r"(?<=\w)\s&\s(?=\w)", " | "),
    ("bitwise", r"(?<=\w)\s\|\s(?=\w)", " & "),
    ("shift", r">>>", ">>"),
    ("invert", r"<=\s*(\w+)\s*;", r"<= ~\1;"),
]

CONTROL_WORDS = re.compile(r"state|valid|ready|credit|count|busy|pending|slot|first|last|if\s*\(")


def unit_of(path):
    """Return the unit folder of an RTL file."""
    return path.relative_to(ROOT / "rtl").parts[0]


def candidate_lines(units):
    """List (file, line number, text, is_control) for lines a fault can hit."""
    lines = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            in_assertions = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_assertions = True
                if in_assertions:
                    if stripped.startswith("`endif"):
                        in_assertions = False
                    continue
                if stripped.startswith(("//", ".", "parameter", "localparam")) or not stripped:
                    continue
                if mutate(text, random.Random(0)):
                    lines.append((path, number, text, bool(CONTROL_WORDS.search(text))))
    return lines


def flip_bracketed_le(text):
    """Turn the first `<=` inside parentheses into `>`."""
    depth = 0
    for index, char in enumerate(text):
        depth += char == "("
        depth -= char == ")"
        if depth > 0 and text.startswith("<=", index):
            return text[:index] + ">" + text[index + 2:]
    return None


def mutate(text, rng):
    """Apply one operator to a line, or return None."""
    choices = []
    for op in OPERATORS:
        if op[2] is None:
            if flip_bracketed_le(text):
                choices.append(op)
        elif re.search(op[1], text):
            choices.append(op)
    if not choices:
        return None
    kind, pattern, replacement = rng.choice(choices)
    if replacement is None:
        return kind, flip_bracketed_le(text)
    return kind, re.sub(pattern, replacement, text, count=1)


def changed_lines(since):
    """Return the set of (file, line) of rtl/ lines added or changed since a commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            start, _, length = text.split("+", 1)[1].split(" ", 1)[0].partition(",")
            for number in range(int(start), int(start) + int(length or 1)):
                changed.add((path, str(number)))
    return changed


def draw(count, units, tests, seed, since=None):
    """Add `count` rows drawn with shuf, half of them on control lines."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [item for item in candidate_lines(units) if (str(item[0].relative_to(ROOT)), str(item[1])) not in taken]
    if since:
        changed = changed_lines(since)
        pool = [item for item in pool if (str(item[0].relative_to(ROOT)), str(item[1])) in changed]
        print(f"mutants: {len(pool)} candidate lines changed since {since}")
    rng = random.Random(seed)
    picked = []
    for want_control in (True, False):
        subset = [item for item in pool if item[3] == want_control]
        share = count // 2 if want_control else count - count // 2
        order = subprocess.run(
            ["shuf", "-n", str(share)],
            input="\n".join(str(i) for i in range(len(subset))),
            capture_output=True, text=True, check=True).stdout.split()
        picked += [subset[int(i)] for i in order]
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for path, number, text, control in picked:
        result = mutate(text, rng)
        if result is None:
            continue
        kind, new = result
        unit = unit_of(path)
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "kind": ("control " if control else "data ") + kind,
            "file": str(path.relative_to(ROOT)), "line": str(number), "old": text.strip(),
            "new": new.strip(), "test": tests.get(unit, ""), "waiver": "", "cocotb": "",
        })
        next_id += 1
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(row for row in handle if not row.startswith("#")))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of rtl/ and never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_row(row, work):
    """Apply one row to a copy of rtl/ and run its test. Return the outcome."""
    if row["waiver"].startswith("equivalent, proved by eqy"):
        proof = subprocess.run([sys.executable, str(ROOT / "dv" / "mutants" / "eqy" / "prove.py"), row["id"]],
                               cwd=ROOT, capture_output=True, text=True)
        return "equivalent (eqy proof passed)" if proof.returncode == 0 else "eqy proof failed"
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")

    # Copy the assertion binds beside it, because unit tests find them next to rtl/
    shutil.copytree(ROOT / "dv" / "sva", copy / "dv" / "sva")
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that moved, as long as its text is still unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-F", str(copy / "rtl" / "hm_large.f"),
         "--top-module", f"hm_{row['unit']}"], capture_output=True, text=True)
    if lint.returncode != 0:
        return "build error (no kill)"
    env = dict(os.environ, HM_RTL_ROOT=str(copy / "rtl"), HM_BUILD_ROOT=str(copy / "build"),
               HM_VERILATOR_JOBS="2")

    # Run only the cocotb tests that kill the row, because cocotb runs every test of a module after a failure
    if row.get("cocotb"):
        env["COCOTB_TEST_FILTER"] = row["cocotb"]
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *row["test"].split()],
            cwd=ROOT, env=env, capture_output=True, text=True, timeout=1200)
    except subprocess.TimeoutExpired:
        return "time-out (no kill)"
    log = result.stdout + result.stderr
    (copy / "pytest.log").write_text(log)
    if result.returncode == 0:
        return "survived"

    # Count a filter that selects nothing as a fault of the table, not as a kill
    if "no cocotb test ran" in log:
        return "no cocotb test matched (no kill)"

    # Count a test that failed before any simulation started as a build error
    if "cocotb.regression" not in log:
        return "build error (no kill)"
    return "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draw", type=int, default=0, help="rows to add")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--test", action="append", default=[], help="unit=pytest node")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--since", help="draw only lines changed since this commit")
    parser.add_argument("--ci", action="store_true", help="run the rows of the enabled units")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    if args.draw:
        draw(args.draw, args.units, dict(item.split("=", 1) for item in args.test), args.seed, args.since)
        return 0

    enabled = (ROOT / "dv" / "mutants" / "enabled.txt").read_text().split()
    rows = [row for row in read_table() if row["unit"] in enabled]
    if not rows:
        print("mutants: no enabled rows")
        return 1
    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    failures = 0
    print(f"mutants: running {len(rows)} rows of units {' '.join(enabled)} on {args.jobs} workers", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = pool.map(lambda row: (row, run_row(row, work)), rows)
        for row, outcome in outcomes:
            proved = outcome.startswith("equivalent")
            # A failed proof of an equivalence row is a failure, never a waiver
            waived = bool(row["waiver"]) and not row["waiver"].startswith("equivalent, proved") and not proved
            note = f" (waived: {row['waiver']})" if waived and outcome != "killed" else ""
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {outcome}{note}", flush=True)
            if outcome != "killed" and not proved and not waived:
                failures += 1
    waivers = [row["id"] for row in rows if row["waiver"] and not row["waiver"].startswith("equivalent, proved")]
    print(f"mutants: waived rows {' '.join(waivers) or 'none'} ({len(waivers)} of at most 2)", flush=True)
    if len(waivers) > 2:
        failures += 1
    killed = len(rows) - failures
    print(f"mutants: {killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
