# Sweetgum-IST

Sweetgum-IST is an in-system structural test controller for sixteen
IEEE 1500-wrapped cores. Software sets up a channel through an APB4 register
target and starts it from a queue or at a timer value. The block fetches the
channel's scan program over a 128-bit AXI4 manager into an on-chip ring,
interprets it, and drives the core's wrapper on a schedule that memory
timing cannot move. Responses are compacted in a MISR or compared bit by
bit, and results come back in registers, through one interrupt and in a fail
log in memory.

This is release 1.6 of the block. Its ID register reads 0x53474916, and
the release number is in the register's MAJOR and MINOR fields. Release 1.1
added the control of compressed cores, whose wrappers hold a linear
decompressor and an XOR compactor. Release 1.2 added the dispatch of memory
BIST engines through the same wrappers: a program starts an engine, waits
for it with POLL, judges its status and collects its repair data to the
log in memory. Release 1.3 adds a CRC-32 check of each program before it
runs: a channel with CRC checking on reads its whole program in a new state,
VERIFY, that holds no power weight and touches no core, compares it with
PROG_CRC, and checks the run's own reading again at END. Release 1.4
protects every line of the prefetch rings with a SECDED code: a flipped bit
in a stored line is corrected and counted, and an uncorrectable line never
reaches the interpreter and ends its job with ECC_ERROR. Release 1.5 adds a
self-test of each channel's compare datapath: with MODE.SELF_TEST set, a job
runs an ordinary program with the wrapper port looped back inside the block,
without touching the core, so that software can check sampling, MISR,
compare, fail records and the log against an answer it computes itself.
With release 1.5 every item of the later hardware work of the requirements
is built and tested at the top level: the decompressor interface, memory
BIST dispatch, the program CRC check, ring ECC and the compare self-test.
Release 1.6 adds a logic BIST pattern source: each channel's port engine
holds a 64-bit PRPG with programmable taps and a fixed phase shifter over
its 32 lanes, a SHIFT can take its stimulus from it, and one LBIST
instruction runs a block of pseudo-random patterns with WRCK or at-speed
captures from four program words, so a long logic BIST test costs no
memory bandwidth and runs in the same job as stored top-up patterns.

```
              APB4                                   AXI4 (128-bit)
               |                                  AR/R |     | AW/W/B
        +------+------+      +-----------+     +-------+--+  |
        |  sgi_regs   |----->| sgi_sched |     | sgi_fetch|  |
        | host target |<-----| timer,    |     | axi_rd + |  |
        |  irq_o      |      | admission |     | prefetch |  |
        +------+------+      +-----+-----+     +----+-----+  |
               |                   | admit/dispatch  | lines  |
               |     +-------------+-----------------+--+     |
               |     |  sgi_chan x16                    |     |
               +---->|  sgi_iso    lifecycle, PRM       |     |
                     |  sgi_interp decode, records, CRC |     |
                     |  sgi_wport  strobes and POLL     |     |
                     |  sgi_prpg   PRPG, phase shifter  |     |
                     |  sgi_lbist  LBIST expansion      |     |
                     |  sgi_capseq OCC handshake        |  +--+----------+
                     |  sgi_cmp + sgi_misr  verdict  ---+->| sgi_faillog |
                     +---+--------------+-----------+---+  +-------------+
                         |              |           |
                   IEEE 1500 wrapper   OCC         PRM
                   and dcmp_o
```

## Features

- APB4 target with one wait state, a global page and one page per channel,
  and one level interrupt with per-channel cause bits.
- Queued, timed and periodic starts from a 64-bit timer, a waiting set
  ordered by priority and age, and head-only admission against a power
  budget.
- AXI4 read manager with 16 outstanding bursts of up to 256 bytes, 4 KB
  splitting, and out-of-order, interleaved return across IDs. Four of the
  read IDs are a reserve for first fills and CRC passes, which running
  channels never take.
- 16 KB of prefetch RAM in four striped banks, one 1 KB ring per channel,
  reordered into program order, with every job's reads discarded on exit.
- One interpreter and port engine per channel: serial WSI/WSO or up to 32
  parallel lanes, WRCK divides 2 to 16, WIR opcodes from the program, and
  pattern boundaries as the only legal wait points, where a late step waits
  instead of underrunning. A pattern's release is held only while its lines
  are still on their way from the ring or its decode is behind the decode
  budget of the specification, so a program within that budget whose lines
  reach the interpreter in time runs without a boundary wait, apart from the
  one case of a hold at the front of the lines that the specification gives
  under Delivery figures.
- At-speed capture through a four-phase OCC handshake, launch-off-shift or
  launch-off-capture, one to four pulses.
- 64-bit MISR per channel with programmable taps and per-bit X masking, and
  core, pattern and bit resolution.
- Fail log written over AXI4 to a memory ring, capped per channel. Its fail
  records are always an exact prefix of the failures, and DATA records are
  still logged after a dropped fail record.
- Quiesce and isolate handshakes with the power and reset manager, timeouts
  on every wait, and aborts that assert wrapper reset within a few cycles.
- Decompressor control for compressed cores: four `dcmp_o` bits per channel,
  set by the program's DCMP instruction from the next step on, with
  capture-follow bits that are high over every CAPTURE and at-speed capture,
  gated by isolation like the strobes and cleared by an abort.
- Memory BIST dispatch: a POLL instruction that repeats a capture, a shift
  of a fill value and an optional update, compares 32 response bits under
  a mask after a fixed decision gap, and ends the job with POLL_TIMEOUT at
  its attempt limit; a COLLECT flag on SHIFT that packs every response bit
  into 64-bit DATA records of the log, never dropped for rate, because the
  shift holds WRCK at a period boundary while the channel's staging is
  full; POLL_ATTEMPTS, POLL_RESP and HOLD_COUNT per channel.
- Program CRC check: with MODE.CRC_EN set, a pass in the state VERIFY reads
  the whole program through the channel's ring into a CRC unit that takes
  a line per cycle, before the job is admitted, and a mismatch ends the job
  with CRC_ERROR before any handshake or strobe. The run checks its own
  reading again at END, which must be the last word, so a program changed
  between the pass and the run yields no verdict. A timed job verifies
  VERIFY_LEAD cycles ahead of its preparation, and the specification bounds
  the pass time. PROG_CRC, VERIFY_LEAD and CRC_RESULT per channel.
- Ring ECC: a Hsiao (72,64) code on each 64-bit half of every ring line,
  with the check bits in a RAM beside each bank, encoded and checked
  without adding a cycle to the fetch path. A corrected line is counted and
  posts ECC_CORRECTED with the job's outcome. An uncorrectable line stops
  its channel's reads and aborts the job with ECC_ERROR before any of its
  words is decoded. Global counters of corrected and uncorrectable lines,
  the latest event (bank, row, syndromes), and ECC_INJECT, which flips one
  or two bits of one codeword in a channel's next written line so that
  software can check the mechanism at key-on.
- Compare datapath self-test: a job with MODE.SELF_TEST set is scheduled,
  admitted (its weight may be zero), fetched and run as any other, but
  makes no PRM handshake and no OCC request, keeps WRSTN asserted and every
  strobe and `dcmp_o` low at the pins, and samples as its response the
  stimulus that the port engine drove in the same shift period (WSI, or
  the W lanes of WPI). Its verdict, FAIL_COUNT, signature and fail records
  are therefore known in advance, and a stuck compare lane, a wrong mask,
  a broken MISR tap or a lost record shows as a difference, while the core
  stays in mission mode.
- Logic BIST pattern source: a 64-bit PRPG per channel with programmable
  taps, loaded in order with the steps by the PRPG instruction and readable
  as one state through PRPG_LO and PRPG_HI, and a fixed phase shifter that
  makes each of the 32 lanes the XOR of three PRPG bits, chosen so that no
  lane repeats another within 4,096 shift cycles. A SHIFT with the PRPG
  source streams only its expected data and masks. LBIST runs K patterns of
  L shift cycles with a WRCK or at-speed LOC capture, exactly as the SHIFTs
  and captures it stands for, with no data words and no gap, and the three
  resolutions judge it as any other pattern: a signature per job, a PATTERN
  record per failing block, or a bit-mode re-run of a block from its
  computed PRPG state.

The specification is [doc/interface.rst](doc/interface.rst), the C register
header is [include/sgi_regs.h](include/sgi_regs.h), and open points are in
[doc/known_issues.rst](doc/known_issues.rst).

## Using it

```
make lint test elab coverage formal mutants   # the checks CI runs
make model              # Murphi models of the read protocol
make synth pnr gate     # synthesis, layout, equivalence and gate-level runs
make faults             # every kyupy-detected fault of the gate-level cores
make lbist-faults       # logic BIST fault coverage of the gate-level cores
make selftest-faults    # deliberate compare faults against the self-test's answer
```

`make test` runs every test of `dv/tests/tests.list` in parallel and ends
with a line `N passed, N failed`. CI (`.ci/run`) runs the six checks of the
first line, with `make formal` started beside the other five. The commands
of the simulator, the synthesis and layout tools and the equivalence
checker live in [tools/](tools/README.rst), which also gives their
versions. `make synth`, `make pnr` and `make gate` need `FLOW_HOME` set to
the `flow` folder of OpenROAD-flow-scripts.

## Measured results

Every figure below was measured on the machine that runs CI (8 cores) by
the make target named with it.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Sustained delivery, 8 channels, 16 lanes, WRCK = clk/2, read latency 100 to 300 | 100% of the programmed rate over 20,000 cycles, no pause inside a pattern | at least 95% | `make test` (`top_delivery`) |
| Delivery of running channels while eight more make their first fills | 100% | at least 95% | `make test` (`top_r2_fill_starve`) |
| Delivery of the eight channels of `top_delivery` beside four channels verifying long programs | 100%, no pause inside a pattern | at least 95% | `make test` (`top_crc_delivery`) |
| Uncorrectable ring line in RUN to WRSTN asserted | 4 cycles after the line's RAM read, no shift period of that line at the pins | at most 64 cycles (abort latency) | `make test` (`top_ecc_double`) |
| Single-bit errors in random stored lines of running jobs | pins, verdict, signature and fail log as without errors; every corrected line counted | corrected, counted | `make test` (`top_ecc_single`, `top_ecc_banks`) |
| Two periodic weight-8 jobs under a budget of 10, one verifying a 562-line program each period | both ran at every START_TIME in 3 periods, the pass ending 1,493 to 1,750 cycles inside its bound | every occurrence runs | `make test` (`top_crc_budget`) |
| First fill and pass beside twelve channels running above the bus rate | fill 666 cycles (bound 1,601), pass of 647 lines 3,629 cycles (bound 9,527); running channels held at most 12 read IDs | within the specification's bound | `make test` (`top_crc_reserve`) |
| Start timing | first strobe at START_STAMP + 4 in every job and seed | fixed, T_START = 4 | `make test` (every `top_` test) |
| Abort latency, ABORT write or timeout to WRSTN asserted | 1 cycle, worst seen | at most 64 cycles | `make test` |
| Repair data of four 4,096-bit registers collected together at 32 lanes and WRCK = clk/2, beside a failing bit-mode scan, with the log's write channel held back | every register in memory exactly as the engine model's, no DATA record lost; the collect hold held WRCK for 805 to 811 cycles per channel, equal to HOLD_COUNT | no record lost | `make test` (`top_bist_collect_load`) |
| Delivery of the seven channels of `top_delivery` beside one channel running logic BIST blocks | 100% on each of the seven channels over 20,000 cycles, every shift cycle of the blocks on the eighth | at least 95% | `make test` (`top_lbist_delivery`) |
| Length of LBIST blocks without COLLECT, WRCK and at-speed LOC captures, D = 2, 3, 4, 5, 7 and 16 | (K + 1) × L × D + K × C cycles exactly in every block, 6 cycles for the shortest (K = 1, L = 1, D = 2) with no gap | exactly the cycles of its sequence | `make test` (`top_lbist_timing`, `chanpath_lbist`) |
| Collecting LBIST block under a 600-cycle WREADY stall | 572 cycles of sequence plus 451 held cycles, HOLD_COUNT 451, all 120 DATA records logged | no record lost, hold counted | `make test` (`top_lbist_collect_hold`) |
| PRPG_LO then PRPG_HI read while the PRPG steps | 333 pairs, each one state of the PRPG sequence | one state per pair | `make test` (`top_prpg_torn_read`) |
| Tests | 461 of the 461 tests of the list pass, among them the 59 unit and top-level tests of the logic BIST (32 at the top level, 8 of them on the gate-level cores), the 38 of the compare self-test, the 56 of the ring ECC, the 13 of the release holds and the 16 of the first fill against the dispatch; every top-level test also checks that every burst asked for before a dispatch has returned by then | all | `make test` |
| Deliberate faults of the compare datapath (a compare lane stuck at match, mask bits stuck at masked and at unmasked, MISR taps stuck at 0 and at 1, dropped bit and PATTERN records), each applied to a copy of the design | all 7 change the known answer of `top_selftest_known_answer` (records, signature or FAIL_COUNT) | every fault shows | `make selftest-faults` |
| RTL line and branch coverage | 100% of 2,999 lines and 100% of 905 branches after 13 listed exclusions (8 of them functions that run only at elaboration, in the CRC unit and the ECC encoder); every cover bin hit, the five corner cases of the requirements, the decompressor control bins, the POLL, collect hold and record pair bins, the VERIFY entries, exits and same-cycle pairs, the ring ECC bins, the self-test bins and the 24 logic BIST bins among them; every one of the 461 tests passes in the coverage build | 90%, every bin | `make coverage` |
| Invariants proved on the small build | 3 of 3, unbounded (4 proofs) | 3 | `make formal` |
| Mutants killed | 103 of 111, 6 proved equivalent (M006, M022, M037, M088, M090, M103) by unbounded proofs, 2 waived with their reasons (M031, M042), none surviving; the twelve rows drawn from the lines of release 1.6, the four drawn from the lines of the release holds and the four drawn from the lines of the first fill all killed or proved; M002, M008, M015 and M030 left the table when their lines were removed | all killed or proved, at most 2 waived | `make mutants` |
| Gate-level core faults, every fault kyupy detects, bit mode, the compressed core among them | 4240 of 4240 report the failing patterns, shift positions and lanes that kyupy predicts, on the RTL of release 1.5 | every detected fault | `make faults` |
| Logic BIST fault coverage of the gate-level cores, core-mode block of 256 patterns | `sgi_core_alu` 99.6% (1,239 of 1,244 faults), `sgi_core_crc` 88.4% (610 of 690), `sgi_core_mac` 100% (1,120 of 1,120), `sgi_core_comp` 98.6% (2,180 of 2,210); every signature at the top level as the independent generator predicts, on the release 1.6 RTL before its interpreter and port engine were split into submodules | every fault as predicted | `make lbist-faults` |
| Read protocol models (the message model and the pipeline model, with the read-ID reserve, the commit after the last beat's RAM write and the stop at an uncorrectable line) | no error in either model, 2,376,996 and 851,004 states | no error | `make model` |
| Synthesis of the full build at 3125 ps, slow corner, with 80 ps setup uncertainty and the port delays, drives and loads of the SDC | 766,939 cells, 8 RAM macros (4 data, 4 check-bit); worst slack +0.6 ps in the estimate (a decompressor output), +256.4 ps in the path report | no negative slack | `make synth` |
| Layout of the small top (`top`: two channels of four lanes), both corners | 163,472 cells, 21,349 um2, 47.8% utilization, no macro; worst setup +88.3 ps (WC), worst hold +13.1 ps (BC); every net routed, no router DRC violation, every endpoint not tied to a constant timed at min and max, every port with a minimum and a maximum delay; routed netlist equivalent to the RTL | no negative slack, equivalent | `make pnr` |
| Layout of the fetch path at full size (`fetch`), both corners | 104,244 cells, 12,234 um2, 49.5% utilization, 8 RAM macros (4 data, 4 check-bit) placed with their halos and on the power grid; worst setup +184.1 ps (WC), worst hold +0.6 ps (BC); every net routed, no router DRC violation, every endpoint not tied to a constant timed at min and max, every port with a minimum and a maximum delay; routed netlist equivalent to the RTL | no negative slack, equivalent | `make pnr` |
| Layout of one full-size channel (`chan`: channel 5, 32 lanes), both corners | 55,098 cells, 7,000 um2, 51.6% utilization, no macro; worst setup +89.1 ps (WC), worst hold +16.3 ps (BC); every net routed, no router DRC violation, every endpoint not tied to a constant timed at min and max, every port with a minimum and a maximum delay; routed netlist equivalent to the RTL | no negative slack, equivalent | `make pnr` |
| Synthesized netlists from unknown state | every control output known in reset and after it, in the full build and in each layout block, the fetch path's ECC pulses and event flags among them; `main_path` passes on the full build's netlist | known, passes | `make gate` |

The gate-level core fault figure (`make faults`) and the deliberate
compare faults (`make selftest-faults`) were measured on the RTL of release
1.5, and the logic BIST fault coverage before the interpreter and the port
engine were split into submodules, a change meant to keep every cycle at
the ports and after which every test passes. Every other figure is of the
current RTL of release 1.6.

`make pnr` lays out three blocks from one layout configuration and one SDC
file: the small top at reduced size, and the fetch path with its eight RAM
macros and one channel, both at full size. The full top is not laid out. At
about 770,000 cells it is far past 40,000 cells, the size above which a
design is laid out at reduced size or unit by unit, and `make synth`
synthesizes and times it instead. The register file, scheduler and fail log
are therefore laid out only at the small build's size. Every unit of the
design is in the small top, and the fetch path and the channel are also
laid out whole at full size. From a clean checkout, `make synth` took about
3 minutes and `make pnr` about 9 minutes on 8 threads, and `make gate` then
passed on the netlists that `make synth` and `make pnr` leave. Each target
fails when a figure misses its target. Every port of each block has a
minimum and a maximum delay, a drive and a load, and the WRCK loop budget
of the interface specification, as the implementation document lists. The
ports between units are timed only against per-port budgets, as the known
issues describe.

The synthesis and layout figures are in
[doc/implementation.rst](doc/implementation.rst).
