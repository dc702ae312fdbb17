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
about 740,000 cells the full build is far past 40,000 cells, the size above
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
flow's macro placer with a halo of 2 um (``MACRO_PLACE_HALO``). The power grid reaches them on M4 and
M5. After the grid is built, ``syn/check_pdn.tcl`` checks that every shape
of both supply nets is connected, and it stops the flow otherwise. At the
end, ``syn/report_final.tcl`` writes the worst setup and hold slack of each
corner, counts the cells that reach into a macro halo, and lists every
timing endpoint (register data and asynchronous pins, outputs) that has no
setup or no hold check. Endpoints driven by a tie cell have no path and are
only counted. It also writes the worst minimum and maximum paths of
``wrck_o``, of the wrapper responses and of the other wrapper outputs at
each corner into ``6_wrapper_paths.rpt``.

Running the flow
================

You need ``FLOW_HOME`` set to the OpenROAD-flow-scripts ``flow`` folder.
Each target stops with an error when its check fails. A netlist is
synthesized again only after a change of the RTL, a file list, the
constraints, the layout settings or the files of ``tools/``.

============ ================================================================
Target       What it does
============ ================================================================
``synth``    Synthesizes the full build at WC into ``build/synth``. It fails
             on a negative slack in the synthesis estimate or in the path
             report (``synth_paths.txt``).
``pnr``      For each block of ``LAYOUT_BLOCKS``, synthesizes the block into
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
============ ================================================================

A block passes ``make pnr`` only if all of these hold:

* every net with two or more pins is routed, and the router reports no
  DRC violation;
* the worst setup and hold slack is not negative at either corner, and no
  setup or hold violation is left;
* every endpoint that is not tied to a constant has a setup and a hold
  check;
* the block places exactly its RAM macros (eight in ``fetch``, none in the
  others), with no cell inside a macro halo;
* the routed netlist is proved equal to the RTL.

The result line of a block reads as follows::

  pnr: fetch: pass, 80,570 cells, 10,004 um2, utilization 43.8%, 8 macros,
  setup +961.3 ps (WC), hold +19.4 ps (BC), DRC 0, unrouted 0, equivalence pass

You can change these make variables:

================= ======================== ================================
Variable          Default                  Use
================= ======================== ================================
``LAYOUT_BLOCKS`` ``top fetch chan``       Blocks that ``pnr`` lays out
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
                      synchronizer of ``sgi_top``).
Ports between units   Input and output delays as OCC. Inputs driven by
(fetch and channel    ``BUFx2_ASAP7_75t_R``, a small cell of the unit on the
blocks)               other side, and load 10 fF.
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
column. The slack targets are those of the requirements: no negative setup
or hold slack at 3125 ps.

Full build
----------

One run of ``make synth`` took about 2 min of wall time while tests used
the rest of the 8-core machine. The path report misses the clock, as
described below the table.

=========================================== ======================== =========
Figure                                      Value                    Target
=========================================== ======================== =========
Cells                                       755,540                  ``synth``
Cell area                                   121,549 um2, 46% in      ``synth``
                                            registers
Flip-flops                                  174,240                  ``synth``
RAM macros (``fakeram_256x128``)            4                        ``synth``
RAM macros (``fakeram7_256x32``)            4                        ``synth``
Worst setup slack, synthesis estimate       +2.7 ps                  ``synth``
Worst setup slack, path report              −110.8 ps (missed)       ``synth``
=========================================== ======================== =========

The path report estimates wires from the area. The estimate counts the
delay of the clock tree that it expects at the launching registers, so the
wrapper outputs, which must leave within 625 ps of the ``clk_i`` edge, are
its worst paths. Its worst paths, and the worst endpoint of the path
report, are these:

=========== ================================== ================================================= ========= =========
Report      Start                              End                                               Slack     Target
=========== ================================== ================================================= ========= =========
Estimate    ``u_wport.wpi_q[31]`` of channel 0 ``wpi_o[31]``                                     +2.7 ps   ``synth``
Estimate    ``u_interp.u_intake.cursor_q[6]``  ``u_interp.u_issue.u_out.u_step_fifo.count_q[3]`` +16.4 ps  ``synth``
            of channel 0                       of the same channel
Estimate    ``paddr_i[2]``                     ``u_regs.prdata_q[17]``                           +42.2 ps  ``synth``
Path report ``u_interp.u_intake.cursor_q[6]``  ``u_interp.u_issue.u_out.run_q[5]``               −110.8 ps ``synth``
            of channel 9                       of the same channel
=========== ================================== ================================================= ========= =========

The second path runs from the interpreter's cursor into the count of its
step queue. The register path is the address decode of an APB read into
the read data register, and the path report endpoint is the count of
PATTERN marks that the interpreter's output stage holds back. The margins are small, and they have moved by tens of picoseconds
between runs when unrelated RTL changed, so run ``make synth`` after every
change of the RTL.

The path report misses the clock by up to 110.8 ps on 45 endpoints of
channel 9, the count of held PATTERN marks, fed from the cursor. The
interpreter's RTL is the one that gave +21.3 ps before the fetch path's
first fill changed, and the full build is synthesized flat, so each of the
sixteen channels is mapped on its own. The synthesis is repeatable: a
second run of the same RTL from an empty folder gave the same cells and
slacks. The channel block, which holds the same interpreter, meets the
clock after routing at both corners (`Layout blocks`_). The known issues
list the miss.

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
  register keeps ready. A mask made from the count, the earlier form, was
  turned back into a chain behind the carry.
* The fail log's ring count takes four candidates, each subtracted in a
  parallel-prefix adder from registers, and the reservation of the cycle
  only selects one. Its reserved count flips bits through carries taken
  from the registered count alone.
* The interpreter's line buffer forms its next value with and without a
  line pop from registers and the line take, and the pop, which follows the
  carry of the cursor advance, only selects between them.

Layout blocks
-------------

The figures below are of one ``make pnr`` run on 8 threads (``JOBS=8``),
while tests used the machine as well. The whole run, with the synthesis and
equivalence check of each block, took about 8 min of wall time. The layout
times depend on the load of the machine.

=========================================== ============ ============ ============ =========
Figure                                      ``top``      ``fetch``    ``chan``     Target
=========================================== ============ ============ ============ =========
Cells after synthesis                       116,469      59,844       34,942       ``pnr``
Worst setup slack after synthesis,          +33.7 ps     +259.7 ps    +23.2 ps      ``pnr``
estimate
Worst setup slack after synthesis, path     +148.1 ps    +505.3 ps    +115.5 ps     ``pnr``
report
Standard cells placed (no fill)             162,952      95,785       51,190       ``pnr``
Standard cell area                          21,314 um2   11,289 um2   6,670 um2    ``pnr``
RAM macros placed (``fakeram_256x128``)     0            4            0            ``pnr``
RAM macros placed (``fakeram7_256x32``)     0            4            0            ``pnr``
Macro area                                  0            7,022 um2    0            ``pnr``
Cells inside a macro halo                   0            0            0            ``pnr``
Utilization                                 48.0%        47.1%        49.6%        ``pnr``
Nets of two or more pins left unrouted      0            0            0            ``pnr``
Router DRC violations                       0            0            0            ``pnr``
Endpoints without a setup or hold check     0            0            0            ``pnr``
(not tied to a constant)
Worst setup slack (WC)                      +86.6 ps     +799.1 ps    +185.1 ps    ``pnr``
Worst hold slack (WC)                       +58.1 ps     +42.9 ps     +43.7 ps     ``pnr``
Worst setup slack (BC)                      +296.2 ps    +1339.7 ps   +348.9 ps    ``pnr``
Worst hold slack (BC)                       +16.0 ps     +7.9 ps      +11.0 ps     ``pnr``
Total negative setup and hold slack (WC)    0            0            0            ``pnr``
Equivalence of the routed netlist           Equivalent   Equivalent   Equivalent   ``pnr``
                                            (both
                                            proofs)
Layout time, flow alone                     123 s        82 s         147 s        ``pnr``
=========================================== ============ ============ ============ =========

The flow reports the total negative slack at WC only. No figure is written
for BC, where the worst setup and hold slacks of every block are positive.

The worst hold path of the fetch block at BC ends at a write input of a
RAM macro. The channel's synthesis estimate is +23.2 ps, on the path from the
interpreter's cursor into the line index of its intake, and its path report
is +115.5 ps, from the ``fetch_status_i`` port into the count of held
boundaries of the interpreter's output stage. After routing both meet the
clock at both corners.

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
Top-level test ``main_path`` on the full    Passed, 617 checks, no   ``gate``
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
