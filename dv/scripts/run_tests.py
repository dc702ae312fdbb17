#!/usr/bin/env python3
"""Run the simulation tests of a test list in parallel."""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

VERDICT = re.compile(r"^TEST (PASSED|FAILED)$")
NAME = re.compile(r"^[A-Za-z0-9_.-]+$")


class Test:
    def __init__(self, name, top, filelist, seed, plusargs, where):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.plusargs = plusargs
        self.where = where
        self.state = None
        self.detail = ""
        self.seconds = 0.0


def read_tests(path):
    tests = []
    problems = []
    seen = set()
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        where = f"{path}:{number}"
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            problems.append(f"{where}: {error}")
            continue
        if not words:
            continue
        if len(words) < 4:
            problems.append(f"{where}: need name, top, file list and seed")
            continue
        name, top, filelist, seed = words[:4]
        if not NAME.match(name):
            problems.append(f"{where}: bad test name {name!r}")
        elif name in seen:
            problems.append(f"{where}: test {name} listed twice")
        if not seed.isdigit():
            problems.append(f"{where}: seed {seed!r} is not a number")
        seen.add(name)
        tests.append(Test(name, top, filelist, seed, words[4:], where))
    return tests, problems


def read_known(paths):
    """Known failures of one or more lists, named with commas between them."""
    known = {}
    problems = []
    for path in str(paths).split(","):
        if not Path(path).exists():
            continue
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                problems.append(f"{path}:{number}: {words[0]} has no reason")
                continue
            known[words[0]] = words[1]
    return known, problems


def command_for(template, test, root, random_state=""):
    words = []
    for word in test.plusargs:
        # A random start state for one module, in the simulator's own terms
        if word.startswith("random_state="):
            if not random_state:
                raise OSError("random_state= needs --random-state from the make include")
            words += shlex.split(random_state.format(
                seed=test.seed, module=word.split("=", 1)[1]))
        else:
            words.append(word)
    values = {
        "top": shlex.quote(test.top),
        "filelist": shlex.quote(str(root / test.filelist)),
        "seed": test.seed,
        "plusargs": " ".join(shlex.quote(word) for word in words),
        "name": shlex.quote(test.name),
    }
    return template.format(**values)


def verdict_of(log_text):
    verdict = None
    for line in log_text.splitlines():
        match = VERDICT.match(line.strip())
        if match:
            verdict = match.group(1)
    return verdict


def run_one(test, template, root, out, timeout, random_state=""):
    try:
        return run_in_folder(test, template, root, out, timeout, random_state)
    except OSError as error:
        test.state, test.detail = "FAIL", f"runner error: {error}"
        return test


def run_in_folder(test, template, root, out, timeout, random_state=""):
    folder = out / test.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    log_path = folder / "sim.log"
    command = command_for(template, test, root, random_state)
    (folder / "command.sh").write_text(command + "\n")
    start = time.monotonic()

    # Check the list entry before spending time on it
    if not (root / test.filelist).is_file():
        test.state, test.detail = "FAIL", f"file list {test.filelist} not found"
        log_path.write_text(test.detail + "\n")
        return test

    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=folder,
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    test.seconds = time.monotonic() - start
    verdict = verdict_of(log_path.read_text(errors="replace"))

    if code is None:
        test.state, test.detail = "FAIL", f"timed out after {timeout} s"
    elif code != 0:
        test.state, test.detail = "FAIL", f"exit code {code}"
    elif verdict is None:
        test.state, test.detail = "FAIL", "no TEST PASSED line"
    elif verdict != "PASSED":
        test.state, test.detail = "FAIL", "testbench reported TEST FAILED"
    else:
        test.state = "PASS"
    return test


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True,
                        help="command template with {top}, {filelist}, {seed}, {plusargs}, {name}")
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failing.txt")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--random-state", default="",
                        help="simulator options for random_state=MODULE, with {seed} and {module}")
    args = parser.parse_args()

    root = Path.cwd()
    out = Path(args.out).resolve()
    tests, problems = read_tests(args.list)
    known, known_problems = read_known(args.known)
    problems += known_problems

    # Keep the known-failing list in step with the test list
    names = {test.name for test in tests}
    for name in known:
        if name not in names:
            problems.append(f"{args.known}: {name} is not in {args.list}")
    if args.only:
        tests = [test for test in tests if re.search(args.only, test.name)]
    if not tests:
        problems.append("no test to run")
    if problems:
        for problem in problems:
            print(f"error: {problem}")
        return 2

    print(f"running {len(tests)} tests, {args.jobs} at a time, logs in {out}", flush=True)
    lock = threading.Lock()
    done = []

    def report(test):
        if test.name in known:
            test.state = "XFAIL" if test.state == "FAIL" else "XPASS"
            if test.state == "XPASS":
                test.detail = "passes but is listed as known failing"
            else:
                test.detail = f"{test.detail}; known: {known[test.name]}"
        with lock:
            done.append(test)
            line = f"[{len(done)}/{len(tests)}] {test.state:5} {test.name} ({test.seconds:.1f} s)"
            if test.detail:
                line += f": {test.detail}"
            print(line, flush=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, args.sim, root, out, args.timeout, args.random_state) for test in tests]
        for future in futures:
            future.add_done_callback(lambda f: report(f.result()))

    passed = sum(test.state == "PASS" for test in done)
    xfailed = sum(test.state == "XFAIL" for test in done)
    xpassed = sum(test.state == "XPASS" for test in done)
    failed = len(done) - passed - xfailed

    # Show the end of each failing log
    for test in done:
        if test.state in ("FAIL", "XPASS"):
            print(f"--- {test.name}: {out / test.name / 'sim.log'}")
            log_path = out / test.name / "sim.log"
            lines = log_path.read_text(errors="replace").splitlines() if log_path.exists() else []
            for line in lines[-15:]:
                print(f"    {line}")
    if xfailed or xpassed:
        print(f"{xfailed} xfailed, {xpassed} xpassed")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and len(done) == len(tests) else 1


if __name__ == "__main__":
    sys.exit(main())
