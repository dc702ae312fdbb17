==============
Implementation
==============

Sweetgum-IST is implemented on the ASAP7 PDK with one system clock,
``clk_i``, at 320 MHz (3125 ps). Synthesis is timed at the slow corner (WC).
The layout is timed at the slow and the fast corner (WC and BC) after
routing. Every step reads the same constraints (``syn/sgi_top.sdc``) and
the same layout settings (``syn/config.mk``), which hold only
OpenROAD-flow-scripts variables. The commands of the synthesis, layout,
simulation and equivalence tools are in ``tools/``, whose README gives
their versions.

Builds
======

``make synth`` synthesizes and times the full build (``rtl/sgi.f``). The
full build is far past 40,000 cells, so the layout takes the small build
(``rtl/sgi_small.f``, define ``SGI_SMALL``) instead, with the same
configuration and constraints. The small build has two channels and the
other sizes that the specification lists for it. Its prefetch ring is
small enough to be held in flip-flops, so its layout places no RAM macro.
The four ``fakeram_256x128`` macros of the full build are placed only by
synthesis.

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
``pnr``      Synthesizes the layout build into ``build/pnr/synth`` and
             prints its synthesis slack, runs the flow to the end in
             ``build/pnr/flow`` and checks the result
             (``syn/check_layout.py``). It then proves the routed netlist
             equal to the RTL in ``build/pnr/eq``. A negative slack before
             layout does not stop it, because the routed timing at both
             corners is its check.
``gate``     Simulates the synthesized netlists with the PDK's cell models,
             with every register unknown at the start. The reset check
             (``dv/gate/tb_sgi_gate.sv``) runs on the full and on the
             layout build, then the top-level test named by ``GATE_TEST``
             runs on the full build.
============ ================================================================

The layout check fails unless every net with two or more pins is routed,
the router reports no DRC violation, and the setup and hold slack is not
negative at either corner, with no setup or hold violation left.

You can change these make variables:

================= ======================== ================================
Variable          Default                  Use
================= ======================== ================================
``LAYOUT_FILE_F`` ``rtl/sgi_small.f``      File list of the layout build
``GATE_F``        ``dv/gate/gate.f``       Testbench file list of ``gate``
``GATE_LAYOUT_F`` ``dv/gate/gate_small.f`` The same for the layout build
``GATE_TEST``     ``main_path``            Top-level test of ``gate``
``JOBS``          ``nproc``                Threads of the flow
================= ======================== ================================

Constraints
===========

===================== ========================================================
Item                  Constraint
===================== ========================================================
``clk_i``             3125 ps
``wrck_o[c]``         Generated clock, ``clk_i`` divided by 2, the fastest
                      divide
Inputs                Input delay of 1250 ps maximum (40%) and 156 ps minimum
                      (5%), on every input but ``clk_i``
Outputs               Output delay of 1250 ps maximum (40%) and 0 ps minimum,
                      on every output
Exceptions            None
===================== ========================================================

The reset is not buffered before layout, so the synthesis path report times
register data pins and outputs only. The recovery and removal checks of the
reset are timed after layout, at both corners.

Results
=======

The figures below were measured with the targets named in the last
column. The slack targets are those of the requirements: no negative setup
or hold slack at 3125 ps.

Full build
----------

=========================================== ======================== =========
Figure                                      Value                    Target
=========================================== ======================== =========
Cells                                       506,801                  ``synth``
Cell area                                   82,423 um2, 47% in       ``synth``
                                            registers
Flip-flops                                  125,006                  ``synth``
RAM macros (``fakeram_256x128``)            4                        ``synth``
Worst setup slack, synthesis estimate       +43.9 ps                 ``synth``
Worst setup slack, path report              +111.3 ps                ``synth``
=========================================== ======================== =========

The path report estimates wires from the area. Its worst endpoints, and the
worst paths of the estimate, are these:

=========== ================================ ================================== ========= =========
Report      Start                            End                                Slack     Target
=========== ================================ ================================== ========= =========
Estimate    ``u_faillog.error_q``            ``u_faillog.ring_used_q[31]``      +43.9 ps  ``synth``
Estimate    ``u_regs.wdata_q[0]``            ``pslverr_o``                      +61.5 ps  ``synth``
Path report ``u_faillog.error_q``            ``u_faillog.ring_used_q[31]``      +111.3 ps ``synth``
Path report ``u_interp.cfg_q[11]`` of        ``u_interp.product_q[29]`` of the  +161.5 ps ``synth``
            channel 10                       same channel
Path report ``u_regs.g_chan[4].u_chan``      ``u_sched.g_time[4].u_time``       +173.1 ps ``synth``
            ``.period_q[0]``                 ``.start_time_q[62]``
=========== ================================ ================================== ========= =========

The fail log's ring count subtracts LOG_RPTR behind the reservation of the
cycle, which follows the write-error flag. The interpreter path is the
multiply of the SHIFT length check, and the scheduler path is the advance of
a start time.

Synthesis maps a plain add to a ripple chain, which takes about 2 ns for 32
bits at WC. Adds that follow a late select are therefore restructured in the
RTL:

* A channel's start time in the scheduler adds PERIOD in two
  parallel-prefix adders, one for the live and one for the written start
  time, both fed from flops, and the START_TIME write select follows them.
  The lead compare reduces its three terms in carry-save form and adds them
  in one prefix tree.
* The interpreter's count of program words left takes the words that an
  advance uses from the record's bit offset within its word, not from the
  new cursor, and subtracts them from the low three bits only.
* The fail log adds the overflow of a cycle to the low two bits of each
  overflow count, and the carry flips the upper bits through a mask made
  from the count.

Layout build
------------

=========================================== ======================== =========
Figure                                      Value                    Target
=========================================== ======================== =========
Cells after synthesis                       81,109                   ``pnr``
Worst setup slack after synthesis           +28.9 ps (estimate),     ``pnr``
                                            -7.1 ps (path report)
Standard cells placed (no fill)             91,804                   ``pnr``
Standard cell area                          13,209 um2               ``pnr``
Die area                                    31,791 um2               ``pnr``
Utilization                                 42.6%                    ``pnr``
Nets, and nets of two or more pins left     89,241, 0                ``pnr``
unrouted
Router DRC violations                       0                        ``pnr``
Worst setup slack (WC)                      +785.8 ps                ``pnr``
Worst hold slack (BC)                       +21.7 ps                 ``pnr``
Total negative setup and hold slack         0                        ``pnr``
Equivalence of the routed netlist           Equivalent (both proofs) ``pnr``
=========================================== ======================== =========

The routed worst setup path is the one that the path report of the layout
build finds before layout (``ring_used_q`` of the fail log), so the path
report is pessimistic by far on this build.

The equivalence check is split at the output of the reset synchronizer,
because the checker's rule on glitch-free resets cannot pair the
synchronizer's last flop with the reference. One proof compares the design
with the synchronizer output taken as an input, and the other compares the
synchronizer alone, both taken from the same routed netlist and with the
checks of clocks and resets on. Together they cover the whole netlist.

Gate-level simulation
---------------------

=========================================== ======================== =========
Check                                       Result                   Target
=========================================== ======================== =========
Reset from unknown state, full build        Passed, no unknown       ``gate``
                                            control output in reset
                                            or in 64 cycles after
Reset from unknown state, layout build      Passed, as above         ``gate``
Top-level test ``main_path`` on the full    Passed, 477 checks, no   ``gate``
build's netlist                             error
=========================================== ======================== =========

The reset check counts a control output as known when it holds neither x
nor z: the APB ready, the interrupt, the AXI valids and readies, the
wrapper clocks, resets and strobes, and the OCC and PRM requests. Data
outputs that are read only beside a valid or a strobe may stay unknown
after reset. The check reports how many of their bits do (166 in the full
build).
