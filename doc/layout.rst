Layout
======

The whole eight-channel block is laid out flat on ASAP7 by the stock OpenROAD flow, from the netlist of ``make synth`` (``build/syn/netlist.v``). ``make pnr`` runs it outside CI. The flow's settings are ``syn/pnr/config.mk``, the constraints ``syn/pnr/constraints.sdc``, and ``syn/pnr_report.py`` reads the flow's metrics and final report into ``build/pnr/summary.txt``. The commands of the router itself are reached through ``tools/`` only.

Results
-------

The layout of this build does not close. With the settings below (an 8 um macro halo, 45% utilization) the detailed route leaves 149 violations, metal spacing, end-of-line rules and shorts on M4 and M5, in two clusters beside macros (around x = 240 to 260 um, y = 320 to 340 um, and x = 260 um, y = 100 um), and the extraction refuses the layout, so ``make pnr`` stops at its report and no slack is taken on extracted wires. Three further tries did not close either: a 10 um halo at 43% left 432 violations at the pin edge of two 128 x 64 register files that the macro placer had set a micron apart, and giving each macro its whole 8 um halo, with and without cells kept out of the halos, left 218 at the pin edge of one such register file. The macro placer packs the macros of one arrangement edge to edge unless each keeps its whole halo, and the clusters sat at such narrow gaps or at the register files' dense pin edges, but the cause was not traced further. The settings stay those below.

The figures below were measured by ``make pnr`` on the netlist of ``make synth`` of the build before the equalizer's level detector, in 26.5 minutes on six cores with a peak of 5.1 GiB, on a machine that ran CI and the equivalence check beside it. Slacks are those of the final report, on wires extracted from the detailed route.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup, worst and total negative slack
     - +74.8 ps, 0
     - +316.1 ps, 0
   * - Hold, worst and total negative slack
     - +26.4 ps, 0
     - +9.0 ps, 0

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Nets routed
     - all, no open wire
   * - Routing DRC violations
     - 0
   * - Core area
     - 139,717 um2
   * - Utilization of the core by cells and macros
     - 50.9%
   * - Standard cells, with taps and without fill
     - 390,284 (and 437,982 fill cells)
   * - Flip-flops
     - 45,770
   * - Macros
     - 29

On that build every target was met: every net routed, no setup or hold violation at either corner, and no DRC violation. Hold is repaired to a margin of 25 ps (``HOLD_SLACK_MARGIN``) on estimated wires, of which 9.0 ps remain at the fast corner after extraction. The hold repair behind the clock tree stopped at its buffer limit (63,805 buffers) with 2,972 endpoints still short on estimated wires, and the repair after global routing closed them with 7,113 more. Most of that padding lies on port paths, which pay the spread of the virtual clock over both corners.

The layout took two tries on that build. With the 6 um macro halo of release 1.0 the router left 287 violations after four rounds, metal spacing, shorts and end-of-line rules on M4 and M5 along one column at x = 345 um between y = 224 and 256 um, and the extraction refused the layout. With an 8 um halo, the present setting, it routed clean and met every target.

Release 1.0 (45,517 flip-flops, 26 macros) met every target with the 6 um halo, without the port load and drive: setup +56.3 ps and +299.5 ps, hold +44.0 ps and +11.2 ps, 389,059 standard cells on a core of 138,268 um2 at 51.0%, in 44.8 minutes. It too took two tries: with the 4 um halo of the build before the router left 299 violations, corner spacing between signal wires and the VDD and VSS rails on M4 along one column at x = 189 um.

On the build before, with 44,730 flip-flops and a 4 um halo, the layout met every target in 9.8 minutes (setup +46.5 ps and +303.9 ps, hold +41.3 ps and +15.7 ps). It had taken three tries: a 2 um halo left 6 DRC violations at the M4 pins of one input FIFO register file (``u_sched.u_fifo_ram``), and a hold margin of 10 ps left one write data pin of a deinterleaver RAM 1.4 ps short at the fast corner, so the margin was raised to 25 ps.

An earlier build, before the timing pre-filter, the frequency term after constant modulus and the slicer amplitude restore (42,582 flip-flops), met every target with a 2 um halo and a 10 ps margin: setup +93.0 ps and +317.7 ps, hold +37.3 ps and +7.7 ps at the slow and fast corner, 345,318 standard cells on a core of 133,294 um2 at 49.5%, in 18.3 minutes. Its worst setup path at the slow corner was the reset's feedthrough to ``o_s_tready``. Among the paths to registers and macros the worst had +190.8 ps (``u_ctrl.table_wdata_r``), followed by the equalizer's feedback sums and the counter snapshot's RAM inputs. The repairs added about 57,000 buffers and 9,700 inverters, most of them hold buffers placed after the clock tree. The clock tree had 1,921 buffers, and its latency at the registers was 405 to 508 ps.

Floorplan
---------

- The core is square and sized for 45% of its area by the cells and macros of the netlist (``CORE_UTILIZATION``), with a 2 um margin. About 23,200 um2 of the 60,000 um2 of instances are macros, so the standard cells fill about a third of the rows, and global placement aims at a density of 0.6.
- The macros are placed by the flow's macro placer with an 8 um halo, and rows beside them keep the platform's 2 um halo.
- Signals route on M2 to M7 and the clock on M4 to M7, as the platform sets them. The power grid is the platform's M1, M2, M5 and M6 strategy.
- The flow's pin placer places the 151 ports on M4 and M5.

Macros
------

Every memory over 4,096 bits is a macro of the platform behind ``dh_ram_sp`` or ``dh_ram_1r1w``. The netlist holds 29:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Store
   * - ``fakeram7_64x256``
     - 7
     - stage contexts of the AGC, interpolator, derotator, matched filter and equalizer (two), and the counter snapshot
   * - ``fakeram7_256x32``
     - 9
     - deinterleaver cells
   * - ``fakeram7_2048x39``
     - 2
     - packet store and constellation capture
   * - ``fakeregfile_128x64``
     - 2
     - input FIFOs of the scheduler
   * - ``fakeram_512x8``
     - 6
     - constellation map (four, 256 entries per channel) and the matched filter's loaded coefficients (two)
   * - ``fakeram7_128x64``
     - 1
     - timing detector context
   * - ``fakeregfile_64x64``
     - 1
     - timing lock detector's kept sums (``u_ted.u_keep``)
   * - ``fakeram_256x64``
     - 1
     - decimator context

The Makefile's ``MACROS`` list also names ``fakeram7_256x256`` and ``fakeram_256x128``, which no wrapper picks at eight channels. Their LEF and Liberty files are read all the same.


Constraints
-----------

The clock is the one of synthesis, 2,604 ps with 50 ps of uncertainty. Every input and output has a maximum delay of a third of the period and a minimum delay of zero, as in synthesis, but counted from a virtual clock ``clk_io``. The block's neighbours hang on the same clock tree, so after the floorplan a hook has ``clk_io`` follow the tree's arrival at our registers. Against the ideal edge at ``i_clk`` every input would miss hold by the whole insertion delay.

The integrating top drives every input, the clock included, from a ``BUFx2_ASAP7_75t_R`` (``set_driving_cell``) and loads every output with 4 fF (``set_load``). That load stands for a few cell inputs of about 0.5 fF each on a short wire at about 0.17 fF per um. Synthesis takes the same load and drive.

The two corners are the platform's slow (WC, 0.63 V, 100 C) and fast (BC, 0.77 V, 25 C) RVT libraries. The fakeram macros have a single Liberty model, which serves at both corners.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1

   * - Exception
     - Where
     - Reason
   * - ``set_false_path -setup -from i_rst_n``
     - from the floorplan to the end of placement
     - The synchronous reset reaches some 40,000 register data pins through one net, which placement buffers. Before that its paths say nothing about the layout, so only the other data paths are timed for setup. The hook ``syn/pnr/reset_timing.tcl`` takes the exception back before the clock tree is built, so the reset is timed at both corners from clock tree synthesis to sign-off. Hold is first repaired behind the tree and needs no exception.
   * - ``set_min_delay -ignore_clock_latency 50`` from ``i_rst_n`` to ``o_s_tready``, ``o_pready``, ``o_pslverr`` and ``o_m_tvalid``
     - throughout
     - The reset reaches these outputs through one gate each, so that no port offers a transfer in a cycle that the reset takes. The neighbours' registers launch and catch these paths on one tree at one corner, but the virtual clock has a single latency over both corners, and its hold check would ask the block for the spread between the fast tree's earliest arrival and the slow tree's latest (some 270 ps). Their hold is therefore a least delay of the clock uncertainty through the block. Their setup stays as the port delays give it.

There is no other exception.

Worst path of the unrepaired netlist
------------------------------------

``make synth`` reports -3.8 ns on the netlist as mapped, with an ideal clock and no buffering of wide nets. The ten worst endpoints are the write pointers of the scheduler's input FIFOs (``u_sched.wptr_r``). The path runs from the registered input channel through the fill level to the push decision, and then through a 5-input AND and an inverter of the smallest size. These two gates form the write mask of the two FIFO register files and drive 49 and 50 loads (about 260 fF on each net, mostly the macros' mask pins), which cost 1.7 ns and 3.1 ns. It is a fanout that synthesis leaves to the layout, not a logic depth. On this build the figure is -2.8 ns, with the same FIFO mask pins as its worst endpoints. The layout buffers these nets, and no path of the scheduler is among the fifteen worst endpoints after routing, so no RTL change was needed for it. No other path was left short by the layout's repair either.
