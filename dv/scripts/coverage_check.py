#!/usr/bin/env python3
"""Merge the coverage of the test runs and check the RTL and the cover points."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from run_tests import read_known, read_tests

EXCLUSION = re.compile(r"^([^\s:]+)(?::(\d+)(?:-(\d+))?(?::([a-z_]+))?)?\s+(\S.*)$")
WHOLE_FILE = "whole file"
COVERAGE_FILE = "coverage.dat"


def read_exclusions(path):
    """Exclusions per file: the whole file, whole lines, or one named branch of a line."""
    excluded = defaultdict(dict)
    problems = []
    if not Path(path).is_file():
        return excluded, [f"exclusion file {path} not found"]
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            problems.append(f"{path}:{number}: need 'file[:line[-line][:branch]] reason'")
            continue
        name = os.path.normpath(match.group(1))
        where = f"{path}:{number}"
        if match.group(2) is None:
            excluded[name][WHOLE_FILE] = where
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        if last < first:
            problems.append(f"{where}: line range {first}-{last} is reversed")
        for key in range(first, last + 1):
            excluded[name][(key, match.group(4)) if match.group(4) else key] = where
    return excluded, problems


def branch_exclusion(skip, key):
    return skip.get(key[0]) or skip.get((key[0], key[2]))


def relative_name(text, root):
    name = Path(os.path.normpath(text))
    name = name if name.is_absolute() else root / name
    try:
        return str(name.relative_to(root))
    except ValueError:
        return str(name)


def read_info(path, root):
    """Hits per line and file, from the lcov file of the merged data."""
    lines = defaultdict(dict)
    current = None
    for text in Path(path).read_text(errors="replace").splitlines():
        if text.startswith("SF:"):
            current = relative_name(text[3:], root)
        elif current and text.startswith("DA:"):
            line, hits = text[3:].split(",")[:2]
            key = int(line)
            lines[current][key] = max(lines[current].get(key, 0), int(hits))
        elif text == "end_of_record":
            current = None
    return lines


def read_points(path):
    """Every point of a coverage data file, as its fields and count."""
    points = []
    for number, raw in enumerate(Path(path).read_bytes().decode("latin-1").splitlines(), 1):
        if raw.startswith("#"):
            continue
        if not raw.startswith("C '"):
            raise SystemExit(f"error: {path}:{number}: unreadable line")
        quote = raw.rfind("'")
        try:
            count = int(raw[quote + 1:])
        except ValueError:
            raise SystemExit(f"error: {path}:{number}: unreadable count")
        fields = {}
        for item in raw[3:quote].split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, count))
    if not points:
        raise SystemExit(f"error: no coverage point in {path}")
    return points


def read_branches(points, root):
    """Hits per branch and file, summed over the instances of a module."""
    branches = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        if fields.get("t") != "branch":
            continue
        name = relative_name(fields["f"], root)
        key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        branches[name][key] += count
    return branches


def read_bins(points, source, root):
    """Hits per normal bin of the covergroups declared in one source."""
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") != "covergroup" or fields.get("bin_type"):
            continue
        if relative_name(fields.get("f", ""), root) != os.path.normpath(source):
            continue
        bins[fields["h"].replace("__vlAnonCG_", "")] += count
    return bins


def listed_sources(path):
    """Sources of a file list, with nested -F lists, relative to the working folder."""
    folder = Path(path).parent
    words = []
    for line in Path(path).read_text().splitlines():
        words += line.split("//", 1)[0].split()
    sources = []
    for index, word in enumerate(words):
        if word == "-F" and index + 1 < len(words):
            sources += listed_sources(folder / words[index + 1])
        elif word.endswith((".sv", ".v")) and (index == 0 or words[index - 1] != "-F"):
            sources.append(os.path.normpath(folder / word))
    return sources


def collect(args, root):
    """Coverage files of the selected tests, and the tests that left none."""
    tests, problems = read_tests(args.list)
    known, known_problems = read_known(args.known)
    problems += known_problems
    if args.only:
        tests = [test for test in tests if re.search(args.only, test.name)]
    if not tests:
        problems.append("no test selected")
    files = []
    missing = []
    for test in tests:
        path = Path(args.runs) / test.name / COVERAGE_FILE
        if path.is_file():
            files.append(str(path))
        elif test.name in known:
            print(f"{test.name}: no coverage data, a known failure ({known[test.name]})")
        else:
            missing.append(test.name)
    for name in missing:
        print(f"{name}: no coverage data, the test failed or did not run")
    if missing:
        problems.append(f"{len(missing)} tests left no coverage data")
    return files, problems


def merge(files, runs):
    merged = Path(runs) / "merged.dat"
    info = Path(runs) / "merged.info"
    merged.unlink(missing_ok=True)
    info.unlink(missing_ok=True)
    print(f"merging {len(files)} coverage files into {merged}", flush=True)
    for command in (["verilator_coverage", "--write", str(merged)] + files,
                    ["verilator_coverage", "--write-info", str(info), str(merged)]):
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True)
        except OSError as error:
            raise SystemExit(f"error: {command[0]}: {error}")
        if result.returncode != 0:
            print(result.stdout)
            raise SystemExit(f"error: {command[0]} {command[1]} exited with {result.returncode}")
    if not merged.is_file() or not info.is_file():
        raise SystemExit("error: verilator_coverage wrote no merged data")
    return merged, info


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def check_code(args, root, lines, branches, excluded, gaps):
    """Print the table of lines and branches and return the problems found."""
    problems = []
    under = os.path.normpath(args.under) + os.sep
    names = {name for name in set(lines) | set(branches) if name.startswith(under)}
    if not names:
        return [f"no coverage of files under {args.under}/ in the merged data"]

    # Require data or an exclusion for every source of the shipped list
    for name in listed_sources(args.expect) if args.expect else []:
        if name not in names and WHOLE_FILE not in excluded.get(name, {}):
            problems.append(f"{name}: no coverage data and no exclusion")

    # Check that every exclusion names points, none of them hit
    for name, skip in excluded.items():
        where = skip.get(WHOLE_FILE)
        if where and name in names:
            problems.append(f"{where}: {name} is excluded whole but has coverage points")
        if not (root / name).is_file():
            problems.append(f"{next(iter(skip.values()))}: {name} does not exist")
        used = set()
        for number, hits in lines.get(name, {}).items():
            if number in skip:
                used.add(number)
                if hits > 0:
                    problems.append(f"{skip[number]}: {name}:{number} is excluded but was hit")
        for key, hits in branches.get(name, {}).items():
            where = branch_exclusion(skip, key)
            if where:
                used.add(key[0] if key[0] in skip else (key[0], key[2]))
                if hits > 0:
                    problems.append(f"{where}: {name}:{key[0]} branch '{key[2]}' is excluded "
                                    "but was hit")
        for key in sorted(set(skip) - used - {WHOLE_FILE}, key=str):
            label = f"{key[0]} branch '{key[1]}'" if isinstance(key, tuple) else str(key)
            problems.append(f"{skip[key]}: {name}:{label} has no coverage point")

    print(f"\n{'file':32} {'lines':>18} {'branches':>18}")
    totals = [[0, 0], [0, 0]]
    for name in sorted(names):
        skip = excluded.get(name, {})
        file_lines = {key: hits for key, hits in lines.get(name, {}).items()
                      if key not in skip}
        file_branches = {key: hits for key, hits in branches.get(name, {}).items()
                         if not branch_exclusion(skip, key)}
        row = []
        below = False
        for index, points in enumerate((file_lines, file_branches)):
            hit = sum(1 for hits in points.values() if hits > 0)
            totals[index][0] += hit
            totals[index][1] += len(points)
            row.append(f"{hit}/{len(points)} {percent(hit, len(points)):5.1f}%")
            below |= percent(hit, len(points)) < args.min
        print(f"{name:32} {row[0]:>18} {row[1]:>18}{'  below' if below else ''}")
        if below:
            problems.append(f"{name}: below {args.min:.0f}% of lines or branches")
        for number in sorted(key for key, hits in file_lines.items() if hits == 0):
            gaps.append(f"{name}:{number}: line not reached")
        for key in sorted(key for key, hits in file_branches.items() if hits == 0):
            gaps.append(f"{name}:{key[0]}: branch '{key[2]}' (column {key[1]}) not taken")
    row = [f"{hit}/{count} {percent(hit, count):5.1f}%" for hit, count in totals]
    print(f"{'total':32} {row[0]:>18} {row[1]:>18}")
    for kind, (hit, count) in zip(("lines", "branches"), totals):
        if percent(hit, count) < args.min:
            problems.append(f"{kind} of {args.under}/ at {percent(hit, count):.1f}%, "
                            f"below {args.min:.0f}%")
    return problems


def check_bins(args, bins, gaps):
    """Print the hits of each coverpoint and return the problems found."""
    if not bins:
        return [f"no cover point of {args.cover_points} in the merged data"]
    groups = defaultdict(list)
    for name, hits in bins.items():
        groups[name.rsplit(".", 1)[0]].append((name, hits))
    problems = []
    print(f"\n{'cover point':32} {'bins hit':>18}")
    for group in sorted(groups):
        entries = groups[group]
        hit = sum(1 for _, hits in entries if hits > 0)
        print(f"{group:32} {f'{hit}/{len(entries)}':>18}")
        for name, hits in sorted(entries):
            if hits == 0:
                gaps.append(f"cover point {name}: bin not hit")
        if hit < len(entries):
            problems.append(f"{group}: {len(entries) - hit} bins not hit")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder with one folder per test")
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failing.txt")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--under", default="rtl")
    parser.add_argument("--expect", help="file list whose every source needs coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", required=True,
                        help="source of the covergroups whose every bin must be hit")
    parser.add_argument("--min", type=float, required=True,
                        help="percent of lines and branches, per file and in total")
    args = parser.parse_args()

    root = Path.cwd()
    excluded, problems = read_exclusions(args.exclusions)
    files, collect_problems = collect(args, root)
    problems += collect_problems
    if not files:
        problems.append("no coverage data to merge")
        for problem in problems:
            print(f"error: {problem}")
        return 1

    merged, info = merge(files, args.runs)
    points = read_points(merged)
    lines = read_info(info, root)
    branches = read_branches(points, root)
    bins = read_bins(points, args.cover_points, root)

    gaps = []
    problems += check_code(args, root, lines, branches, excluded, gaps)
    problems += check_bins(args, bins, gaps)

    # Write the gaps out for the test writers
    gap_file = Path(args.runs) / "gaps.txt"
    gap_file.write_text("".join(f"{gap}\n" for gap in gaps))
    print(f"\n{len(gaps)} gaps listed in {gap_file}")
    for problem in problems:
        print(f"error: {problem}")
    print("coverage: " + ("FAILED" if problems else "pass"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
