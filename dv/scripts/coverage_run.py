#!/usr/bin/env python3
"""Build each coverage binary once and run one test against it."""

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_tests import read_tests, verdict_of

DEFINE = "+define+"
COVERAGE_FILE = "coverage.dat"
FAILED_FILE = "coverage.failed.dat"


def split_plusargs(words):
    """Split list-entry words into compile-time defines and run-time arguments."""
    defines = [word for word in words if word.startswith(DEFINE)]
    runtime = [word for word in words if not word.startswith(DEFINE)]
    return defines, runtime


def build_name(top, filelist, defines):
    """Folder name of one build, readable and unique per top, file list and defines."""
    stem = os.path.normpath(filelist)
    stem = stem[:-2] if stem.endswith(".f") else stem
    parts = [top, stem] + [define[len(DEFINE):] for define in sorted(defines)]
    return re.sub(r"[^A-Za-z0-9_.=-]+", "_", "__".join(parts))


def build_one(build, command, out, jobs):
    folder = out / "obj" / build["name"]
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / f"V{build['top']}"

    # Drop the old binary so that a failed build cannot leave it in use
    binary.unlink(missing_ok=True)
    words = shlex.split(command) + [
        "-F", str(build["filelist"].resolve()),
        "--top-module", build["top"],
        "-Mdir", str(folder),
        "-j", str(jobs),
    ] + build["defines"]
    (folder / "command.sh").write_text(shlex.join(words) + "\n")
    start = time.monotonic()
    with open(folder / "build.log", "w") as log:
        code = subprocess.call(words, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL)
    build["seconds"] = time.monotonic() - start
    build["ok"] = code == 0 and binary.is_file()
    build["log"] = folder / "build.log"
    return build


def command_build(args):
    tests, problems = read_tests(args.list)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test.name)]
    if problems or not tests:
        for problem in problems or ["no test to build for"]:
            print(f"error: {problem}")
        return 2

    # Group the tests by top, file list and defines
    builds = {}
    for test in tests:
        defines, _ = split_plusargs(test.plusargs)
        name = build_name(test.top, test.filelist, defines)
        build = builds.setdefault(name, {
            "name": name, "top": test.top, "filelist": Path(test.filelist),
            "defines": sorted(defines), "tests": 0,
        })
        build["tests"] += 1
    for build in builds.values():
        if not build["filelist"].is_file():
            print(f"error: file list {build['filelist']} not found")
            return 2

    # Start the builds with most tests first, as they are the largest. The first
    # takes longest, so it compiles on every core and the others on two each.
    order = sorted(builds.values(), key=lambda build: -build["tests"])
    at_once = max(1, args.jobs // 2)
    out = Path(args.out).resolve()
    print(f"building {len(order)} binaries for {len(tests)} tests, {at_once} at a time, "
          f"in {out / 'obj'}", flush=True)
    failed = 0
    with ThreadPoolExecutor(max_workers=at_once) as pool:
        futures = [pool.submit(build_one, build, args.verilator, out,
                               args.jobs if index == 0 else min(2, args.jobs))
                   for index, build in enumerate(order)]
        for index, future in enumerate(futures, 1):
            build = future.result()
            state = "built" if build["ok"] else "FAILED"
            print(f"[{index}/{len(order)}] {state:6} {build['name']} "
                  f"({build['seconds']:.1f} s, {build['tests']} tests)", flush=True)
            if not build["ok"]:
                failed += 1
                for line in build["log"].read_text(errors="replace").splitlines()[-10:]:
                    print(f"    {line}")
    print(f"{len(order) - failed} built, {failed} failed", flush=True)
    return 1 if failed else 0


def command_run(args):
    defines, runtime = split_plusargs(args.plusargs)
    out = Path(args.out).resolve()
    filelist = os.path.relpath(args.filelist, args.root)
    name = build_name(args.top, filelist, defines)
    binary = out / "obj" / name / f"V{args.top}"
    for stale in (COVERAGE_FILE, FAILED_FILE):
        Path(stale).unlink(missing_ok=True)
    if not binary.is_file():
        print(f"coverage: no binary {binary}, its build failed or did not run")
        return 1

    # Refuse seed 0, for which the simulator picks a seed of its own
    if int(args.seed) == 0:
        print("coverage: seed 0 is not repeatable in this simulator")
        return 1

    # Run and echo the log, which the test runner reads for the verdict
    command = [str(binary), f"+verilator+seed+{args.seed}"] + runtime
    print(f"coverage: {shlex.join(command)}", flush=True)
    lines = []
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, text=True, errors="replace")
    for line in process.stdout:
        lines.append(line)
        sys.stdout.write(line)
    code = process.wait()
    sys.stdout.flush()

    # Keep the data of a failed run apart, so that it is never merged
    verdict = verdict_of("".join(lines))
    written = Path(COVERAGE_FILE).is_file()
    if code != 0 or verdict != "PASSED":
        if written:
            shutil.move(COVERAGE_FILE, FAILED_FILE)
        print(f"coverage: test did not pass (exit code {code}), its coverage is not merged")
        return code or 1
    if not written:
        print(f"coverage: the simulation wrote no {COVERAGE_FILE}")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    build = commands.add_parser("build", help="build every binary that the test list needs")
    build.add_argument("--verilator", required=True, help="Verilator command and options")
    build.add_argument("--list", default="dv/tests/tests.list")
    build.add_argument("--out", default="build/coverage")
    build.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    build.add_argument("--only", default="", help="regular expression on test names")

    run = commands.add_parser("run", help="run one test in the current folder")
    run.add_argument("--out", required=True)
    run.add_argument("--root", required=True, help="repository root of the test list")
    run.add_argument("--top", required=True)
    run.add_argument("--filelist", required=True)
    run.add_argument("--seed", required=True)
    run.add_argument("plusargs", nargs="*")

    args = parser.parse_args()
    return command_build(args) if args.command == "build" else command_run(args)


if __name__ == "__main__":
    sys.exit(main())
