#!/usr/bin/env python3
"""Logic BIST cases of the gate-level scan cores from kyupy."""

import argparse
import copy
import random
import subprocess
import sys
from dataclasses import dataclass
from pathlib import Path

import gen_core_cases as cores

ROOT = Path(__file__).resolve().parents[2]
LANES = 32
# Recommended PRPG taps, x^64 + x^4 + x^3 + x + 1
PRPG_TAPS = 0x1B

# Programs of a case file, with their resolution
CORE, LOC, PATTERN, BIT, BIT_BOUNDS = 0, 1, 2, 3, 4
PROGRAM_NAMES = ("core", "loc", "pattern", "bit", "bit_bounds")
PROGRAM_MODES = (cores.CORE_MODE, cores.CORE_MODE, cores.PATTERN_MODE, cores.BIT_MODE, cores.BIT_MODE)

# Block sizes: the core-mode block is the one whose fault coverage is reported
CORE_PATTERNS = 256
LOC_PATTERNS = 48
BLOCKS = 8
BLOCK_PATTERNS = 32
# At-speed capture of the LOC program: two pulses in a window that the OCC model closes early
LOC_PULSES = 2
LOC_SPACING = 3
LOC_WINDOW = 24

DETECTED_FAULTS = 4
UNDETECTED_FAULTS = 1
# Faults whose signature the all-faults run also checks with a full program run
CHECKED_FAULTS = 8
# Most simulation rounds before the capture table of a run is complete
MAX_ROUNDS = 8


def phase_table():
    """Lane taps from the table's generator, which must agree with the interface specification."""
    script = ROOT / "dv" / "scripts" / "gen_phase_table.py"
    text = subprocess.run([sys.executable, str(script), "--format", "list"], check=True,
                          capture_output=True, text=True).stdout
    listed = {}
    for line in text.splitlines():
        lane, *taps = (int(field) for field in line.split())
        listed[lane] = tuple(taps)

    # Table of the Phase shifter section, two lanes a row
    spec = {}
    document = (ROOT / "doc" / "interface.rst").read_text()
    section = document[document.index("\nPhase shifter\n"):document.index("\nStimulus timing\n")]
    for line in section.splitlines():
        fields = line.split()
        if len(fields) == 8 and all(field.isdigit() for field in fields):
            values = [int(field) for field in fields]
            spec[values[0]] = tuple(values[1:4])
            spec[values[4]] = tuple(values[5:8])
    if sorted(listed) != list(range(LANES)) or any(len(taps) != 3 for taps in listed.values()):
        raise SystemExit(f"{script.name} --format list did not print {LANES} lanes of three taps")
    if listed != spec:
        differ = [lane for lane in range(LANES) if listed.get(lane) != spec.get(lane)]
        raise SystemExit(f"phase shifter lanes {differ} differ between {script.name} and the "
                         f"interface specification")
    return [listed[lane] for lane in range(LANES)]


def phase_lanes(table):
    """Function from a PRPG state to the 32 lanes of the phase shifter."""
    def lanes(state):
        value = 0
        for lane, (a, b, c) in enumerate(table):
            value |= (((state >> a) ^ (state >> b) ^ (state >> c)) & 1) << lane
        return value
    return lanes


def step_state(state, taps, count):
    for _ in range(count):
        state = cores.prpg_step(state, taps)
    return state


class Setup:
    """One core in its logic BIST port layout, with its netlist and capture tables."""

    def __init__(self, name, core, netlist_path, lanes):
        self.name = name
        self.core = core
        self.netlist = cores.Netlist(netlist_path, core)
        self.lengths = self.netlist.chain_lengths
        self.compressed = core.compress_opcode != 0
        if self.compressed and len(self.lengths) != cores.COMPRESSED_CHAINS:
            raise SystemExit(f"{name}: {len(self.lengths)} chains, the decompressor drives "
                             f"{cores.COMPRESSED_CHAINS}")
        self.width = cores.CHANNELS if self.compressed else len(self.lengths)
        # Shift length: the longest chain, and the decompressor's initialization cycles
        self.length = max(self.lengths) + core.init_cycles
        self.opcode = core.compress_opcode if self.compressed else core.opcodes[2]
        self.level = cores.ENABLE if self.compressed else 0
        self.lanes = lanes
        self.good = {}

    def scan(self):
        if self.compressed:
            return cores.CompressedChains(self.lengths)
        return cores.Chains(self.lengths)

    def begin(self, rng, misr=None):
        """WIR load, port and MISR, and the decompressor controls of a compressed core."""
        program = cores.start_program(self.core, self.opcode, self.width, rng)
        if misr is not None:
            for step in program.steps:
                if step.kind == "misr":
                    step.extra = misr
        if self.compressed:
            program.dcmp(cores.ENABLE, cores.UPDATE)
        return program

    def run(self, program, mode, table, fault=None, trace=None):
        """Run a program, adding kyupy captures to the table until every state it meets is there."""
        for _ in range(MAX_ROUNDS):
            missing = []

            def capture(state):
                if trace is not None:
                    trace.append(state)
                if state in table:
                    return table[state]
                missing.append(state)
                return state

            if trace is not None:
                trace.clear()
            outcome = cores.run(program, self.lengths, capture, mode, self.scan(), self.lanes)
            if not missing:
                return outcome
            states = list(dict.fromkeys(missing))
            table.update(zip(states, self.netlist.capture(states, fault)))
        raise SystemExit(f"{self.name}: program still meets new states after {MAX_ROUNDS} rounds")

    def error_responses(self, difference):
        """Response changes of an unload from a change of the captured state.

        The chains, the decompressor and the compactor are linear, and the
        stimulus is the same for the good and the faulty core, so the
        change of each response is the response of the changed bits alone.
        """
        scan = self.scan()
        scan.chains = cores.unflatten(difference, self.lengths)
        responses = []
        for _ in range(self.length):
            responses.append(scan.response())
            scan.shift(0, self.level)
        return responses


def fill_expected(program, outcome):
    """Expected data and CHECK values of a program from the run of the good core."""
    responses = iter(outcome.responses)
    checks = iter(outcome.check_values)
    for step in program.steps:
        if step.kind == "shift" and step.rsp:
            values = [next(responses) for _ in range(step.value)]
            if step.expect is not None:
                step.expect = values
        elif step.kind == "lbist":
            patterns, length, _ = step.extra
            for _ in range(patterns * length):
                next(responses)
        elif step.kind == "check":
            step.value = next(checks)


def build_programs(setup, rng):
    """Core-mode blocks with a WRCK and an at-speed capture, and the pattern-mode blocks."""
    programs = {}
    length = setup.length

    program = setup.begin(rng)
    program.prpg(PRPG_TAPS, rng.getrandbits(64) | 1)
    program.lbist(setup.width, setup.core.divide, CORE_PATTERNS, length)
    program.check()
    program.end()
    programs[CORE] = program

    # The static mask hides the top lane of the at-speed block
    program = setup.begin(rng)
    program.static_mask(1 << (setup.width - 1))
    program.prpg(PRPG_TAPS, rng.getrandbits(64) | 1)
    program.lbist(setup.width, setup.core.divide, LOC_PATTERNS, length, mask=1, pulses=LOC_PULSES,
                  spacing=LOC_SPACING, window=LOC_WINDOW)
    program.check()
    program.end()
    programs[LOC] = program

    program = setup.begin(rng)
    program.prpg(PRPG_TAPS, rng.getrandbits(64) | 1)
    for block in range(BLOCKS):
        program.pattern(block + 1)
        program.lbist(setup.width, setup.core.divide, BLOCK_PATTERNS, length)
        program.check()
    program.end()
    programs[PATTERN] = program
    return programs


def bit_program(setup, source, block, rng, bounds=False):
    """Block of the pattern-mode program again, as PRPG shifts with streamed expected data.

    A decompressor keeps its state from the unload of the block before, so
    for a compressed core the re-run first repeats that unload, unsampled,
    from the job's reset state of the decompressor, which is the state after
    the capture in front of the unload. With bounds, every pattern after the
    first starts with PATTERN of the same index, so the records are those of
    the re-run without them.
    """
    misr = next(step.extra for step in source.steps if step.kind == "misr")
    taps, seed = next(step.extra for step in source.steps if step.kind == "prpg")
    lead = setup.length if setup.compressed and block > 1 else 0
    start = step_state(seed, taps, (block - 1) * (BLOCK_PATTERNS + 1) * setup.length - lead)
    program = setup.begin(rng, misr)
    program.pattern(block)
    program.prpg(taps, start)
    if lead:
        program.shift(setup.width, setup.core.divide, count=lead, prpg=True)
    for p in range(BLOCK_PATTERNS + 1):
        if bounds and p > 0:
            program.pattern(block)
        program.shift(setup.width, setup.core.divide, count=setup.length, rsp=p > 0, expect=p > 0,
                      prpg=True)
        if p < BLOCK_PATTERNS:
            program.capture(setup.core.divide)
    program.check()
    program.end()
    return program, start, lead


def lbist_parameters(program):
    """Patterns, shift length, blocks, mask mode and pulses of a program's blocks."""
    blocks = [step for step in program.steps if step.kind == "lbist"]
    if blocks:
        patterns, length, _ = blocks[0].extra
        return patterns, length, len(blocks), blocks[0].mask, blocks[0].pulses
    shifts = [step for step in program.steps if step.kind == "shift" and step.prpg]
    captures = [step for step in program.steps if step.kind == "capture"]
    return len(captures), shifts[-1].value, 1, shifts[-1].mask, 0


def failing_blocks(outcome, good):
    return [index + 1 for index, (seen, want) in enumerate(zip(outcome.check_values, good.check_values))
            if seen != want]


def powers(taps, count):
    """x^n modulo x^64 + taps, for n from 0 to count - 1."""
    values = [1]
    for _ in range(count - 1):
        values.append(cores.prpg_step(values[-1], taps))
    return values


def signature_change(setup, captures, good, taps_powers):
    """Change of a block's signature from its changed captures, by linearity of the MISR.

    Every lane below the port width enters the MISR, so the blocks must
    have MASK mode 0.
    """
    total = len(captures) * setup.length
    lane_mask = (1 << setup.width) - 1
    change = 0
    for k, (faulty, fault_free) in enumerate(zip(captures, good)):
        if faulty == fault_free:
            continue
        for p, response in enumerate(setup.error_responses(faulty ^ fault_free)):
            response &= lane_mask
            position = total - 1 - (k * setup.length + p)
            while response:
                lane = (response & -response).bit_length() - 1
                change ^= taps_powers[position + lane]
                response &= response - 1
    return change


@dataclass
class Effect:
    fault: tuple
    # Core-mode block: a capture changed, and the signature
    differs: bool
    signature: int
    # Pattern-mode blocks whose signature changes, by PATTERN index
    blocks: list
    # Captures of the blocks' loads that the fault changes
    changed: dict


def traced(setup, program, mode):
    trace = []
    outcome = setup.run(program, mode, setup.good, trace=trace)
    return outcome, list(trace)


def misr_taps(program):
    return next(step.extra for step in program.steps if step.kind == "misr")[0]


def fault_effects(setup, programs, faults, with_blocks=True):
    """Core-mode signature and failing pattern-mode blocks of every fault, from kyupy's captures."""
    good_core, loads = traced(setup, programs[CORE], cores.CORE_MODE)
    if len(loads) != CORE_PATTERNS:
        raise SystemExit(f"{setup.name}: {len(loads)} captures in the core-mode block")
    block_loads = []
    if with_blocks:
        _, block_loads = traced(setup, programs[PATTERN], cores.PATTERN_MODE)
        if len(block_loads) != BLOCKS * BLOCK_PATTERNS:
            raise SystemExit(f"{setup.name}: {len(block_loads)} captures in the pattern-mode blocks")
    core_powers = powers(misr_taps(programs[CORE]), CORE_PATTERNS * setup.length + LANES)
    block_powers = powers(misr_taps(programs[PATTERN]), BLOCK_PATTERNS * setup.length + LANES)
    unique = list(dict.fromkeys(loads + block_loads))
    effects = []
    for fault in faults:
        faulty = dict(zip(unique, setup.netlist.capture(unique, fault)))
        changed = {state: value for state, value in faulty.items() if value != setup.good[state]}
        captured = [faulty[state] for state in loads]
        good = [setup.good[state] for state in loads]
        change = signature_change(setup, captured, good, core_powers)
        blocks = []
        for block in range(BLOCKS if with_blocks else 0):
            part = block_loads[block * BLOCK_PATTERNS:(block + 1) * BLOCK_PATTERNS]
            if signature_change(setup, [faulty[state] for state in part],
                                [setup.good[state] for state in part], block_powers):
                blocks.append(block + 1)
        effects.append(Effect(fault, captured != good, good_core.signature ^ change, blocks, changed))
    return good_core, effects, unique


def coverage_line(setup, good, effects, stored_detected):
    """Core-mode fault coverage, over every fault and over those that the stored patterns detect."""
    detected = [effect for effect in effects if effect.signature != good.signature]
    aliased = sum(effect.differs for effect in effects) - len(detected)
    both = sum(effect.fault[:2] in stored_detected for effect in detected)
    total = len(effects)
    print(f"gen_lbist_cases: {setup.name}: K {CORE_PATTERNS}, L {setup.length}: {len(detected)} of "
          f"{total} faults ({100 * len(detected) / total:.1f}%) change the core-mode signature, "
          f"{both} of the {len(stored_detected)} that the stored patterns detect, {aliased} aliased",
          flush=True)
    return (f"coverage {CORE_PATTERNS} {setup.length} {total} {len(detected)} {len(stored_detected)} "
            f"{both} {aliased}")


def stored_detection(setup, seed, faults):
    """Faults that the stored patterns of the core's case file detect."""
    rng = cores.stored_rng(seed, setup.name)
    loads, _ = cores.draw_loads(setup.core, setup.lengths, rng)
    good = setup.netlist.capture(loads)
    return {fault[:2] for fault in faults if setup.netlist.capture(loads, fault) != good}


def pick_faults(effects, signature, rng):
    """Faults from the fewest to the most failing blocks, and one that changes no capture."""
    detected = sorted((len(effect.blocks), index) for index, effect in enumerate(effects)
                      if effect.blocks and effect.signature != signature)
    chosen = []
    if detected:
        chosen += [detected[0][1], detected[-1][1]]
        middle = [index for _, index in detected[1:-1]]
        chosen += rng.sample(middle, min(len(middle), DETECTED_FAULTS - 2))
    quiet = [index for index, effect in enumerate(effects) if not effect.changed]
    chosen += rng.sample(quiet, min(len(quiet), UNDETECTED_FAULTS))
    return chosen


def header(target, name, compressed, option=""):
    sources = f"dv/cores/{name}.v and dv/cores/{name}_codec.v" if compressed else f"dv/cores/{name}.v"
    return (f"# Generated by make {target} (dv/scripts/gen_lbist_cases.py{option}, kyupy "
            f"{cores.KYUPY_VERSION} on {sources} mapped by dv/cores/map.ys); do not edit")


def core_lines(setup):
    core = setup.core
    lines = [f"core {setup.name}",
             f"wir {core.wir_length} 0 " + " ".join(f"{value:x}" for value in core.opcodes)]
    if setup.compressed:
        lines.append(f"compress {core.compress_opcode:x} {core.init_cycles}")
    lines.append("chains " + " ".join(str(length) for length in [len(setup.lengths)] + setup.lengths))
    lines.append(f"port {setup.width} {core.divide}")
    return lines


def program_lines(number, program, start=None):
    patterns, length, blocks, mask, pulses = lbist_parameters(program)
    if start is None:
        start = next(step.extra for step in program.steps if step.kind == "prpg")[1]
    words = program.words()
    lines = [f"program {number} {PROGRAM_MODES[number]} {program.base_offset} {len(words)}",
             f"lbist {number} {patterns} {length} {blocks} {mask} {pulses} {start:x}"]
    for first in range(0, len(words), 8):
        lines.append("words " + " ".join(f"{word:08x}" for word in words[first:first + 8]))
    return lines


def expect_lines(number, fault_number, outcome, blocks=None):
    verdict = 2 if outcome.fail_count else 1
    lines = [f"expect {number} {fault_number} {verdict} {outcome.fail_count} {outcome.signature:x} "
             f"{outcome.prpg_state:x} {len(outcome.records)}"]
    lines += [f"record {record:x}" for record in outcome.records]
    if blocks is not None:
        lines.append(f"blocks {number} {fault_number}" + "".join(f" {block}" for block in blocks))
    return lines


def table_lines(setup, number, table):
    """Captures of a faulty core that differ from the good table, or of states only it meets."""
    return [f"capture {number} {state:x} {value:x}" for state, value in table.items()
            if setup.good.get(state) != value]


def generate(name, core, netlist_path, out, seed, lanes):
    rng = random.Random(f"{seed}:{name}:lbist")
    setup = Setup(name, core, netlist_path, lanes)
    if setup.compressed:
        cores.check_codec(netlist_path.with_name(f"{name}_codec.v"),
                          random.Random(f"{seed}:{name}:codec"))
    print(f"gen_lbist_cases: {name}: {setup.width} lanes at D = {core.divide}, L = {setup.length} "
          f"for chains of {setup.lengths}", flush=True)
    programs = build_programs(setup, rng)

    # Every fault in the core-mode and the pattern-mode blocks, then a few kept
    faults = setup.netlist.fault_sites()
    stored = stored_detection(setup, seed, faults)
    print(f"gen_lbist_cases: {name}: simulating {len(faults)} stuck-at faults over the blocks",
          flush=True)
    good_core, effects, loads = fault_effects(setup, programs, faults)
    coverage = coverage_line(setup, good_core, effects, stored)
    kept = pick_faults(effects, good_core.signature, random.Random(f"{seed}:{name}:lbist:faults"))
    good = {CORE: good_core}
    for number in (LOC, PATTERN):
        good[number] = setup.run(programs[number], PROGRAM_MODES[number], setup.good)

    # Each kept fault in every program, its table grown from the blocks' loads
    tables = {}
    outcomes = {}
    for number, index in enumerate(kept, 1):
        effect = effects[index]
        tables[number] = {state: setup.good[state] for state in loads} | effect.changed
        for program_number in (CORE, LOC, PATTERN):
            outcomes[program_number, number] = setup.run(
                programs[program_number], PROGRAM_MODES[program_number], tables[number], effect.fault)
        if outcomes[CORE, number].signature != effect.signature:
            raise SystemExit(f"{name}: fault {effect.fault[2]}: the program run gives signature "
                             f"{outcomes[CORE, number].signature:x}, the MISR's linearity "
                             f"{effect.signature:x}")
        blocks = failing_blocks(outcomes[PATTERN, number], good[PATTERN])
        if blocks != effect.blocks:
            raise SystemExit(f"{name}: fault {effect.fault[2]} fails blocks {blocks} in a run, "
                             f"{effect.blocks} by the MISR's linearity")

    # Bit-mode re-run of the first failing block of the kept fault with the fewest
    failing = [number for number, index in enumerate(kept, 1) if effects[index].blocks]
    if not failing:
        raise SystemExit(f"{name}: no kept fault fails a block")
    chosen = failing[0]
    block = effects[kept[chosen - 1]].blocks[0]
    program, start, lead = bit_program(setup, programs[PATTERN], block, rng)
    programs[BIT] = program

    # Its block must start at the state that the pattern-mode run reaches before the block
    prefix = copy.deepcopy(programs[PATTERN])
    cut = [i for i, step in enumerate(prefix.steps) if step.kind == "pattern"][block - 1]
    prefix.steps = prefix.steps[:cut]
    reached = setup.run(prefix, cores.PATTERN_MODE, setup.good).prpg_state
    if reached != step_state(start, PRPG_TAPS, lead):
        raise SystemExit(f"{name}: block {block} starts at PRPG state {reached:x}, stepping gives "
                         f"{step_state(start, PRPG_TAPS, lead):x}")
    fill_expected(program, setup.run(program, cores.BIT_MODE, setup.good))
    good[BIT] = setup.run(program, cores.BIT_MODE, setup.good)
    if good[BIT].fail_count:
        raise SystemExit(f"{name}: the good core fails the bit-mode re-run")

    # The same re-run with a pattern boundary in front of every pattern
    programs[BIT_BOUNDS] = bit_program(setup, programs[PATTERN], block, rng, bounds=True)[0]
    fill_expected(programs[BIT_BOUNDS], good[BIT])
    good[BIT_BOUNDS] = setup.run(programs[BIT_BOUNDS], cores.BIT_MODE, setup.good)
    if good[BIT_BOUNDS].fail_count:
        raise SystemExit(f"{name}: the good core fails the bit-mode re-run with pattern boundaries")

    # Expected signatures of the good core, then the results of every core
    for number in (CORE, LOC, PATTERN):
        fill_expected(programs[number], good[number])
        good[number] = setup.run(programs[number], PROGRAM_MODES[number], setup.good)
        if good[number].fail_count:
            raise SystemExit(f"{name}: the good core fails program {PROGRAM_NAMES[number]}")
    for number, index in enumerate(kept, 1):
        for program_number in (CORE, LOC, PATTERN, BIT, BIT_BOUNDS):
            outcomes[program_number, number] = setup.run(
                programs[program_number], PROGRAM_MODES[program_number], tables[number],
                effects[index].fault)
        bounded = outcomes[BIT_BOUNDS, number]
        if (bounded.signature, bounded.fail_count, bounded.records) != \
                (outcomes[BIT, number].signature, outcomes[BIT, number].fail_count,
                 outcomes[BIT, number].records):
            raise SystemExit(f"{name}: fault {number}: the re-run with pattern boundaries differs")

        # The re-run ends with the block's signature and fails only in a failing block
        outcome = outcomes[BIT, number]
        block_signature = outcomes[PATTERN, number].check_values[block - 1]
        if outcome.signature != block_signature:
            raise SystemExit(f"{name}: fault {number}: the re-run of block {block} ends with "
                             f"signature {outcome.signature:x}, pattern mode with {block_signature:x}")
        if bool(outcome.records) != (block in effects[index].blocks):
            raise SystemExit(f"{name}: fault {number}: {len(outcome.records)} BIT records in block "
                             f"{block}, pattern mode fails {effects[index].blocks}")

    lines = [header("cores", name, setup.compressed)] + core_lines(setup) + [coverage]
    lines += [f"state {state:x} {value:x}" for state, value in setup.good.items()]
    for number, index in enumerate(kept, 1):
        lines.append(f"fault {number} {effects[index].fault[2]}")
        lines += table_lines(setup, number, tables[number])
    for number in (CORE, LOC, PATTERN, BIT, BIT_BOUNDS):
        rerun = number in (BIT, BIT_BOUNDS)
        lines += program_lines(number, programs[number], start if rerun else None)
        if rerun:
            lines.append(f"rerun {number} {PATTERN} {block} {lead}")
        blocks = number == PATTERN
        lines += expect_lines(number, 0, good[number], [] if blocks else None)
        for fault_number, index in enumerate(kept, 1):
            outcome = outcomes[number, fault_number]
            lines += expect_lines(number, fault_number, outcome,
                                  failing_blocks(outcome, good[PATTERN]) if blocks else None)
            print(f"gen_lbist_cases: {name} {PROGRAM_NAMES[number]:7} fault {fault_number}: "
                  f"FAIL_COUNT {outcome.fail_count}, {len(outcome.records)} records"
                  + (f", failing blocks {effects[index].blocks}" if blocks else ""), flush=True)
    print(f"gen_lbist_cases: {name}: bit-mode re-run of block {block} for fault {chosen} "
          f"({effects[kept[chosen - 1]].fault[2]}) from PRPG state {start:x}, {lead} shifts ahead "
          f"of it; {len(setup.good)} states captured", flush=True)

    path = out / f"{name}_lbist.case"
    path.write_text("\n".join(lines) + "\n")
    print(f"gen_lbist_cases: wrote {path}", flush=True)
    return path.name


def generate_all(name, core, netlist_path, out, seed, lanes):
    """Core-mode block with every fault that changes a capture, for the run outside CI."""
    rng = random.Random(f"{seed}:{name}:lbist")
    setup = Setup(name, core, netlist_path, lanes)
    programs = build_programs(setup, rng)
    faults = setup.netlist.fault_sites()
    stored = stored_detection(setup, seed, faults)
    print(f"gen_lbist_cases: {name}: simulating {len(faults)} stuck-at faults over the core-mode "
          f"block", flush=True)
    good, effects, loads = fault_effects(setup, programs, faults, with_blocks=False)
    coverage = coverage_line(setup, good, effects, stored)
    fill_expected(programs[CORE], good)
    good = setup.run(programs[CORE], cores.CORE_MODE, setup.good)

    lines = [header("lbist-faults", name, setup.compressed, " --all-faults")] + core_lines(setup)
    lines += [coverage] + [f"state {state:x} {value:x}" for state, value in setup.good.items()]
    expected = expect_lines(CORE, 0, good)
    checked = 0
    number = 0
    for effect in effects:
        if not effect.differs:
            continue
        number += 1
        lines.append(f"fault {number} {effect.fault[2]}")
        lines += [f"capture {number} {state:x} {value:x}" for state, value in effect.changed.items()]

        # Check the first faults' signatures with a full run of the program
        if checked < CHECKED_FAULTS:
            table = {state: setup.good[state] for state in loads} | effect.changed
            outcome = setup.run(programs[CORE], cores.CORE_MODE, table, effect.fault)
            if outcome.signature != effect.signature:
                raise SystemExit(f"{name}: fault {effect.fault[2]}: signature {outcome.signature:x} "
                                 f"by a run, {effect.signature:x} by the MISR's linearity")
            checked += 1
        verdict = 2 if effect.signature != good.signature else 1
        expected.append(f"expect {CORE} {number} {verdict} {int(verdict == 2)} {effect.signature:x} "
                        f"{good.prpg_state:x} 0")
    lines += program_lines(CORE, programs[CORE]) + expected
    path = out / f"{name}_lbist.case"
    path.write_text("\n".join(lines) + "\n")
    print(f"gen_lbist_cases: wrote {path} with {number} faults that change a capture, {checked} "
          f"of them also run in full", flush=True)
    return path.name


def main():
    global CORE_PATTERNS
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlists", required=True, help="folder of the mapped netlists")
    parser.add_argument("--out", required=True, help="folder of the case files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--all-faults", action="store_true",
                        help="the core-mode block with every fault that changes a capture")
    parser.add_argument("--core-patterns", type=int, default=CORE_PATTERNS,
                        help="patterns K of the core-mode block")
    parser.add_argument("cores", nargs="*", default=list(cores.CORES))
    args = parser.parse_args()
    if not 1 <= args.core_patterns < 1 << 24:
        print(f"gen_lbist_cases: K = {args.core_patterns} is out of range", file=sys.stderr)
        return 1
    CORE_PATTERNS = args.core_patterns

    lanes = phase_lanes(phase_table())
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = []
    for name in args.cores:
        if name not in cores.CORES:
            print(f"gen_lbist_cases: unknown core {name}", file=sys.stderr)
            return 1
        netlist = Path(args.netlists) / f"{name}.v"
        if not netlist.is_file():
            print(f"gen_lbist_cases: no mapped netlist {netlist}", file=sys.stderr)
            return 1
        make = generate_all if args.all_faults else generate
        names.append(make(name, cores.CORES[name], netlist, out, args.seed, lanes))
    target = "lbist-faults" if args.all_faults else "cores"
    index = [f"# Generated by make {target} (dv/scripts/gen_lbist_cases.py); do not edit"]
    index += [f"case {name}" for name in names]
    (out / "lbist.txt").write_text("\n".join(index) + "\n")
    print(f"gen_lbist_cases: {len(names)} cores in {out / 'lbist.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
