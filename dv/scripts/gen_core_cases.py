#!/usr/bin/env python3
"""Test cases of the gate-level scan cores from kyupy."""

import argparse
import copy
import importlib.metadata
import random
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
from kyupy import logic, verilog
from kyupy import sim as sim_ops
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

# Gate library of dv/cores/gates_map.v in kyupy's cell notation
GATES = TechLib(r"""
BUF   input(A)     output(Y) Y=BUF1(A)     ;
INV   input(A)     output(Y) Y=INV1(A)     ;
AND2  input(A,B)   output(Y) Y=AND2(A,B)   ;
NAND2 input(A,B)   output(Y) Y=NAND2(A,B)  ;
OR2   input(A,B)   output(Y) Y=OR2(A,B)    ;
NOR2  input(A,B)   output(Y) Y=NOR2(A,B)   ;
XOR2  input(A,B)   output(Y) Y=XOR2(A,B)   ;
XNOR2 input(A,B)   output(Y) Y=XNOR2(A,B)  ;
MUX2  input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
DFF   input(D,CK)  output(Q) Q=DFF(D,CK)   ;
""")

CORE_MODE, PATTERN_MODE, BIT_MODE = 0, 1, 2
MODE_NAMES = ("core", "pattern", "bit")
ALL_MODES = (CORE_MODE, PATTERN_MODE, BIT_MODE)
MASK64 = (1 << 64) - 1
KYUPY_VERSION = importlib.metadata.version("kyupy")
STATE_BITS = 128
CLOCK = "clk_i"


@dataclass
class Core:
    wir_length: int
    # EXTEST, serial INTEST and parallel INTEST opcodes; BYPASS is zero
    opcodes: tuple
    wir_divide: int
    divide: int
    base_offset: int
    patterns: int
    # Wrapper chains, each from its scan output (lane bit 0) to its scan input
    chains: tuple
    # Compressed INTEST opcode, zero for a core without a decompressor
    compress_opcode: int = 0
    init_cycles: int = 0


CORES = {
    "sgi_core_alu": Core(
        wir_length=3,
        opcodes=(0b110, 0b011, 0b101),
        wir_divide=3,
        divide=2,
        base_offset=4,
        patterns=12,
        chains=(
            "zero_o acc_q[7:0] flag_q[1:0] carry_i",
            "carry_o a_q[7:0] op_i[0]",
            "b_q[7:0] op_i[1]",
        ),
    ),
    "sgi_core_crc": Core(
        wir_length=4,
        opcodes=(0b0110, 0b1100, 0b1001),
        wir_divide=2,
        divide=3,
        base_offset=8,
        patterns=10,
        chains=(
            "match_o crc_o[1:0] crc_q[15:0]",
            "hold_q[3:0] count_q[4:0] match_q data_i[3:0] en_i",
        ),
    ),
    "sgi_core_mac": Core(
        wir_length=5,
        opcodes=(0b00111, 0b11000, 0b10110),
        wir_divide=4,
        divide=4,
        base_offset=12,
        patterns=12,
        chains=(
            "sign_o acc_q[9:4] negate_i",
            "overflow_o acc_q[3:0] overflow_q",
            "x_q[3:0] clear_i",
            "y_q[3:0]",
        ),
    ),
    "sgi_core_comp": Core(
        wir_length=4,
        opcodes=(0b0011, 0b0101, 0b1010),
        wir_divide=3,
        divide=2,
        base_offset=20,
        patterns=12,
        chains=(
            "zero_o acc_q[7:0] flag_q[4:0] amount_q[2:0] op_i[0]",
            "carry_o operand_q[7:0] count_q[4:0] history_q[3:0]",
            "match_o rotate_q[7:0] limit_q[4:0] history_q[7:4]",
            "odd_o mask_q[7:0] sig_q[7:0] op_i[1]",
        ),
        compress_opcode=0b1100,
        init_cycles=4,
    ),
}

DETECTED_FAULTS = 5
UNDETECTED_FAULTS = 2
# Detected faults drawn for a bit-mode run, apart from the ones above
SAMPLE_FAULTS = 25

# Decompressor control bits of dcmp_o, and WPI lanes of a compressed load
UPDATE, ENABLE = 1, 2
CHANNELS = 3
DECOMPRESSOR_BITS = 12
COMPRESSED_CHAINS = 4
# Random states and inputs on which the mapped codec must match the model
CODEC_SAMPLES = 4096

# Decompressor next state: the state bits that feed each bit, and the injected channel
NEXT_STATE = ((11,), (0,), (1,), (2,), (3, 11), (4,), (5, 11), (6,), (7,), (8,), (9,), (10, 11))
INJECTORS = {0: 0, 4: 1, 8: 2}
# Phase shifter output of each chain
PHASE_TAPS = ((0, 5, 9), (1, 6, 11), (2, 7, 10), (3, 4, 8))


def parity(value, taps):
    result = 0
    for tap in taps:
        result ^= (value >> tap) & 1
    return result


def next_state(state, channels):
    """Decompressor state after one shift with ENABLE high."""
    result = 0
    for index, taps in enumerate(NEXT_STATE):
        value = parity(state, taps)
        if index in INJECTORS:
            value ^= (channels >> INJECTORS[index]) & 1
        result |= value << index
    return result


def phases(state):
    """Phase shifter outputs, bit i for chain i."""
    return sum(parity(state, taps) << chain for chain, taps in enumerate(PHASE_TAPS))


def compact(outputs):
    """Compactor lanes from the scan outputs of the four chains."""
    return sum((outputs[lane] ^ outputs[3]) << lane for lane in range(CHANNELS))


def decompress(data, lengths):
    """Flat chain state after a load from state zero: chain i keeps its last phase bits."""
    state = 0
    streams = [[] for _ in lengths]
    for channels in data:
        outputs = phases(state)
        for chain, stream in enumerate(streams):
            stream.append((outputs >> chain) & 1)
        state = next_state(state, channels)
    return flatten([stream[len(stream) - length:] for stream, length in zip(streams, lengths)])


def expand(names):
    """Bit names of a chain description, in its order."""
    bits = []
    for word in names.split():
        if "[" in word and ":" in word:
            base, bounds = word[:-1].split("[")
            high, low = (int(value) for value in bounds.split(":"))
            step = -1 if high >= low else 1
            bits += [f"{base}[{i}]" for i in range(high, low + step, step)]
        else:
            bits.append(word)
    return bits


@dataclass
class Cell:
    name: str
    # input, output or flop
    kind: str
    s_index: int


class Mapped:
    """A mapped netlist in kyupy, its flops simulated as pseudo inputs and outputs."""

    def __init__(self, path):
        self.path = path
        self.circuit = verilog.load(str(path), tlib=GATES)
        self.circuit.resolve_tlib_cells(GATES)
        self.places = self.place_names()
        self.remove_dangling()
        self.sim = None

    def remove_dangling(self):
        """Remove nets that nothing reads.

        The simulator schedules a net only after all of its readers, so a
        net with an unread alias would never be computed.
        """
        keep = list(self.circuit.io_nodes) + [n for n in self.circuit.nodes if "dff" in n.kind.lower()]
        unread = [n for n in self.circuit.forks.values() if not any(self.lines_of(n.outs))]
        for fork in unread:
            if fork.circuit is not None:
                self.circuit.remove_dangling_nodes(fork, keep=keep)

    @staticmethod
    def lines_of(lines):
        return [line for line in lines if line is not None]

    def check_schedule(self):
        """Every input that an operation uses must be computed before it."""
        single = {int(sim_ops.BUF1), int(sim_ops.INV1)}
        computed = {self.sim.zero_idx}
        computed |= {int(self.sim.ppi_offset + i) for i in range(len(self.circuit.s_nodes))}
        for op in self.sim.ops:
            inputs = op[2:3] if int(op[0]) in single else op[2:6]
            for line in inputs:
                if int(line) not in computed:
                    raise SystemExit(f"{self.path}: line {int(line)} is read before it is computed")
            computed.add(int(op[1]))

    def place_names(self):
        """Every name under which a port or a flop output can be listed."""
        places = {}
        for node in self.circuit.io_nodes:
            places[node.name] = ("output" if len(node.ins) > 0 else "input", node)
        for node in self.circuit.s_nodes:
            if "dff" not in node.kind.lower():
                continue
            # The flop's Q net and every net assigned from it
            pending = [line.reader for line in self.lines_of(node.outs)]
            while pending:
                fork = pending.pop()
                if fork.kind != "__fork__":
                    continue
                places.setdefault(fork.name, ("flop", node))
                pending += [line.reader for line in self.lines_of(fork.outs)]
        return places

    def simulate(self, values, fault=None):
        """One clock: values of the s nodes, one column per simulation, to flop D and output values."""
        count = values.shape[1]
        if self.sim is None or self.sim.sims != count:
            self.sim = LogicSim(self.circuit, sims=count, m=2)
            self.check_schedule()
        self.sim.s[0] = logic.mv_to_bp(values)
        self.sim.s_to_c()
        if fault is None:
            self.sim.c_prop()
        else:
            self.sim.c_prop(fault_line=fault[0], fault_model=fault[1])
        self.sim.c_to_s()
        return logic.bp_to_mv(self.sim.s[1])[:, :count]


class Netlist(Mapped):
    """A mapped core with its wrapper cells in flat chain order."""

    def __init__(self, path, core):
        super().__init__(path)
        s_index = {node: i for i, node in enumerate(self.circuit.s_nodes)}
        self.chain_lengths = []
        self.cells = []
        for chain in core.chains:
            bits = expand(chain)
            self.chain_lengths.append(len(bits))
            for name in bits:
                if name not in self.places:
                    raise SystemExit(f"{path}: no input, output or flop named {name}")
                kind, node = self.places[name]
                self.cells.append(Cell(name, kind, s_index[node]))
        # Every flop and every port but the clock sits in exactly one chain place
        names = [cell.name for cell in self.cells]
        if len(set(names)) != len(names):
            raise SystemExit(f"{path}: a name is listed twice in the chains")
        flops = [n for n in self.circuit.s_nodes if "dff" in n.kind.lower()]
        used = {cell.s_index for cell in self.cells if cell.kind == "flop"}
        if len(used) != len(flops) or len(used) != len(names) - sum(c.kind != "flop" for c in self.cells):
            raise SystemExit(f"{path}: {len(flops)} flops, {len(used)} of them in the chains once")
        ports = {n.name for n in self.circuit.io_nodes} - {CLOCK}
        if not ports <= set(names):
            raise SystemExit(f"{path}: ports {sorted(ports - set(names))} are in no chain")
        if len(self.cells) > STATE_BITS:
            raise SystemExit(f"{path}: {len(self.cells)} wrapper cells, at most {STATE_BITS}")

    def fault_sites(self):
        """Lines that the simulator computes: each gives a stuck-at-0 and a stuck-at-1 fault."""
        self.sim = LogicSim(self.circuit, sims=1, m=2)
        self.check_schedule()
        faults = []
        for index in sorted({int(line) for line in self.sim.ops[:, 1]}):
            line = self.circuit.lines[index]
            site = f"{line.driver.name}->{line.reader.name}"
            faults += [(index, 0, f"{site}/sa0"), (index, 1, f"{site}/sa1")]
        return faults

    def capture(self, loads, fault=None):
        """Captured wrapper cells for every loaded state: flops and outputs capture, inputs hold."""
        count = len(loads)
        values = np.zeros((len(self.circuit.s_nodes), count), dtype=np.uint8)
        for p, load in enumerate(loads):
            for bit, cell in enumerate(self.cells):
                if cell.kind != "output":
                    values[cell.s_index, p] = logic.ONE if (load >> bit) & 1 else logic.ZERO
        results = self.simulate(values, fault)
        captured = []
        for p, load in enumerate(loads):
            state = 0
            for bit, cell in enumerate(self.cells):
                if cell.kind == "input":
                    value = (load >> bit) & 1
                else:
                    value = int(results[cell.s_index, p]) & 1
                state |= value << bit
            captured.append(state)
        return captured


class Codec(Mapped):
    """The mapped decompressor and compactor of a compressed core, by its port names."""

    def __init__(self, path):
        super().__init__(path)
        self.s_index = {node: i for i, node in enumerate(self.circuit.s_nodes)}
        self.state = self.bus("state_q", DECOMPRESSOR_BITS, "flop")
        flops = [n for n in self.circuit.s_nodes if "dff" in n.kind.lower()]
        if len(set(self.state)) != len(flops):
            raise SystemExit(f"{path}: {len(flops)} flops, {len(set(self.state))} of them in state_q")
        self.inputs = {"chan_i": self.bus("chan_i", CHANNELS, "input"),
                       "scan_i": self.bus("scan_i", COMPRESSED_CHAINS, "input")}
        for name in ("update_i", "enable_i", "shift_i", "capture_i"):
            self.inputs[name] = [self.port(name, "input")]
        self.outputs = {"phase_o": self.bus("phase_o", COMPRESSED_CHAINS, "output"),
                        "compact_o": self.bus("compact_o", CHANNELS, "output")}

    def port(self, name, kind):
        if name not in self.places or self.places[name][0] != kind:
            raise SystemExit(f"{self.path}: no {kind} named {name}")
        return self.s_index[self.places[name][1]]

    def bus(self, name, width, kind):
        return [self.port(f"{name}[{i}]", kind) for i in range(width)]

    def evaluate(self, draws):
        """Next state_q, phase_o and compact_o of each draw of state and inputs."""
        values = np.zeros((len(self.circuit.s_nodes), len(draws)), dtype=np.uint8)
        for column, draw in enumerate(draws):
            for name, indices in [("state_q", self.state)] + list(self.inputs.items()):
                for bit, index in enumerate(indices):
                    values[index, column] = logic.ONE if (draw[name] >> bit) & 1 else logic.ZERO
        results = self.simulate(values)

        def word(indices, column):
            return sum((int(results[index, column]) & 1) << bit for bit, index in enumerate(indices))

        seen = []
        for column in range(len(draws)):
            outcome = {"state_q": word(self.state, column)}
            outcome.update({name: word(indices, column) for name, indices in self.outputs.items()})
            seen.append(outcome)
        return seen


def model_codec(draw):
    """The model's next state and outputs for one draw; shift and capture are never both high."""
    state = draw["state_q"]
    if draw["shift_i"] and draw["enable_i"]:
        state = next_state(state, draw["chan_i"])
    elif draw["capture_i"] and draw["update_i"]:
        state = 0
    scan = draw["scan_i"]
    return {"state_q": state, "phase_o": phases(draw["state_q"]),
            "compact_o": compact([(scan >> chain) & 1 for chain in range(COMPRESSED_CHAINS)])}


def check_codec(path, rng):
    """Compare the mapped codec with the model on random states and inputs; stop at a mismatch."""
    codec = Codec(path)
    draws = []
    for _ in range(CODEC_SAMPLES):
        # Shift or capture clock, or neither; the two together are not specified
        shift, capture = rng.choice(((0, 0), (1, 0), (0, 1)))
        draws.append({"state_q": rng.getrandbits(DECOMPRESSOR_BITS), "chan_i": rng.getrandbits(CHANNELS),
                      "update_i": rng.getrandbits(1), "enable_i": rng.getrandbits(1),
                      "shift_i": shift, "capture_i": capture,
                      "scan_i": rng.getrandbits(COMPRESSED_CHAINS)})
    mismatches = {}
    for draw, seen in zip(draws, codec.evaluate(draws)):
        expected = model_codec(draw)
        for signal in expected:
            if seen[signal] != expected[signal]:
                mismatches.setdefault(signal, []).append((draw, expected[signal], seen[signal]))
    if mismatches:
        for signal, cases in mismatches.items():
            draw, expected, seen = cases[0]
            inputs = " ".join(f"{name}={value:x}" for name, value in draw.items())
            print(f"gen_core_cases: {path.name}: {signal} differs in {len(cases)} of {len(draws)} "
                  f"draws, first at {inputs}: model {expected:x}, netlist {seen:x}", file=sys.stderr)
        raise SystemExit(f"{path}: mismatch against the decompressor model in {', '.join(mismatches)}")
    print(f"gen_core_cases: {path.name}: next state_q, phase_o and compact_o match the model "
          f"in {len(draws)} random draws", flush=True)


@dataclass
class Step:
    kind: str
    operand: int = 0
    extra: tuple = ()
    # SHIFT: lanes, count, streamed stimulus or fill, expected data, RSP, MASK mode
    width: int = 1
    stim: list = None
    fill: int = -1
    expect: list = None
    rsp: bool = False
    mask: int = 0
    # Parallel scan shift or capture of the core
    scan: bool = False
    value: int = 0
    # SHIFT: stimulus from the PRPG; capture: OCC pulses, zero for a WRCK capture
    prpg: bool = False
    pulses: int = 0


class Program:
    """Steps of a scan program, then its word image."""

    def __init__(self, base_offset):
        self.base_offset = base_offset
        self.steps = []
        self.recent = []

    def timed(self, cycles):
        # Keep every eight consecutive steps at 32 cycles or more, so decode keeps up
        while len(self.recent) >= 7 and sum(self.recent[-7:]) + cycles < 32:
            self.steps.append(Step("idle", 8))
            self.recent.append(8)
        self.recent.append(cycles)

    def port(self, width, parallel, divide):
        self.steps.append(Step("port", (width - 1) | (parallel << 5) | ((divide - 1) << 8)))

    def select(self, value):
        self.steps.append(Step("select", value))

    def dcmp(self, level, follow):
        self.steps.append(Step("dcmp", level | follow << 8))

    def shift(self, width, divide, stim=None, fill=-1, count=0, rsp=False, expect=False, scan=True,
              mask=0, prpg=False):
        count = len(stim) if stim is not None else count
        self.timed(count * divide)
        step = Step("shift", width=width, stim=stim, fill=fill, rsp=rsp, scan=scan, mask=mask,
                    prpg=prpg)
        step.expect = [0] * count if expect else None
        step.value = count
        self.steps.append(step)
        return step

    def capture(self, divide):
        self.timed(divide)
        self.steps.append(Step("capture", scan=True))

    def static_mask(self, lanes):
        self.steps.append(Step("mask", value=lanes))

    def prpg(self, taps, seed):
        self.steps.append(Step("prpg", extra=(taps, seed)))

    def lbist(self, width, divide, patterns, length, mask=0, pulses=0, spacing=0, window=0):
        """Block of patterns from the PRPG; pulses 0 captures through WRCK, 1 to 4 at speed."""
        capture = window if pulses else divide
        self.timed((patterns + 1) * length * divide + patterns * capture)
        operand = mask | (pulses > 0) << 3 | (max(pulses, 1) - 1) << 5 | spacing << 8
        self.steps.append(Step("lbist", operand, extra=(patterns, length, window), width=width,
                               mask=mask, scan=True, pulses=pulses, value=divide))

    def update(self, divide):
        self.timed(2 * divide)
        self.steps.append(Step("update"))

    def pattern(self, index):
        self.steps.append(Step("pattern", index))

    def misr(self, taps, seed):
        self.steps.append(Step("misr", extra=(taps, seed)))

    def check(self):
        self.steps.append(Step("check"))

    def end(self):
        self.steps.append(Step("end"))

    def words(self):
        opcodes = {"port": 0x01, "select": 0x02, "mask": 0x03, "dcmp": 0x04, "prpg": 0x05,
                   "shift": 0x10, "capture": 0x11, "update": 0x12, "idle": 0x14,
                   "lbist": 0x16, "pattern": 0x20, "misr": 0x30, "check": 0x31, "end": 0x3F}
        words = []
        pattern_words = []
        for step in self.steps:
            opcode = opcodes[step.kind]
            if step.kind == "shift":
                operand = ((step.fill >= 0) | ((step.expect is not None) << 1) | (step.mask << 2)
                           | (step.rsp << 4) | (step.prpg << 6))
                words += [opcode << 24 | operand, step.value]
                if step.fill >= 0:
                    words.append(step.fill)
                words += pack_records(step)
            elif step.kind == "pattern":
                pattern_words.append(len(words))
                words += [opcode << 24 | step.operand, 0]
            elif step.kind in ("misr", "prpg"):
                taps, seed = step.extra
                words += [opcode << 24, taps & 0xFFFF_FFFF, taps >> 32, seed & 0xFFFF_FFFF, seed >> 32]
            elif step.kind == "lbist":
                words += [opcode << 24 | step.operand] + list(step.extra)
            elif step.kind == "mask":
                words += [opcode << 24, step.value]
            elif step.kind == "check":
                words += [opcode << 24, step.value & 0xFFFF_FFFF, step.value >> 32]
            else:
                words.append(opcode << 24 | step.operand)

        # Line count of each pattern, up to the line of the next PATTERN or END
        def line(index):
            return (self.base_offset // 4 + index) // 4

        ends = pattern_words[1:] + [len(words) - 1]
        for start, stop in zip(pattern_words, ends):
            words[start + 1] = line(stop) - line(start) + 1
        return words


def pack_records(step):
    """Shift records back to back: stimulus, then expected data, W bits each."""
    bits = []
    for cycle in range(step.value):
        if step.fill < 0 and not step.prpg:
            bits += [(step.stim[cycle] >> lane) & 1 for lane in range(step.width)]
        if step.expect is not None:
            bits += [(step.expect[cycle] >> lane) & 1 for lane in range(step.width)]
    words = [0] * ((len(bits) + 31) // 32)
    for position, bit in enumerate(bits):
        words[position // 32] |= bit << (position % 32)
    return words


@dataclass
class Outcome:
    signature: int
    fail_count: int
    records: list
    responses: list
    check_values: list
    prpg_state: int = 0


class Chains:
    """Wrapper chains on parallel lanes: lane i shifts chain i."""

    def __init__(self, lengths):
        self.lengths = lengths
        self.chains = [[0] * length for length in lengths]

    def response(self):
        return sum(chain[0] << lane for lane, chain in enumerate(self.chains))

    def shift(self, stimulus, control):
        for lane, chain in enumerate(self.chains):
            chain.pop(0)
            chain.append((stimulus >> lane) & 1)

    def capture(self, function, control):
        self.chains = unflatten(function(flatten(self.chains)), self.lengths)


class CompressedChains(Chains):
    """The same chains behind the decompressor and compactor, in compressed INTEST."""

    def __init__(self, lengths):
        super().__init__(lengths)
        self.state = 0

    def response(self):
        return compact([chain[0] for chain in self.chains])

    def shift(self, stimulus, control):
        super().shift(phases(self.state), control)
        if control & ENABLE:
            self.state = next_state(self.state, stimulus)

    def capture(self, function, control):
        super().capture(function, control)
        if control & UPDATE:
            self.state = 0


def prpg_step(state, taps):
    """One PRPG step: s <- (s << 1) xor (s[63] ? taps : 0)."""
    return ((state << 1) & MASK64) ^ (taps if state >> 63 else 0)


def block_steps(step):
    """The SHIFT and capture steps that an LBIST block stands for."""
    patterns, length, window = step.extra
    capture = Step("atspeed", extra=(window,), scan=True, pulses=step.pulses) if step.pulses \
        else Step("capture", scan=True)
    for p in range(patterns + 1):
        yield Step("shift", width=step.width, rsp=p > 0, mask=step.mask, scan=True, prpg=True,
                   value=length)
        if p < patterns:
            yield capture


def run(program, lengths, capture, mode, scan=None, lanes=None):
    """Run the scan steps against the wrapper chains, with the MISR and compare of the interface.

    lanes gives the phase shifter's 32 lanes of a PRPG state, for programs
    that shift from the PRPG.
    """
    chains = Chains(lengths) if scan is None else scan
    level = follow = 0
    signature = taps = seed = 0
    prpg_state = prpg_taps = 0
    static = 0
    fail_count = 0
    pattern = 0
    records = []
    responses = []
    check_values = []

    def execute(step):
        nonlocal level, follow, signature, taps, seed, prpg_state, prpg_taps, static, fail_count
        nonlocal pattern
        if step.kind == "pattern":
            pattern = step.operand
        elif step.kind == "misr":
            taps, seed = step.extra
            signature = seed
        elif step.kind == "prpg":
            prpg_taps, prpg_state = step.extra
        elif step.kind == "mask":
            static = step.value
        elif step.kind == "dcmp":
            level = step.operand & 0xF
            follow = step.operand >> 8
        elif step.kind == "lbist":
            for inner in block_steps(step):
                execute(inner)
        elif step.kind == "shift" and step.scan:
            # Lanes that enter the MISR and the compare
            lane_mask = (1 << step.width) - 1
            if step.mask == 1:
                lane_mask &= ~static
            elif step.mask == 3:
                lane_mask = 0
            elif step.mask != 0:
                raise SystemExit(f"MASK mode {step.mask} is not modelled")
            for cycle in range(step.value):
                response = chains.response()
                if step.rsp:
                    responses.append(response)
                    feedback = taps if signature >> 63 else 0
                    signature = ((signature << 1) & MASK64) ^ feedback ^ (response & lane_mask)
                    if mode == BIT_MODE and step.expect is not None:
                        failing = (response ^ step.expect[cycle]) & lane_mask
                        if failing:
                            fail_count += 1
                            records.append(pattern | 2 << 28 | cycle << 32 | failing << 64
                                           | response << 96)
                if step.prpg:
                    if lanes is None:
                        raise SystemExit("a PRPG shift without the phase shifter table")
                    stimulus = lanes(prpg_state) & ((1 << step.width) - 1)
                    prpg_state = prpg_step(prpg_state, prpg_taps)
                else:
                    stimulus = step.fill if step.fill >= 0 else step.stim[cycle]
                chains.shift(stimulus, level)
        elif step.kind == "capture":
            chains.capture(capture, level | follow)
        elif step.kind == "atspeed":
            for _ in range(step.pulses):
                chains.capture(capture, level | follow)
        elif step.kind == "check":
            check_values.append(signature)
            if signature != step.value:
                fail_count += 1
                if mode == PATTERN_MODE:
                    records.append(pattern | 1 << 28 | signature << 64)
            if mode == PATTERN_MODE:
                signature = seed

    for step in program.steps:
        execute(step)
    return Outcome(signature, fail_count, records, responses, check_values, prpg_state)


def flatten(chains):
    """Flat state: chains in order, bit 0 of each chain first."""
    state = 0
    bit = 0
    for chain in chains:
        for value in chain:
            state |= value << bit
            bit += 1
    return state


def unflatten(state, lengths):
    chains = []
    bit = 0
    for length in lengths:
        chains.append([(state >> (bit + i)) & 1 for i in range(length)])
        bit += length
    return chains


def stimulus(load, lengths, depth, rng):
    """Shift cycles that leave a state in the chains: short chains get random padding first."""
    chains = unflatten(load, lengths)
    cycles = []
    for cycle in range(depth):
        value = 0
        for lane, length in enumerate(lengths):
            index = cycle - (depth - length)
            bit = chains[lane][index] if index >= 0 else rng.getrandbits(1)
            value |= bit << lane
        cycles.append(value)
    return cycles


def pattern_index(p):
    """PATTERN operand of a pattern: counted from one, since zero means before any pattern."""
    return p + 1


def start_program(core, opcode, width, rng):
    """WIR load of an opcode, bit 0 first, then the parallel port and the MISR."""
    program = Program(core.base_offset)
    program.port(1, 0, core.wir_divide)
    program.select(1)
    program.shift(1, core.wir_divide, stim=[(opcode >> i) & 1 for i in range(core.wir_length)],
                  scan=False)
    program.update(core.wir_divide)
    program.select(0)
    program.port(width, 1, core.divide)
    program.misr(rng.getrandbits(64) | 1, rng.getrandbits(64))
    return program


def build_program(core, lengths, loads, mode, rng):
    """Parallel INTEST opcode, then the patterns in the layout of the resolution."""
    width = len(lengths)
    depth = max(lengths)
    program = start_program(core, core.opcodes[2], width, rng)

    # Core mode unloads each pattern while the next one loads
    fill = rng.getrandbits(width)
    for p, load in enumerate(loads):
        program.pattern(pattern_index(p))
        rsp = mode == CORE_MODE and p > 0
        program.shift(width, core.divide, stim=stimulus(load, lengths, depth, rng), rsp=rsp)
        program.capture(core.divide)
        if mode != CORE_MODE or p == len(loads) - 1:
            program.shift(width, core.divide, fill=fill, count=depth, rsp=True,
                          expect=mode == BIT_MODE)
        if mode == PATTERN_MODE:
            program.check()
    if mode != PATTERN_MODE:
        program.check()
    program.end()
    return program


def build_compressed_program(core, lengths, channel_data, mode, rng):
    """Compressed INTEST opcode, then loads through the decompressor in the resolution's layout.

    Every load unloads the capture before it, so the PATTERN of load p
    carries p, the index under which capture p - 1 fails, and a last
    PATTERN unloads the last capture.
    """
    depth = max(lengths)
    program = start_program(core, core.compress_opcode, CHANNELS, rng)
    program.dcmp(ENABLE, UPDATE)

    # Load, then the initialization cycles, whose responses are bits of this load
    fill = rng.getrandbits(CHANNELS)
    for p, data in enumerate(channel_data):
        program.pattern(p)
        unload = p > 0
        program.shift(CHANNELS, core.divide, stim=data[:depth], rsp=unload,
                      expect=unload and mode == BIT_MODE)
        if unload and mode == PATTERN_MODE:
            program.check()
        if core.init_cycles > 0:
            program.shift(CHANNELS, core.divide, stim=data[depth:], rsp=True, mask=3)
        program.capture(core.divide)

    # Unload the last capture
    program.pattern(len(channel_data))
    program.shift(CHANNELS, core.divide, fill=fill, count=depth, rsp=True, expect=mode == BIT_MODE)
    program.check()
    program.end()
    return program


def fill_expected(program, good):
    """Expected data and CHECK values from the run of the fault-free core."""
    responses = iter(good.responses)
    checks = iter(good.check_values)
    for step in program.steps:
        if step.kind == "shift" and step.rsp:
            values = [next(responses) for _ in range(step.value)]
            if step.expect is not None:
                step.expect = values
        elif step.kind == "check":
            step.value = next(checks)


def pick_faults(faults, effects, good, rng):
    """Detected faults from the fewest to the most failing patterns, and a few undetected ones."""
    detected = []
    undetected = []
    for fault, captured in zip(faults, effects):
        failing = [p for p, (a, b) in enumerate(zip(captured, good)) if a != b]
        (detected if failing else undetected).append((len(failing), fault, captured))
    detected.sort(key=lambda item: item[0])
    chosen = []
    if detected:
        chosen += [detected[0], detected[-1]]
        middle = detected[1:-1]
        chosen += rng.sample(middle, min(len(middle), DETECTED_FAULTS - 2))
    chosen.sort(key=lambda item: item[0])
    chosen += rng.sample(undetected, min(len(undetected), UNDETECTED_FAULTS))
    return chosen, detected, len(undetected)


def sample_faults(detected, chosen, rng):
    """A draw of detected faults that are not kept already, in fault list order."""
    kept = {item[1] for item in chosen}
    rest = [item for item in detected if item[1] not in kept]
    if len(rest) < SAMPLE_FAULTS:
        raise SystemExit(f"{len(rest)} detected faults left, the sample needs {SAMPLE_FAULTS}")
    sample = rng.sample(rest, SAMPLE_FAULTS)
    return sorted(sample, key=lambda item: (item[1][0], item[1][1]))


def check_loads(name, lengths, loads, channel_data):
    """Shift each load's channel data into the chains as a program run does, and compare."""
    for p, (load, data) in enumerate(zip(loads, channel_data)):
        chains = CompressedChains(lengths)
        for channels in data:
            chains.shift(channels, ENABLE)
        if flatten(chains.chains) != load:
            raise SystemExit(f"{name}: pattern {p} shifts in {flatten(chains.chains):x}, the model "
                             f"expands it into {load:x}")


def lookup(table, name, number):
    """Capture function of a program run: a state that kyupy did not simulate stops generation."""
    def capture(state):
        if state not in table:
            raise SystemExit(f"{name}: program {number} captures state {state:x}, which kyupy did not "
                             f"simulate")
        return table[state]
    return capture


def compressed_programs(name, core, netlist, lengths, loads, good, channel_data, rng):
    """Programs 0 to 4 of a compressed core and the fault-free captures of program 4's own loads."""
    programs = []
    for mode in ALL_MODES:
        program = build_compressed_program(core, lengths, channel_data, mode, rng)
        programs.append((mode, program, lambda: CompressedChains(lengths), True))
    programs.append((CORE_MODE, build_program(core, lengths, loads, CORE_MODE, rng),
                     lambda: Chains(lengths), True))

    # Program 0 without its DCMP, filled in from program 0's own good run
    table = dict(zip(loads, good))
    outcome = run(programs[0][1], lengths, lookup(table, name, 0), CORE_MODE, CompressedChains(lengths))
    fill_expected(programs[0][1], outcome)
    program = copy.deepcopy(programs[0][1])
    program.steps = [step for step in program.steps if step.kind != "dcmp"]
    # Its CHECK keeps program 0's signature, so the fault-free run must fail
    programs.append((CORE_MODE, program, lambda: CompressedChains(lengths), False))

    # Find its loads with ENABLE and UPDATE low, then capture those with kyupy
    states = []

    def record(state):
        states.append(state)
        return state

    run(program, lengths, record, CORE_MODE, CompressedChains(lengths))
    extra = [state for state in dict.fromkeys(states) if state not in table]
    extra_good = netlist.capture(extra) if extra else []
    print(f"gen_core_cases: {name}: program 4 without DCMP: {len(set(states))} distinct loads, "
          f"{len(extra)} of them new", flush=True)
    return programs, list(zip(extra, extra_good))


def draw_loads(core, lengths, rng):
    """Distinct loaded states, or channel data that the decompressor expands into them."""
    total = sum(lengths)
    depth = max(lengths)
    loads = []
    channel_data = []
    while len(loads) < core.patterns:
        if core.compress_opcode != 0:
            data = [rng.getrandbits(CHANNELS) for _ in range(depth + core.init_cycles)]
            load = decompress(data, lengths)
        else:
            load = rng.getrandbits(total)
        if load not in loads:
            loads.append(load)
            if core.compress_opcode != 0:
                channel_data.append(data)
    return loads, channel_data


def stored_rng(seed, name):
    """Random stream of a core's stored patterns and programs."""
    return random.Random(f"{seed}:{name}")


def generate(name, core, netlist_path, out, seed, all_faults=False):
    rng = stored_rng(seed, name)
    netlist = Netlist(netlist_path, core)
    lengths = netlist.chain_lengths
    compressed = core.compress_opcode != 0
    print(f"gen_core_cases: {name}: {len(netlist.cells)} wrapper cells in chains of {lengths}",
          flush=True)
    if compressed:
        if len(lengths) != COMPRESSED_CHAINS:
            raise SystemExit(f"{name}: {len(lengths)} chains, the decompressor drives {COMPRESSED_CHAINS}")
        check_codec(netlist_path.with_name(f"{name}_codec.v"), random.Random(f"{seed}:{name}:codec"))

    loads, channel_data = draw_loads(core, lengths, rng)
    if compressed:
        check_loads(name, lengths, loads, channel_data)
    good = netlist.capture(loads)

    # Simulate every stuck-at fault, then keep a few
    faults = netlist.fault_sites()
    print(f"gen_core_cases: {name}: simulating {len(faults)} stuck-at faults over "
          f"{len(loads)} patterns", flush=True)
    effects = [netlist.capture(loads, fault) for fault in faults]
    chosen, detected, undetected = pick_faults(faults, effects, good, rng)

    # Kept faults run in every resolution, the others in bit mode only
    if all_faults:
        runs = [(item, (BIT_MODE,)) for item in sorted(detected, key=lambda item: item[1][:2])]
        print(f"gen_core_cases: {name}: {len(detected)} faults detected, {undetected} undetected; "
              f"writing every detected fault for bit mode", flush=True)
    else:
        sample = sample_faults(detected, chosen, random.Random(f"{seed}:{name}:sample"))
        runs = [(item, ALL_MODES) for item in chosen] + [(item, (BIT_MODE,)) for item in sample]
        print(f"gen_core_cases: {name}: {len(detected)} faults detected, {undetected} undetected; "
              f"keeping {len(chosen)} in every resolution and {len(sample)} in bit mode",
              flush=True)

    # Programs: one per resolution, and for a compressed core the bypass and the one without DCMP
    if compressed:
        programs, extra = compressed_programs(name, core, netlist, lengths, loads, good, channel_data, rng)
    else:
        programs = [(mode, build_program(core, lengths, loads, mode, rng), lambda: Chains(lengths),
                     True) for mode in ALL_MODES]
        extra = []

    target = "faults" if all_faults else "cores"
    option = " --all-faults" if all_faults else ""
    sources = f"dv/cores/{name}.v and dv/cores/{name}_codec.v" if compressed else f"dv/cores/{name}.v"
    lines = [
        f"# Generated by make {target} (dv/scripts/gen_core_cases.py{option}, kyupy {KYUPY_VERSION} "
        f"on {sources} mapped by dv/cores/map.ys); do not edit",
        f"core {name}",
        f"wir {core.wir_length} 0 " + " ".join(f"{value:x}" for value in core.opcodes),
    ]
    if compressed:
        lines.append(f"compress {core.compress_opcode:x} {core.init_cycles}")
    lines.append("chains " + " ".join(str(length) for length in [len(lengths)] + lengths))
    for p, (load, captured) in enumerate(zip(loads, good)):
        lines.append(f"pattern {p} {pattern_index(p)} {load:x} {captured:x}")
    lines += [f"extra {state:x} {captured:x}" for state, captured in extra]
    tables = [(good, ALL_MODES, [])]
    for number, ((failing, fault, captured), modes) in enumerate(runs, 1):
        mode_text = "".join(str(mode) for mode in modes)
        lines.append(f"fault {number} {int(failing > 0)} {failing} {mode_text} {fault[2]}")
        changed = [p for p, (faulty, fault_free) in enumerate(zip(captured, good))
                   if faulty != fault_free]
        lines += [f"capture {number} {p} {captured[p]:x}" for p in changed]
        tables.append((captured, modes, changed))

    # Results of each program for the good and each faulty core
    for number_program, (mode, program, make_scan, fill) in enumerate(programs):
        table = dict(zip(loads, good)) | dict(extra)
        if fill:
            outcome = run(program, lengths, lookup(table, name, number_program), mode, make_scan())
            fill_expected(program, outcome)
        words = program.words()
        lines.append(f"program {number_program} {core.base_offset} {len(words)}")
        for start in range(0, len(words), 8):
            lines.append("words " + " ".join(f"{word:08x}" for word in words[start:start + 8]))
        faulty = failed = records = 0
        for number, (captured, modes, changed) in enumerate(tables):
            if mode not in modes or (number > 0 and number_program not in ALL_MODES):
                continue
            table = dict(zip(loads, captured)) | dict(extra)
            outcome = run(program, lengths, lookup(table, name, number_program), mode, make_scan())
            verdict = 2 if outcome.fail_count else 1
            if number == 0 and verdict != (2 if number_program == 4 else 1):
                raise SystemExit(f"{name}: the fault-free core ends program {number_program} with "
                                 f"verdict {verdict}")
            lines.append(f"expect {number_program} {number} {verdict} {outcome.fail_count} "
                         f"{outcome.signature:x} {len(outcome.records)}")
            lines += [f"record {record:x}" for record in outcome.records]
            failing_patterns = sorted({record & 0xFFFFFF for record in outcome.records})

            # Bit mode must fail exactly the patterns whose capture kyupy changed
            if mode == BIT_MODE and failing_patterns != [pattern_index(p) for p in changed]:
                raise SystemExit(f"{name}: fault {number} fails patterns {failing_patterns} in bit "
                                 f"mode, kyupy changes the capture of {changed}")
            if number > 0:
                faulty += 1
                failed += verdict == 2
                records += len(outcome.records)
            if number > 0 and not all_faults:
                print(f"gen_core_cases: {name} {MODE_NAMES[mode]:7} fault {number}: "
                      f"FAIL_COUNT {outcome.fail_count}, failing patterns {failing_patterns}",
                      flush=True)
        if number_program > 2:
            print(f"gen_core_cases: {name} program {number_program}: verdict {verdict}, FAIL_COUNT "
                  f"{outcome.fail_count}", flush=True)
        if all_faults and faulty > 0:
            print(f"gen_core_cases: {name} {MODE_NAMES[mode]:7} {failed} of {faulty} "
                  f"faulty cores fail, {records} fail records", flush=True)

    path = out / f"{name}.case"
    path.write_text("\n".join(lines) + "\n")
    print(f"gen_core_cases: wrote {path}", flush=True)
    return path.name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlists", required=True, help="folder of the mapped netlists")
    parser.add_argument("--out", required=True, help="folder of the case files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--all-faults", action="store_true",
                        help="every detected fault in bit mode, instead of the kept ones and the sample")
    parser.add_argument("cores", nargs="*", default=list(CORES))
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = []
    for name in args.cores:
        if name not in CORES:
            print(f"gen_core_cases: unknown core {name}", file=sys.stderr)
            return 1
        netlist = Path(args.netlists) / f"{name}.v"
        if not netlist.is_file():
            print(f"gen_core_cases: no mapped netlist {netlist}", file=sys.stderr)
            return 1
        names.append(generate(name, CORES[name], netlist, out, args.seed, args.all_faults))
    target = "faults" if args.all_faults else "cores"
    index = [f"# Generated by make {target} (dv/scripts/gen_core_cases.py); do not edit"]
    index += [f"case {name}" for name in names]
    (out / "cores.txt").write_text("\n".join(index) + "\n")
    print(f"gen_core_cases: {len(names)} cores in {out / 'cores.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
