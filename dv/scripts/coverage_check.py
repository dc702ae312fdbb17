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


def relative(text, root):
    path = Path(os.path.normpath(text))
    path = path if path.is_absolute() else root / path
    return str(path.relative_to(root)) if path.is_relative_to(root) else str(path)


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def cells(figures):
    return " ".join(f"{f'{hit}/{count} {percent(hit, count):5.1f}%':>18}" for hit, count in figures)


def exclusion(skip, key):
    """The exclusion that covers a line or branch point, or None."""
    if isinstance(key, int):
        return key if key in skip else None
    return next((point for point in (key[0], (key[0], key[2])) if point in skip), None)


def read_exclusions(path, problems):
    """Excluded points per file: the whole file, lines, or one named branch of a line."""
    excluded = defaultdict(dict)
    if not Path(path).is_file():
        problems.append(f"exclusion file {path} not found")
        return excluded
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line, where = line.strip(), f"{path}:{number}"
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            problems.append(f"{where}: need 'file[:line[-line][:branch]] reason'")
            continue
        name, first, branch = os.path.normpath(match[1]), match[2], match[4]
        if first is None:
            excluded[name][WHOLE_FILE] = where
            continue
        last = int(match[3] or first)
        if last < int(first):
            problems.append(f"{where}: line range {first}-{last} is reversed")
        for key in range(int(first), last + 1):
            excluded[name][(key, branch) if branch else key] = where
    return excluded


def read_points(path, root, cover_points):
    """Hits per branch and per cover bin, from the merged coverage data."""
    branches, bins, found = defaultdict(lambda: defaultdict(int)), defaultdict(int), False
    for number, raw in enumerate(Path(path).read_bytes().decode("latin-1").splitlines(), 1):
        if raw.startswith("#"):
            continue
        quote = raw.rfind("'")
        try:
            count = int(raw[quote + 1:]) if raw.startswith("C '") else None
        except ValueError:
            count = None
        if count is None:
            raise SystemExit(f"error: {path}:{number}: unreadable line")
        fields, found = dict(item.partition("\x02")[::2] for item in raw[3:quote].split("\x01")[1:]), True
        if fields.get("t") == "branch":
            key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[relative(fields["f"], root)][key] += count
        elif (fields.get("t") == "covergroup" and not fields.get("bin_type")
              and relative(fields.get("f", ""), root) == os.path.normpath(cover_points)):
            bins[fields["h"].replace("__vlAnonCG_", "")] += count
    if not found:
        raise SystemExit(f"error: no coverage point in {path}")
    return branches, bins


def read_lines(path, root):
    """Hits per line and file, from the lcov file of the merged data."""
    lines, current = defaultdict(dict), None
    for text in Path(path).read_text(errors="replace").splitlines():
        if text.startswith("SF:"):
            current = relative(text[3:], root)
        elif current and text.startswith("DA:"):
            number, hits = map(int, text[3:].split(",")[:2])
            lines[current][number] = max(lines[current].get(number, 0), hits)
        elif text == "end_of_record":
            current = None
    return lines


def listed_sources(path):
    """Sources of a file list, with nested -F lists, relative to the working folder."""
    words = [word for line in Path(path).read_text().splitlines() for word in line.split("//")[0].split()]
    sources = []
    for index, word in enumerate(words):
        if word == "-F" and index + 1 < len(words):
            sources += listed_sources(Path(path).parent / words[index + 1])
        elif word.endswith((".sv", ".v")) and (index == 0 or words[index - 1] != "-F"):
            sources.append(os.path.normpath(Path(path).parent / word))
    return sources


def merge(args, problems):
    """Merge the coverage files of the selected tests into data and lcov files."""
    tests, found = read_tests(args.list)
    known, found_known = read_known(args.known)
    problems += found + found_known
    tests = [test for test in tests if re.search(args.only, test.name)]
    files, missing = [], []
    for test in tests:
        path = Path(args.runs) / test.name / "coverage.dat"
        if path.is_file():
            files.append(str(path))
        elif test.name in known:
            print(f"{test.name}: no coverage data, a known failure ({known[test.name]})")
        else:
            missing.append(test.name)
    for name in missing:
        print(f"{name}: no coverage data, the test failed or did not run")
    problems += ["no test selected"] * (not tests) + [f"{len(missing)} tests left no coverage data"] * bool(missing)
    if not files:
        return None, None
    merged, info = Path(args.runs) / "merged.dat", Path(args.runs) / "merged.info"
    merged.unlink(missing_ok=True)
    info.unlink(missing_ok=True)
    print(f"merging {len(files)} coverage files into {merged}", flush=True)
    for command in (["verilator_coverage", "--write", str(merged)] + files,
                    ["verilator_coverage", "--write-info", str(info), str(merged)]):
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        except OSError as error:
            raise SystemExit(f"error: {command[0]}: {error}")
        if result.returncode != 0:
            print(result.stdout)
            raise SystemExit(f"error: {command[0]} {command[1]} exited with {result.returncode}")
    if not merged.is_file() or not info.is_file():
        raise SystemExit("error: verilator_coverage wrote no merged data")
    return merged, info


def check_code(args, root, lines, branches, excluded, gaps):
    """Print the table of lines and branches and return the problems found."""
    under = os.path.normpath(args.under) + os.sep
    names = sorted(name for name in set(lines) | set(branches) if name.startswith(under))
    if not names:
        return [f"no coverage of files under {args.under}/ in the merged data"]
    problems = [f"{name}: no coverage data and no exclusion"
                for name in (listed_sources(args.expect) if args.expect else [])
                if name not in names and WHOLE_FILE not in excluded.get(name, {})]

    # Check that every exclusion names points, none of them hit
    for name, skip in excluded.items():
        if WHOLE_FILE in skip and name in names:
            problems.append(f"{skip[WHOLE_FILE]}: {name} is excluded whole but has coverage points")
        if not (root / name).is_file():
            problems.append(f"{next(iter(skip.values()))}: {name} does not exist")
        used = set()
        for key, hits in list(lines.get(name, {}).items()) + list(branches.get(name, {}).items()):
            point = exclusion(skip, key)
            if point is not None:
                used.add(point)
                label = f"{key}" if isinstance(key, int) else f"{key[0]} branch '{key[2]}'"
                if hits > 0:
                    problems.append(f"{skip[point]}: {name}:{label} is excluded but was hit")
        for key in sorted(set(skip) - used - {WHOLE_FILE}, key=str):
            label = f"{key[0]} branch '{key[1]}'" if isinstance(key, tuple) else str(key)
            problems.append(f"{skip[key]}: {name}:{label} has no coverage point")

    # Print the figures of each file and of all files
    print(f"\n{'file':32} {'lines':>18} {'branches':>18}")
    totals = [[0, 0], [0, 0]]
    for name in names:
        skip = excluded.get(name, {})
        kept = [{key: hits for key, hits in lines.get(name, {}).items() if key not in skip},
                {key: hits for key, hits in branches.get(name, {}).items() if exclusion(skip, key) is None}]
        row = []
        for total, points in zip(totals, kept):
            hit = sum(hits > 0 for hits in points.values())
            total[0], total[1] = total[0] + hit, total[1] + len(points)
            row.append((hit, len(points)))
        below = any(percent(*figure) < args.min for figure in row)
        print(f"{name:32} {cells(row)}" + ("  below" if below else ""))
        problems += [f"{name}: below {args.min:.0f}% of lines or branches"] * below
        gaps += [f"{name}:{key}: line not reached" for key in sorted(kept[0]) if kept[0][key] == 0]
        gaps += [f"{name}:{key[0]}: branch '{key[2]}' (column {key[1]}) not taken"
                 for key in sorted(kept[1]) if kept[1][key] == 0]
    print(f"{'total':32} {cells(totals)}")
    problems += [f"{kind} of {args.under}/ at {percent(hit, count):.1f}%, below {args.min:.0f}%"
                 for kind, (hit, count) in zip(("lines", "branches"), totals) if percent(hit, count) < args.min]
    return problems


def check_bins(args, bins, gaps):
    """Print the hits of each coverpoint and return the problems found."""
    if not bins:
        return [f"no cover point of {args.cover_points} in the merged data"]
    groups = defaultdict(dict)
    for name, hits in bins.items():
        groups[name.rsplit(".", 1)[0]][name] = hits
    problems = []
    print(f"\n{'cover point':32} {'bins hit':>18}")
    for group, entries in sorted(groups.items()):
        hit = sum(hits > 0 for hits in entries.values())
        print(f"{group:32} {f'{hit}/{len(entries)}':>18}")
        gaps += [f"cover point {name}: bin not hit" for name in sorted(entries) if entries[name] == 0]
        problems += [f"{group}: {len(entries) - hit} bins not hit"] * (hit < len(entries))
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
    root, problems = Path.cwd(), []
    excluded = read_exclusions(args.exclusions, problems)
    merged, info = merge(args, problems)
    if merged is None:
        for problem in problems + ["no coverage data to merge"]:
            print(f"error: {problem}")
        return 1

    lines = read_lines(info, root)
    branches, bins = read_points(merged, root, args.cover_points)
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
