==============
Implementation
==============

Sweetgum-IST is implemented on the ASAP7 PDK with one system clock,
``clk_i``, at 320 MHz (3125 ps). Synthesis is timed at the slow corner (WC).
The layout is timed at the slow and the fast corner (WC and BC) after
routing. Every step reads the same constraints (``syn/sgi.sdc``) and the
same layout settings (``syn/config.mk``), which hold only
OpenROAD-flow-scripts variables and OpenROAD hooks. The commands of the
synthesis, layout, simulation and equivalence tools are in ``tools/``,
whose README gives their versions.

Blocks
======

``make synth`` synthesizes and times the full build (``rtl/sgi.f``). At
about 770,000 cells the full build is far past 40,000 cells, the size above
which a design is laid out at reduced size or unit by unit. ``make pnr``
therefore lays out three blocks instead, the small top at reduced size and
two units at full size, each from the same configuration and constraints.
The variable ``SGI_BLOCK`` of ``syn/config.mk`` selects the block.

========= =============== ============================= ====================
Block     Top module      Sources                       Contains
========= =============== ============================= ====================
``full``  ``sgi_top``     ``rtl/sgi.f``                 The full build, for
                                                        ``make synth`` only
``top``   ``sgi_top``     ``rtl/sgi_small.f``           The small build: two
                                                        channels of four
                                                        lanes, rings in
                                                        flip-flops, no macro
``fetch`` ``sgi_fetch``   ``rtl/sgi.f``                 The full fetch path:
                                                        read manager,
                                                        sixteen rings, the
                                                        four
                                                        ``fakeram_256x128``
                                                        data macros and the
                                                        four
                                                        ``fakeram7_256x32``
                                                        check-bit macros
``chan``  ``sgi_chan``    ``rtl/sgi.f``,                One full-size
          (``CHANNEL`` 5) ``VERILOG_TOP_PARAMS``        channel: 32 lanes
                                                        and the full queue
                                                        depths
========= =============== ============================= ====================

The channel block is tied to channel 5 through its ``CHANNEL`` parameter,
as ``sgi_top`` ties each instance to its index, so that its fail records
carry a real channel number. The units outside these blocks (register
file, scheduler and fail log) are laid out only as part of the small top.

The flow repairs hold to a slack of 20 ps (``HOLD_SLACK_MARGIN``), because
its last repair runs on global-route wires and the detailed route makes
some short paths faster. The macros of the fetch block are placed by the
flow's macro placer with a halo of 2 um (``MACRO_PLACE_HALO``). The power
grid reaches them on M4 and M5. After the grid is built,
``syn/check_pdn.tcl`` checks that every shape of both supply nets is
connected, and it stops the flow otherwise. At the end,
``syn/report_final.tcl`` writes the worst setup and hold slack of each
corner and the libraries that each corner was read with, counts the cells
that reach into a macro halo, and lists every timing endpoint (register
data and asynchronous pins, outputs) that has no setup or no hold check.
Endpoints driven by a tie cell have no path and are only counted. It also
writes the worst minimum and maximum paths of ``wrck_o``, of the wrapper
responses and of the other wrapper outputs at each corner into
``6_wrapper_paths.rpt``.

Running the flow
================

You need ``FLOW_HOME`` set to the OpenROAD-flow-scripts ``flow`` folder.
Each target stops with an error when its check fails. A netlist is
synthesized again only after a change of the RTL, a file list, the
constraints, the layout settings or the make include files and Tcl hooks
of ``tools/``.

============ ================================================================
Target       What it does
============ ================================================================
``synth``    Synthesizes the full build at WC into ``build/synth``. It
             takes the worst slack over every path of the synthesis
             estimate and of the path report (``synth_paths.txt``), and it
             fails on a negative slack, on a slack that is not a number, on
             a report without a path, on an estimate timed at another period
             than the 3125 ps of ``CLOCK_PERIOD_PS``, when the synthesis
             exits with a non-zero status, when the netlist lacks one of
             its eight RAM macros, or when the constraints that it read
             hold a timing exception, derate, clock latency or case
             analysis (``TIMING_EXCEPTIONS`` of the Makefile) or run
             constraints from elsewhere (``source``, ``read_sdc``,
             ``eval``, ``uplevel``).
``pnr``      For each of the three blocks, synthesizes the block into
             ``build/pnr/BLOCK/synth`` and prints its synthesis slack, runs
             the flow to the end in ``build/pnr/BLOCK/flow``, proves the
             routed netlist equal to the RTL in ``build/pnr/BLOCK/eq`` and
             checks the result (``syn/check_layout.py``). A failed block
             does not stop the next one. It ends with one result line per
             block and fails if any block failed. A negative slack before
             layout does not stop it, because the routed timing at both
             corners is its check.
``gate``     Simulates the synthesized netlists with the PDK's cell models,
             with every register unknown at the start. The reset check
             runs on the full build and on each layout block, then the
             top-level test named by ``GATE_TEST`` runs on the full build.
             A run passes when it exits with status 0, reports
             ``TEST PASSED`` and has no ``TEST FAILED`` or ``ERROR`` line.
============ ================================================================

The blocks of ``pnr`` and ``gate`` (``LAYOUT_BLOCKS``), the layout
settings (``LAYOUT_CONFIG``), the macro counts, the clock period and
uncertainties that the checks expect, and the list of timing exceptions
are fixed in the Makefile and taken neither from the environment nor
from the command line, so that ``make pnr`` always lays out and judges
every block alike; ``make pnr-block`` lays out one. Both targets
stop at once when a block is not one that the layout settings lay out. A
block passes ``make pnr`` only if all of these hold:

* every net with two or more pins is routed, and the router reports no
  DRC violation, counted or not counted, and leaves its violation report
  empty;
* the worst setup and hold slack is not negative at either corner, no
  setup or hold violation is left, the corner report names no other
  corner, the flow's own final report names both corners, and its worst
  paths name only the WC and BC corners and agree with the worst slacks of
  the corners;
* the layout is timed at the corners WC and BC alone, WC with the slow
  (SS) cell libraries and BC with the fast (FF) ones, of the same kinds,
  and with the same macro libraries, as ``syn/report_final.tcl`` writes
  them from the corner settings of the flow;
* every endpoint that is not tied to a constant has a setup and a hold
  check;
* every input but the clock has a minimum and a maximum input delay, and
  every output a minimum and a maximum output delay, each on ``clk_i``,
  given with ``-min`` and ``-max`` on both edges, in the constraints in
  force at the end of the flow;
* ``clk_i`` is the only primary clock, at the 3125 ps of
  ``CLOCK_PERIOD_PS``, and each ``wrck_o`` port has a generated WRCK clock
  of its own, divided by 2 from the ``clk_i`` port;
* every clock has a setup uncertainty of 80 ps and a hold uncertainty of
  40 ps (``CLOCK_SETUP_UNCERTAINTY_PS``, ``CLOCK_HOLD_UNCERTAINTY_PS``);
* the constraints in force hold no command other than those of clocks,
  clock uncertainty, propagated clocks, port delays, drives, input
  transitions and loads, so no timing exception, derate, latency or case
  analysis;
* every figure the check reads from the flow's metrics is a finite number,
  and the corner report gives each slack once;
* the block places exactly its RAM macros (eight in ``fetch``, none in the
  others), with no cell inside a macro halo;
* the routed netlist is proved equal to the RTL, within the checker's time
  and memory budgets.

The constraints themselves stop the synthesis when a wrapper port group of
``sgi_top`` or ``sgi_chan`` matches no port, or when two WRCK registers
would share one clock name. The result line of a block reads as follows::

  pnr: chan: pass, 55,098 cells, 7,000 um2, utilization 51.6%, 0 macros,
  setup +89.1 ps (WC), hold +16.3 ps (BC), DRC 0, unrouted 0, equivalence pass

You can change these make variables:

================= ======================== ================================
Variable          Default                  Use
================= ======================== ================================
``LAYOUT_BLOCK``  ``top``                  Block of ``make pnr-block``,
                                           which lays out one block
``GATE_F``        ``dv/gate/gate.f``       Testbench file list of the
                                           full build in ``gate``
``GATE_TEST``     ``main_path``            Top-level test of ``gate``
``JOBS``          ``nproc``                Threads of the flow
================= ======================== ================================

Constraints
===========

One SDC file constrains every block. It names no port of one block alone,
so that each block gets every constraint that applies to it. Loads are in
fF and delays in ps, and every input and output delay is given against
``clk_i``.

===================== ========================================================
Item                  Constraint
===================== ========================================================
``clk_i``             3125 ps
Clock uncertainty     80 ps for setup (40 ps of PLL jitter and 40 ps of
                      skew), 40 ps for hold (skew only, because hold launches
                      and captures on one edge), on ``clk_i`` and every WRCK.
                      Synthesis times ideal clocks and cannot see the skew.
                      After clock tree synthesis the skew is timed as well,
                      and the 40 ps stay as margin for the variation between
                      launch and capture branches.
WRCK                  Generated clock, ``clk_i`` divided by 2, the fastest
                      divide, on the output pin of each register ``wrck_q``
                      (``wrck[c]`` in the small top, ``wrck`` in the
                      channel). The ``wrck_o`` port is timed as data against
                      ``clk_i``.
Wrapper outputs       Output delay of 2500 ps maximum and 0 ps minimum, so
(``wrck_o``,          that each leaves within 625 ps of the ``clk_i`` edge.
``wrstn_o``, strobes, This is the controller's part of the WRCK loop budget
``wsi_o``, ``wpi_o``) of the interface specification (WRCK phases). Load 20
and ``dcmp_o``        fF, the first repeated segment of a route to a core
                      (about 100 um of wire) and the repeater's input.
Wrapper inputs        Input delay of 2125 ps maximum (the controller's
(``wso_i``,           output part and the wrapper's part of the loop) and
``wpo_i``)            0 ps minimum, because the response can change as soon
                      as WRCK falls. Input transition 80 ps, the edge of the
                      last repeater of the route back from the core.
OCC                   Input delay of 1250 ps maximum (40%) and 156 ps
                      minimum (5%), output delay of 1250 ps maximum (40%)
                      and 0 ps minimum. Load 20 fF and input transition
                      80 ps, because the clock controllers sit at the cores.
APB, PRM              Input and output delays as OCC. Inputs driven by
                      ``BUFx2_ASAP7_75t_R``, as slow control paths of the
                      SoC. Load 10 fF, a route of about 50 um and a few pins.
AXI read and write    Input and output delays as OCC. Inputs driven by
                      ``BUFx4_ASAP7_75t_R``, the port buffers of the
                      interconnect. Load 10 fF.
``irq_o``             Output delays as OCC, load 10 fF.
``rst_ni``            Input delays as OCC. Driven by ``BUFx4_ASAP7_75t_R``,
                      the end of the SoC's reset tree (in the fetch and
                      channel blocks, the buffers behind the reset
                      synchronizer of ``sgi_top``, whose tree the small top
                      times after layout).
Ports between units   Input delay of 1250 ps maximum (40%) and 0 ps minimum,
(fetch and channel    output delay as OCC. The minimum is 0 because the unit
blocks)               on the other side drives the port from a register with
                      a minimum output delay of 0. Inputs driven by
                      ``BUFx2_ASAP7_75t_R``, a small cell of the unit on the
                      other side, and load 10 fF.
Exceptions            None
===================== ========================================================

The reset is not buffered before layout, so the synthesis path report times
register data pins and outputs only. The recovery and removal checks of the
reset are timed after layout, at both corners. In the fetch and channel
blocks the reset input drives the registers directly, so its 40% input
delay applies to their recovery checks.

Results
=======

The figures below were measured with the targets named in the last
column. The slack targets are the specification's: no negative setup or
hold slack at 3125 ps.

Full build
----------

One run of ``make synth`` from a clean checkout took about 3 min of wall
time. It meets the clock in both reports.

=========================================== ======================== =========
Figure                                      Value                    Target
=========================================== ======================== =========
Cells                                       766,939                  ``synth``
Cell area                                   122,466 um2, 46% in      ``synth``
                                            registers
Flip-flops                                  175,984                  ``synth``
RAM macros (``fakeram_256x128``)            4                        ``synth``
RAM macros (``fakeram7_256x32``)            4                        ``synth``
Worst setup slack, synthesis estimate       +0.6 ps                  ``synth``
Worst setup slack, path report              +256.4 ps                ``synth``
=========================================== ======================== =========

The path report estimates wires from the area. The estimate counts the
delay of the clock tree that it expects at the launching registers, so the
wrapper and decompressor outputs, which must leave within 625 ps of the
``clk_i`` edge, are its worst paths. Its worst paths, and the worst
endpoint of the path report, are these:

=========== ==================================== ================================================= ========= =========
Report      Start                                End                                               Slack     Target
=========== ==================================== ================================================= ========= =========
Estimate    ``u_wport.u_seq.dcmp_q[1]`` of       ``dcmp_o[57]``                                    +0.6 ps   ``synth``
            channel 14
Estimate    ``u_faillog.error_q``                ``u_faillog.staged_rec_q[375]``                   +35.9 ps  ``synth``
Estimate    ``paddr_i[7]``                       ``u_regs.prdata_q[17]``                           +96.8 ps  ``synth``
Path report ``u_interp.u_intake.cursor_q[6]``    ``u_interp.u_intake.buf_q[0]``                    +256.4 ps ``synth``
            of channel 13                        of the same channel
=========== ==================================== ================================================= ========= =========

An output path is a register, the inverter behind its QN pin and the
output buffer, so its margin is set by the cells and the estimated clock
tree rather than by logic. The register path runs from the fail log's
error flag into its staged record, and the path report's endpoint is the
interpreter's line buffer, whose pop follows the cursor's advance. The
margins have moved by tens of picoseconds between runs when unrelated RTL
changed, so run ``make synth`` after every change of the RTL. The
synthesis is repeatable: a second run of the same RTL from an empty folder
gives the same cells and slacks.

Synthesis maps a plain add to a ripple chain, which takes about 2 ns for 32
bits at WC. Adds that follow a late select are therefore restructured in the
RTL:

* A channel's start time in the scheduler adds PERIOD to its low half in
  two parallel-prefix adders, one for the live and one for the written
  start time, both fed from flops. The carry selects the high half or the
  high half plus one, which a register keeps for the live start time and an
  increment of a register gives for the written one, and the START_TIME
  write select follows them.
  The lead compare reduces its three terms in carry-save form and adds them
  in one prefix tree.
* The interpreter's count of program words left takes the words that an
  advance uses from the record's bit offset within its word, not from the
  new cursor, and subtracts them from the low three bits only.
* The fail log adds the overflow of a cycle to the low two bits of each
  overflow count, and the carry selects the upper bits plus one, which a
  register keeps ready. A mask made from the count would be turned back
  into a chain behind the carry.
* The fail log's ring count takes four candidates, each subtracted in a
  parallel-prefix adder from registers, and the reservation of the cycle
  only selects one. Its reserved count flips bits through carries taken
  from the registered count alone.
* The interpreter's line buffer forms its next value with and without a
  line pop from registers and the line take, and the pop, which follows the
  carry of the cursor advance, only selects between them.
* The interpreter compares the words left and the words of the line
  against every instruction length from registers, and the decoded length
  only selects a result, so the decode reaches the step queue sooner.
* The output stage keeps a copy of the step input of every cycle and takes
  it as the held PATTERN mark a cycle after a mark push, so the late push
  does not enable the whole mark register. A flush of a held run reads
  the copy in that cycle and the mark register after it.
* The data length check of a SHIFT multiplies its count by the port width
  in carry-save form and adds the two rows with the carries of a
  parallel-prefix tree.

Layout blocks
-------------

The figures below are of one ``make pnr`` run from a clean checkout on 8
threads (``JOBS=8``) with no other heavy job on the machine. The whole
run, with the synthesis and equivalence check of each block, took about
9 min of wall time. The layout times depend on the load of the machine.

=========================================== ============ ============ ============ =========
Figure                                      ``top``      ``fetch``    ``chan``     Target
=========================================== ============ ============ ============ =========
Cells after synthesis                       117,886      59,844       35,263       ``pnr``
Worst setup slack after synthesis,          +8.6 ps      +259.7 ps    +89.6 ps      ``pnr``
estimate
Worst setup slack after synthesis, path     +188.6 ps    +505.3 ps    +67.7 ps      ``pnr``
report
Standard cells placed (no fill)             163,472      104,244      55,098       ``pnr``
Standard cell area                          21,349 um2   12,234 um2   7,000 um2    ``pnr``
RAM macros placed (``fakeram_256x128``)     0            4            0            ``pnr``
RAM macros placed (``fakeram7_256x32``)     0            4            0            ``pnr``
Macro area                                  0            7,022 um2    0            ``pnr``
Cells inside a macro halo                   0            0            0            ``pnr``
Utilization                                 47.8%        49.5%        51.6%        ``pnr``
Nets of two or more pins left unrouted      0            0            0            ``pnr``
Router DRC violations                       0            0            0            ``pnr``
Endpoints without a setup or hold check     0            0            0            ``pnr``
(not tied to a constant)
Ports without a minimum or maximum delay    0            0            0            ``pnr``
Generated WRCK clocks for ``wrck_o`` ports  2 of 2       none, no     1 of 1       ``pnr``
                                                         port
Worst setup slack (WC)                      +88.3 ps     +184.1 ps    +89.1 ps     ``pnr``
Worst hold slack (WC)                       +60.6 ps     +51.8 ps     +45.5 ps     ``pnr``
Worst setup slack (BC)                      +289.3 ps    +1055.7 ps   +333.8 ps    ``pnr``
Worst hold slack (BC)                       +13.1 ps     +0.6 ps      +16.3 ps     ``pnr``
Total negative setup and hold slack (WC)    0            0            0            ``pnr``
Equivalence of the routed netlist           Equivalent   Equivalent   Equivalent   ``pnr``
                                            (both
                                            proofs)
Layout time                                 158 s        169 s        79 s         ``pnr``
=========================================== ============ ============ ============ =========

The flow reports the total negative slack at WC only. No figure is written
for BC, where the worst setup and hold slacks of every block are positive.

The worst hold path of the fetch block at BC ends at a write input of a
check-bit RAM macro, from a register of the read manager. The inputs
between units of the fetch and channel blocks have a minimum input delay of
0, so the hold repair puts buffers on their paths, and the worst setup
paths of both blocks start at such an input. After routing both blocks
meet the clock at both corners.

The equivalence check of the small top is split at the output of the
reset synchronizer, because the checker's rule on glitch-free resets
cannot pair the synchronizer's last flop with the reference. One proof
compares the design with the synchronizer output taken as an input, and
the other compares the synchronizer alone, both taken from the same routed
netlist and with the checks of clocks and resets on. Together they cover
the whole netlist. The fetch path and the channel have no synchronizer of
their own and are proved whole, with their macros compared at their pins.

Gate-level simulation
---------------------

Each block's reset check runs on the same synthesized netlist that
``make pnr`` lays out.

=========================================== ======================== =========
Check                                       Result                   Target
=========================================== ======================== =========
Reset from unknown state, full build        Passed, 1,105 checks, no ``gate``
(``tb_sgi_gate``)                           unknown control output
                                            in reset or in the 64
                                            cycles after
Reset from unknown state, small top         Passed, 1,105 checks, as ``gate``
(``tb_sgi_gate``)                           above
Reset from unknown state, fetch path        Passed, 395 checks, as   ``gate``
(``tb_sgi_fetch_gate``)                     above, valids and RREADY
                                            low in reset
Reset from unknown state, channel           Passed, 1,371 checks, as ``gate``
(``tb_sgi_chan_gate``)                      above, IDLE, WRSTN
                                            asserted and no request
                                            in reset
Top-level test ``main_path`` on the full    Passed, 628 checks, no   ``gate``
build's netlist                             error
=========================================== ======================== =========

The reset check counts a control output as known when it holds neither x
nor z. These are the control outputs of each block:

========= ====================================================================
Block     Control outputs
========= ====================================================================
Top       APB ready, interrupt, AXI valids and readies, wrapper clocks,
          resets, strobes and decompressor controls, OCC and PRM requests
Fetch     Fetch status of every channel, line valids, ARVALID, RREADY, the
          injection pulse and the ECC event flags of every bank
Channel   State, drain entry, fetch control, line ready, both record valids,
          job end valid, cause pulses, job start, wrapper clock, reset,
          strobes and decompressor control, OCC and PRM requests
========= ====================================================================

Data outputs that are read only beside a valid or a strobe may stay unknown
after reset. The check reports how many of their bits do: 126 in the full
build, 123 in the small top, 2,048 in the fetch path (line data and the
read address fields) and none in the channel.
