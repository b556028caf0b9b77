#!/usr/bin/env python3
"""Merges the coverage data of the last coverage run and checks it against the targets.

The data come from dv/run_tests.py --coverage (top level and unit benches). Points are
merged by source line over every instance and parameter set; every cover point named in a
cover module must have a count.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
OUT = ROOT / "build" / "coverage"
EXCLUSIONS = Path(__file__).resolve().with_name("exclusions.tsv")
TARGET = 90.0  # percent of lines and of branches, for the block

# Units of the block, by module name prefix; the rest are shared pieces
UNITS = ["uk_box", "uk_ni_tx", "uk_ni_rx", "uk_fabric", "uk_fault_mgr", "uk_part_ctl", "uk_csr"]


def data_files():
    return sorted((ROOT / "build" / "top_cov").glob("*/coverage.dat")) + sorted(
        (ROOT / "build" / "unit_cov").glob("*/*/coverage.dat"))


def read_points(merged):
    """{(file, line, column, type, comment): count}, summed over instances and parameters."""
    points = {}
    for line in merged.read_text().splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        keys = dict(field.split("\x02", 1) for field in body.split("\x01") if "\x02" in field)
        if not {"f", "l", "t"} <= set(keys):
            raise ValueError(f"unparsed coverage point: {line!r}")
        key = (Path(keys["f"]).name, int(keys["l"]), keys.get("n", ""), keys["t"], keys.get("o", ""))
        points[key] = points.get(key, 0) + int(count)
    return points


def exclusions():
    """{(file, line): reason}. Each row names a file, the exact text of one line and why
    that line cannot run; a row whose text is gone or not unique fails. Where the text
    is not unique, the row gives the lines that follow it too, joined by a literal \\n."""
    excluded = {}
    errors = []
    rows = [row for row in EXCLUSIONS.read_text().splitlines()[1:] if row.strip()]
    for row in rows:
        fields = row.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            errors.append(f"exclusion row without file, text and reason: {row!r}")
            continue
        name, text, reason = fields
        lines = [line.strip() for line in (ROOT / "rtl" / name).read_text().splitlines()] \
            if (ROOT / "rtl" / name).is_file() else []
        # A text that is not unique names the lines after it too, joined by "\n".
        wanted = [part.strip() for part in text.split("\\n")]
        found = [number for number in range(1, len(lines) + 1)
                 if lines[number - 1:number - 1 + len(wanted)] == wanted]
        if len(found) != 1:
            errors.append(f"exclusion {name}: {text.strip()!r} found {len(found)} times")
            continue
        excluded[(name, found[0])] = reason
    return excluded, errors


def expected_points():
    """Cover points named in the cover modules, by module."""
    expected = []
    for path in sorted((ROOT / "dv" / "sva").glob("*_cov.sv")):
        for name in re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", path.read_text(), re.MULTILINE):
            expected.append((path.stem, name))
    return expected


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    argparse.ArgumentParser(description=__doc__.splitlines()[0]).parse_args()
    files = data_files()
    if not files:
        print("no coverage data; run dv/run_tests.py --coverage first")
        print("0 passed, 1 failed")
        return 1
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    points = read_points(merged)
    print(f"{len(files)} coverage files merged by source line into {merged.relative_to(ROOT)}")

    # EXCLUSIONS
    passed = failed = 0
    excluded, errors = exclusions()
    for error in errors:
        print(f"FAIL   {error}")
        failed += 1
    for (name, line, _, kind, comment), count in sorted(points.items()):
        if (name, line) in excluded and kind in ("line", "branch") and count:
            print(f"FAIL   excluded {name}:{line} {kind} {comment} ran {count} times")
            failed += 1
    print(f"{len(excluded)} lines excluded ({EXCLUSIONS.relative_to(ROOT)})")

    # LINES AND BRANCHES
    files_figures = {}
    for (name, line, _, kind, _), count in points.items():
        if (name, line) in excluded:
            continue
        if kind in ("line", "branch") and (ROOT / "rtl" / name).is_file():
            hit, total = files_figures.setdefault(Path(name).stem, {}).get(kind, (0, 0))
            files_figures[Path(name).stem][kind] = (hit + (count > 0), total + 1)
    groups = {}
    for module in sorted(files_figures):
        group = next((unit for unit in UNITS if module.startswith(unit)), "shared")
        for kind in ("line", "branch"):
            hit, total = files_figures[module].get(kind, (0, 0))
            old = groups.setdefault(group, {}).get(kind, (0, 0))
            groups[group][kind] = (old[0] + hit, old[1] + total)
        line = files_figures[module].get("line", (0, 0))
        branch = files_figures[module].get("branch", (0, 0))
        print(f"  {module:28} line {percent(*line):5.1f}% ({line[0]}/{line[1]})  "
              f"branch {percent(*branch):5.1f}% ({branch[0]}/{branch[1]})")
    missed = sorted(f"{name}:{line} {kind} {comment}" for (name, line, _, kind, comment), count
                    in points.items() if kind in ("line", "branch") and not count
                    and (ROOT / "rtl" / name).is_file() and (name, line) not in excluded)
    (OUT / "missed.txt").write_text("".join(f"{entry}\n" for entry in missed))
    print(f"  {len(missed)} points never reached, listed in {(OUT / 'missed.txt').relative_to(ROOT)}")
    without = sorted(path.stem for path in (ROOT / "rtl").glob("*.sv") if path.stem not in files_figures)
    print(f"  files with no line or branch point: {', '.join(without) or 'none'}")
    print(f"\n{'unit':14} {'line':>20} {'branch':>20}")
    block = {"line": [0, 0], "branch": [0, 0]}
    for group in UNITS + ["shared"]:
        if group not in groups:
            continue
        cells = []
        for kind in ("line", "branch"):
            hit, total = groups[group].get(kind, (0, 0))
            block[kind][0] += hit
            block[kind][1] += total
            cells.append(f"{percent(hit, total):5.1f}% ({hit}/{total})")
        print(f"{group:14} {cells[0]:>20} {cells[1]:>20}")
    for kind in ("line", "branch"):
        hit, total = block[kind]
        figure = percent(hit, total)
        verdict = "PASS" if total and figure >= TARGET else "FAIL"
        print(f"{verdict:6} block {kind} coverage {figure:.1f}% ({hit}/{total}), target {TARGET:.0f}%")
        passed += verdict == "PASS"
        failed += verdict == "FAIL"

    # COVER POINTS
    covers = {}
    for (name_file, _, _, kind, name), count in points.items():
        if kind == "user":
            key = (Path(name_file).stem, name)
            covers[key] = covers.get(key, 0) + count
    for module, name in expected_points():
        count = covers.get((module, name))
        if count is None:
            verdict, note = "FAIL", "not in the database"
        else:
            verdict, note = ("PASS" if count else "FAIL"), f"{count} hits"
        print(f"{verdict:6} cover {module}.{name}: {note}")
        passed += verdict == "PASS"
        failed += verdict == "FAIL"
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
