#!/usr/bin/env python3
"""Judge a gatesyn run from its exit status and its JSON run record."""

import argparse
import json
import sys
from pathlib import Path

# Warnings that stand for a latch, a loop, or an undriven or multiply driven net
STRUCTURAL_CODES = {
    "SV-226": "latch",
    "SV-227": "latch",
    "SV-232": "input driven inside its module",
    "SV-233": "multiple drivers",
    "SV-249": "multiple drivers of one value",
    "WIR-001": "undriven wire",
    "WIR-002": "multiple drivers",
    "WIR-003": "combinational loop",
    "WIR-004": "open input",
    "LINT-001": "latch",
    "LINT-002": "driver or loop fault",
    "SDC-002": "error in the constraints",
}


def judge(record, status, step, required_words, required_checks):
    faults = []
    if record.get("schema") != "run-record/0":
        return [f"unknown record schema {record.get('schema')!r}"]
    if status != 0:
        faults.append(f"the run ended with exit status {status}")
    if record.get("exit_code") != status:
        faults.append(f"record says exit code {record.get('exit_code')}, the run gave {status}")
    if record.get("step") != step:
        faults.append(f"record is of step {record.get('step')!r}, expected {step!r}")
    words = record.get("settings", {}).get("words", [])
    for word in required_words:
        if word not in words:
            faults.append(f"the run lacked the option {word}")
    if record.get("end") != "pass":
        faults.append(f"run ended {record.get('end')!r} (cause {record.get('cause')!r})")
    states = {}
    for check in record.get("checks", []):
        if check.get("name") in states:
            faults.append(f"check {check.get('name')} is given twice")
        states[check.get("name")] = check.get("state")
        if check.get("state") not in ("pass", "off"):
            faults.append(f"check {check.get('name')} is {check.get('state')}")
    for name in required_checks:
        if states.get(name) != "pass":
            faults.append(f"check {name} is {states.get(name, 'not in the record')}, not pass")
    counts = record.get("counts", {})
    if counts.get("errors", 1) != 0:
        faults.append(f"{counts.get('errors')} errors")
    for code, number in counts.get("warnings_by_code", {}).items():
        if code in STRUCTURAL_CODES and number:
            faults.append(f"{number} warnings {code} ({STRUCTURAL_CODES[code]})")
    for reason in record.get("reasons", []):
        place = reason.get("place") or {}
        where = f"{place.get('file', '')}:{place.get('line', '')}" if place else ""
        faults.append(f"{reason.get('code')} {where} {reason.get('detail', '')}".strip())
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--record", required=True)
    parser.add_argument("--status", required=True, help="exit status of the run")
    parser.add_argument("--step", required=True, help="lint, synthesis ...")
    parser.add_argument("--log", help="log to show when the run fails")
    parser.add_argument("--require", action="append", default=[],
                        help="a word that the command line must hold")
    parser.add_argument("--check", action="append", default=[],
                        help="a check that the record must give as passed")
    parser.add_argument("--name", default="run")
    args = parser.parse_args()

    try:
        status = int(args.status)
        record = json.loads(Path(args.record).read_text())
        faults = judge(record, status, args.step, args.require, args.check)
    except (OSError, ValueError, AttributeError, TypeError) as error:
        faults = [f"no readable run record: {error}"]
        record = {}

    warnings = record.get("counts", {}).get("warnings", "?")
    if faults:
        print(f"{args.name}: FAIL")
        for fault in faults:
            print(f"  {fault}")
        if args.log and Path(args.log).exists():
            print(f"  log: {args.log}")
            for line in Path(args.log).read_text(errors="replace").splitlines()[-30:]:
                print(f"    {line}")
        return 1
    print(f"{args.name}: pass ({warnings} warnings, log {args.log})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
