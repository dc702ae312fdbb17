#!/usr/bin/env python3
"""Sum line and branch coverage of the RTL from an lcov file and check the minimum."""

import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

EXCLUSION = re.compile(r"^([^\s:]+)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$")
WHOLE_FILE = "whole file"


def read_exclusions(path):
    excluded = defaultdict(set)
    problems = []
    if not path or not Path(path).exists():
        return excluded, problems
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            problems.append(f"{path}:{number}: need 'file[:line[-line]] reason'")
            continue
        name = os.path.normpath(match.group(1))
        if match.group(2) is None:
            excluded[name].add(WHOLE_FILE)
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        excluded[name].update(range(first, last + 1))
    return excluded, problems


def read_info(path, root, under):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in Path(path).read_text(errors="replace").splitlines():
        if text.startswith("SF:"):
            name = Path(os.path.normpath(text[3:]))
            name = name if name.is_absolute() else (root / name)
            try:
                relative = str(Path(os.path.normpath(name)).relative_to(root))
            except ValueError:
                relative = str(name)
            current = relative if relative.startswith(under.rstrip("/") + "/") else None
        elif current and text.startswith("DA:"):
            line, hits = text[3:].split(",")[:2]
            key = int(line)
            lines[current][key] = max(lines[current].get(key, 0), int(hits))
        elif current and text.startswith("BRDA:"):
            line, block, branch, taken = text[5:].split(",")[:4]
            key = (int(line), block, branch)
            count = 0 if taken == "-" else int(taken)
            branches[current][key] = max(branches[current].get(key, 0), count)
        elif text == "end_of_record":
            current = None
    return lines, branches


def listed_sources(path):
    """Sources of a file list, with one level of -F, relative to the working folder."""
    folder = Path(path).parent
    words = []
    for line in Path(path).read_text().splitlines():
        words += line.split("//", 1)[0].split()
    sources = []
    for index, word in enumerate(words):
        if word == "-F" and index + 1 < len(words):
            sources += listed_sources(folder / words[index + 1])
        elif word.endswith((".sv", ".v")) and words[index - 1] != "-F":
            sources.append(os.path.normpath(folder / word))
    return sources


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True)
    parser.add_argument("--under", default="rtl")
    parser.add_argument("--min", type=float, required=True, help="percent for lines and branches")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--expect", help="file list whose every source needs coverage")
    args = parser.parse_args()

    root = Path.cwd()
    excluded, problems = read_exclusions(args.exclusions)
    lines, branches = read_info(args.info, root, args.under)
    if problems:
        for problem in problems:
            print(f"error: {problem}")
        return 2
    if not lines:
        print(f"error: no coverage of files under {args.under}/ in {args.info}")
        return 2

    # Every listed source must have been reached
    unreached = []
    if args.expect:
        for name in listed_sources(args.expect):
            if name not in lines and WHOLE_FILE not in excluded.get(name, set()):
                unreached.append(name)

    total = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':40} {'lines':>14} {'branches':>14}")
    for name in sorted(set(lines) | set(branches)):
        skip = excluded.get(name, set())
        if WHOLE_FILE in skip:
            continue
        file_lines = {k: v for k, v in lines[name].items() if k not in skip}
        file_branches = {k: v for k, v in branches[name].items() if k[0] not in skip}
        row = []
        for kind, points in (("lines", file_lines), ("branches", file_branches)):
            hit = sum(1 for count in points.values() if count > 0)
            total[kind][0] += hit
            total[kind][1] += len(points)
            row.append(f"{hit}/{len(points)}")
        print(f"{name:40} {row[0]:>14} {row[1]:>14}")

    failed = bool(unreached)
    for name in unreached:
        print(f"{name}: no coverage data, no test reaches it")
    for kind, (hit, count) in total.items():
        percent = 100.0 * hit / count if count else 0.0
        verdict = "ok" if percent >= args.min else "below"
        failed |= percent < args.min
        print(f"{kind}: {percent:.1f}% of {count} ({verdict} the minimum of {args.min:.0f}%)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
