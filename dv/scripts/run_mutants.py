#!/usr/bin/env python3
"""Apply each mutant of the mutant table to a copy of the RTL and run its test."""

import argparse
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from draw_mutants import COLUMNS, filelist_files  # noqa: E402

# Folders a test's file lists can reach; copied whole for every run
TREE = ["rtl", "dv", "include"]
MAX_WAIVED = 2


def read_table(path):
    rows = []
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            if fields != COLUMNS:
                problems.append(f"{path}:{number}: columns are not {' '.join(COLUMNS)}")
            continue
        if len(fields) != len(COLUMNS):
            problems.append(f"{path}:{number}: {len(fields)} fields, need {len(COLUMNS)}")
            continue
        row = dict(zip(COLUMNS, fields))
        row["where"] = f"{path}:{number}"
        rows.append(row)

    # Check ids, statuses and waivers
    ids = [row["id"] for row in rows]
    for name in sorted({name for name in ids if ids.count(name) > 1}):
        problems.append(f"{path}: id {name} listed twice")
    waived = 0
    for row in rows:
        status = row["status"]
        kind, _, reason = status.partition(":")
        if status == "active":
            continue
        if kind not in ("waived", "equivalent") or not reason.strip():
            problems.append(f"{row['where']}: status {status!r} is not active, 'waived: reason' "
                            f"or 'equivalent: reason'")
        waived += kind == "waived"
    if waived > MAX_WAIVED:
        problems.append(f"{path}: {waived} waived rows, at most {MAX_WAIVED} allowed")
    return rows, problems


def read_units(path):
    units = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.append(line)
    return units


def copy_tree(root, target):
    shutil.rmtree(target, ignore_errors=True)
    target.mkdir(parents=True)
    for name in TREE:
        if (root / name).is_dir():
            shutil.copytree(root / name, target / name, symlinks=False,
                            ignore=shutil.ignore_patterns(".git"))


def build_check(tree, test, log_path):
    """Elaborate the test's build with slang; a mutant that fails here did not build."""
    defines = [word for word in test.plusargs if word.startswith(("+define+", "+incdir+"))]
    command = ["slang", "--quiet", "--timescale", "1ns/1ps", "-F", test.filelist, *defines,
               "--top", test.top]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log_path.write_text(" ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0


def simulate(tree, test, template, out, timeout):
    copy = run_tests.Test(test.name, test.top, test.filelist, test.seed, test.plusargs, test.where)
    run_tests.run_one(copy, template, tree, out, timeout)
    return copy


def sim_outcome(result):
    if result.state == "PASS":
        return "PASS", ""
    if result.detail.startswith("timed out"):
        return "TIMEOUT", result.detail
    if result.detail.startswith(("file list", "runner error")):
        return "ERROR", result.detail
    return "FAIL", result.detail


def run_baseline(root, test, template, out, timeout):
    """The unmutated copy must build and pass, or no kill of its mutants counts."""
    tree = out / "tree"
    copy_tree(root, tree)
    if not build_check(tree, test, out / "build.log"):
        return "build check fails on the unmutated RTL"
    outcome, detail = sim_outcome(simulate(tree, test, template, out / "sim", timeout))
    shutil.rmtree(tree, ignore_errors=True)
    if outcome != "PASS":
        return f"test fails on the unmutated RTL ({detail})"
    return ""


HARNESS_DIR = "dv/mutants/equiv"


def unit_sources(gold, test):
    files = sorted(path.relative_to(gold) for path in filelist_files(gold / test.filelist)
                   if path.suffix == ".sv" and (gold / "rtl") in path.parents)
    files.sort(key=lambda path: path.name != "sgi_pkg.sv")
    return files


def run_proof(command, out, name, timeout):
    try:
        result = subprocess.run(command, cwd=out, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, f"equivalence proof timed out after {timeout} s"
    log = out / f"{name}.log"
    log.write_text(result.stdout + result.stderr)
    return result.returncode, str(log)


def stateless(partition):
    """True when a partition's netlist holds no flop."""
    return not any(word.startswith(("$dff", "$adff", "$sdff", "$aldff", "$dlatch", "$ff", "$mem",
                                    "$anyinit"))
                   for line in partition.read_text().splitlines()
                   if line.lstrip().startswith("cell ")
                   for word in line.split()[1:2])


def prove_by_partitions(row, files, gold, gate, out, jobs, timeout):
    """Match flops by name and prove every partition unbounded.

    A partition that holds a flop goes to ABC's pdr engine and never to eqy's
    sat strategy: with an uninitialized gold flop and an anyinit gate flop, its
    base case has no trace at all, so it passes partitions that differ. The
    sat strategy is kept for partitions without a flop, where it is exact and
    much faster than a run of sby each.
    """
    sections = []
    for name, folder in (("gold", gold), ("gate", gate)):
        sources = " ".join(str(folder / path) for path in files)
        sections += [
            f"[{name}]",
            f"read_slang -DSYNTHESIS -DSGI_SMALL -I{folder / 'rtl'} {sources} --top {row['unit']}",
            f"prep -top {row['unit']}",
            "async2sync",
            "memory_map",
            "opt_clean",
            "",
        ]
    # Cut partitions only at ports and flops, so a changed internal net is compared
    # through to the flops and outputs it feeds
    sections += ["[match *]", r"gold-nomatch /^(?!.*_(q|i|o|ni)(\[\d+\])*$).*$/", ""]
    config = out / "equiv.eqy"
    workdir = out / "equiv"

    # List the partitions, then give each stateless one to sat
    config.write_text("\n".join(sections + ["[strategy pdr]", "use sby", "engine abc pdr", ""]))
    code, detail = run_proof(["eqy", "-f", "-m", "-d", str(workdir), str(config)], out, "equiv_setup",
                             timeout)
    if code != 0:
        return "ERROR", detail if code is None else f"partitioning failed, see {detail}"
    combinational = sorted(path.stem for path in (workdir / "partitions").glob("*.il")
                           if stateless(path))
    sections += ["[strategy sat]"] + [f"apply {name}" for name in combinational]
    sections += ["use sat", "depth 1", ""]
    sections += ["[strategy pdr]"] + [f"noapply {name}" for name in combinational]
    sections += ["use sby", "engine abc pdr", ""]
    config.write_text("\n".join(sections))
    code, detail = run_proof(["eqy", "-f", "-j", str(jobs), "-d", str(workdir), str(config)],
                             out, "equiv", timeout)
    if code is None:
        return "ERROR", detail
    if code == 0:
        return "EQUIVALENT", (f"proved by eqy, {len(combinational)} stateless partitions by sat "
                              f"and the rest by pdr")
    return "SURVIVED", f"not proved equivalent, see {detail}"


def prove_by_harness(row, files, gold, gate, harness, out, timeout):
    """Prove the ports of both copies equal from reset, with the harness's own assertions."""
    unit = row["unit"]
    script = []
    for name, folder in (("gold", gold), ("gate", gate)):
        sources = " ".join(str(folder / path) for path in files)
        script += [
            f"read_slang -DSYNTHESIS -DSGI_SMALL -I{folder / 'rtl'} {sources} --top {unit}",
            f"prep -flatten -top {unit}",
            f"rename {unit} {unit}_{name}",
            f"expose -dff {unit}_{name}",
            f"design -stash {name}",
        ]
    script += [
        f"design -copy-from gold -as {unit}_gold {unit}_gold",
        f"design -copy-from gate -as {unit}_gate {unit}_gate",
        f"read_verilog -sv -formal {harness}",
        f"prep -flatten -top {unit}_equiv",
        "async2sync",
        "write_rtlil harness.il",
    ]
    (out / "harness.ys").write_text("\n".join(script) + "\n")
    code, detail = run_proof(["yosys", "-q", "-l", "harness_build.log", "harness.ys"],
                             out, "harness_yosys", timeout)
    if code != 0:
        return "ERROR", f"harness build failed, see {out / 'harness_build.log'}" if code else detail
    (out / "harness.sby").write_text("\n".join([
        "[options]", "mode prove", "", "[engines]", "abc pdr", "",
        "[script]", "read_rtlil harness.il", f"prep -top {unit}_equiv", "",
        "[files]", "harness.il", ""]))
    code, detail = run_proof(["sby", "-f", "harness.sby"], out, "harness", timeout)
    if code is None:
        return "ERROR", detail
    status = (out / "harness" / "status").read_text().split() if (out / "harness" / "status").is_file() else []
    if code == 0 and status[:1] == ["PASS"]:
        return "EQUIVALENT", f"proved at the ports by pdr with {harness.relative_to(gold)}"
    return "SURVIVED", f"not proved equivalent ({' '.join(status) or 'no status'}), see {detail}"


def prove_equivalent(root, row, test, out, jobs, timeout):
    """Prove the mutated unit equal to the original on the small build."""
    gold = out / "gold"
    copy_tree(root, gold)
    gate = out / "tree"
    files = unit_sources(gold, test)
    harness = gold / HARNESS_DIR / f"{row['unit']}.sv"
    if harness.is_file():
        result = prove_by_harness(row, files, gold, gate, harness, out, timeout)
    else:
        result = prove_by_partitions(row, files, gold, gate, out, jobs, timeout)
    if result[0] == "EQUIVALENT":
        shutil.rmtree(gold, ignore_errors=True)
    return result


def run_mutant(root, row, test, template, out, timeout):
    tree = out / "tree"
    copy_tree(root, tree)
    target = tree / row["file"]

    # Find the old text on its line
    if not target.is_file():
        return "LINE GONE", f"{row['file']} does not exist"
    lines = target.read_text().split("\n")
    number = int(row["line"])

    # Follow a line that edits above it have moved, to its nearest copy. Runs of
    # blanks do not count, because the formatter realigns a line when a name
    # near it grows.
    old_words = row["old"].split()
    holding = [index + 1 for index, line in enumerate(lines) if line.split() == old_words]
    if not holding:
        return "LINE GONE", f"{row['file']} no longer holds the old text"
    moved = number not in holding
    number = min(holding, key=lambda line: abs(line - number))
    if row["new"] == row["old"]:
        return "ERROR", "new text equals old text"
    if target.resolve() not in filelist_files(tree / test.filelist):
        return "ERROR", f"{row['file']} is not in the build of {test.name}"

    # Apply the change, keeping the indentation
    source = lines[number - 1]
    lines[number - 1] = source[:len(source) - len(source.lstrip())] + row["new"]
    target.write_text("\n".join(lines))

    note = f" (line moved to {number})" if moved else ""
    if not build_check(tree, test, out / "build.log"):
        return "NO BUILD", f"see {out / 'build.log'}{note}"
    outcome, detail = sim_outcome(simulate(tree, test, template, out / "sim", timeout))
    if outcome == "PASS":
        return "SURVIVED", "test passed" + note
    if outcome == "FAIL":
        shutil.rmtree(tree, ignore_errors=True)
        return "KILLED", detail + note
    return outcome, detail + note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--sim", required=True,
                        help="simulation command template, as for run_tests.py")
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    parser.add_argument("--unit", action="append", default=[], help="run only this unit's rows")
    parser.add_argument("--id", action="append", default=[], help="run only this row")
    parser.add_argument("--ci", action="store_true", help="run the rows of the units in --ci-units")
    parser.add_argument("--ci-units", default="dv/mutants/ci_units.txt")
    parser.add_argument("--eqy-jobs", type=int, default=4, help="jobs of each equivalence proof")
    parser.add_argument("--eqy-timeout", type=int, default=1800, help="seconds per equivalence proof")
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    rows, problems = read_table(args.table)
    tests, list_problems = run_tests.read_tests(args.list)
    problems += list_problems
    by_name = {test.name: test for test in tests}

    # Select rows
    units = set(args.unit)
    if args.ci:
        if not Path(args.ci_units).is_file():
            problems.append(f"{args.ci_units} not found")
        else:
            units |= set(read_units(args.ci_units))
            if not units:
                problems.append(f"{args.ci_units} lists no unit")
    known_units = {row["unit"] for row in rows}
    for unit in sorted(units - known_units):
        problems.append(f"unit {unit} has no row in {args.table}")
    selected = [row for row in rows
                if (not units or row["unit"] in units) and (not args.id or row["id"] in args.id)]
    if not selected:
        problems.append("no mutant selected")
    for row in selected:
        if row["test"] not in by_name:
            problems.append(f"{row['where']}: test {row['test']} is not in {args.list}")
    if problems:
        for problem in problems:
            print(f"error: {problem}")
        return 2

    # Run each test once unmutated, then every mutant
    needed = sorted({row["test"] for row in selected})
    print(f"mutants: {len(selected)} rows, {len(needed)} tests, {args.jobs} at a time, "
          f"work in {out}", flush=True)
    lock = threading.Lock()
    baseline = {}

    def base(name):
        reason = run_baseline(root, by_name[name], args.sim, out / "baseline" / name, args.timeout)
        with lock:
            baseline[name] = reason
            print(f"baseline {'PASS' if not reason else 'FAIL'} {name}"
                  + (f": {reason}" if reason else ""), flush=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(base, needed))

    results = []

    def one(row):
        start = time.monotonic()
        if baseline[row["test"]]:
            result, detail = "ERROR", baseline[row["test"]]
        else:
            result, detail = run_mutant(root, row, by_name[row["test"]], args.sim,
                                        out / row["id"], args.timeout)
            if result == "SURVIVED" and row["status"].startswith("equivalent"):
                result, detail = prove_equivalent(root, row, by_name[row["test"]], out / row["id"],
                                                  args.eqy_jobs, args.eqy_timeout)
        seconds = time.monotonic() - start
        with lock:
            results.append((row, result, detail, seconds))
            print(f"[{len(results)}/{len(selected)}] {result:8} {row['id']} {row['unit']} "
                  f"{row['file']}:{row['line']} {row['operator']} -> {row['test']} "
                  f"({seconds:.1f} s)" + (f": {detail}" if result != "KILLED" or "moved" in detail else ""),
                  flush=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(one, selected))

    # Record and summarize
    results.sort(key=lambda item: item[0]["id"])
    out.mkdir(parents=True, exist_ok=True)
    with (out / "results.tsv").open("w") as handle:
        handle.write("id\tunit\ttest\tresult\tstatus\tdetail\n")
        for row, result, detail, _ in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result}\t{row['status']}\t{detail}\n")
    counts = {}
    failing = []
    for row, result, detail, _ in results:
        counts[result] = counts.get(result, 0) + 1
        accepted = (result in ("KILLED", "EQUIVALENT")
                    or (result == "SURVIVED" and row["status"].startswith("waived")))
        if not accepted:
            failing.append((row, result, detail))
    for row, result, detail in failing:
        print(f"--- {row['id']} {result}: {row['file']}:{row['line']}")
        print(f"    old: {row['old']}")
        print(f"    new: {row['new']}")
        print(f"    test {row['test']}: {detail}")
    summary = ", ".join(f"{count} {name.lower()}" for name, count in sorted(counts.items()))
    waived = sum(1 for row, result, _, _ in results
                 if result == "SURVIVED" and row["status"].startswith("waived"))
    print(f"mutants: {summary}" + (f" ({waived} survivors waived)" if waived else ""))
    print(f"mutants: results in {out / 'results.tsv'}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
