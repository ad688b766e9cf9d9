Layout
======

The whole eight-channel block is laid out flat on ASAP7 by the stock OpenROAD flow, from the netlist of ``make synth`` (``build/syn/netlist.v``). ``make pnr`` runs it outside CI. The flow's settings are ``syn/pnr/config.mk``, the constraints ``syn/pnr/constraints.sdc``, and ``syn/pnr_report.py`` reads the flow's metrics and final report into ``build/pnr/summary.txt``. The commands of the router itself are reached through ``tools/`` only.

Results
-------

The layout closes on commit 6061094. The figures below were measured by ``make pnr NUM_CORES=3`` on the netlist of ``make synth`` of that commit, with ``HOLD_SLACK_MARGIN = 40``. The run took 29.7 minutes with a peak of 5.3 GiB, on a machine that other runs loaded to a load average of 15 to 37, so the wall time is an upper figure. Slacks are those of the final report, on wires extracted from the detailed route.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup, worst and total negative slack
     - +84.2 ps, 0
     - +303.7 ps, 0
   * - Hold, worst and total negative slack
     - +44.4 ps, 0
     - +24.7 ps, 0

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Nets routed
     - all, no open wire
   * - Routing DRC violations
     - 0
   * - Max slew, max capacitance and max fanout violations
     - 0, 0 and 0 at both corners (worst slew slack +46.1 ps against the 320 ps limit)
   * - Core area
     - 141,134 um2
   * - Utilization of the core by cells and macros
     - 53.8%
   * - Standard cells, with taps and without fill
     - 440,245 (and 420,207 fill cells)
   * - Flip-flops
     - 47,449
   * - Macros
     - 29

The worst setup path is the reset's feedthrough from ``i_rst_n`` to ``o_m_tvalid`` at the slow corner (+84.2 ps). The worst path between registers runs from ``u_agc.shift_r[1]`` to the AGC's context word ``u_agc.u_ctx.work_r[84]`` (+104.2 ps). The worst hold path runs at the fast corner from ``u_deint.s3_addr_r[3]`` to the address pin ``addr_in[3]`` of a deinterleaver cell RAM (+24.7 ps), and at the slow corner it ends at a counter bit in the control block (``u_ctrl.u_count.count_r[457]``, +44.4 ps). The fast corner's setup is set by the same feedthrough to ``o_m_tvalid`` (+303.7 ps).

Hold is repaired twice to a margin of 40 ps on estimated wires. After clock tree synthesis the repair found 44,719 endpoints short of the margin and stopped at its buffer limit after 65,587 buffers, with the worst at -73.3 ps (``o_m_tvalid``). The repair after global routing found 28,385 endpoints short, inserted 46,698 more buffers and reached the margin.

The netlist of ``make synth-margin``, which maps the design again with a 10% aim on the period (cell area 64,165 um2 against 63,781 um2), is laid out by ``make pnr`` with ``SYN_DIR`` pointing at it and its own ``PNR_DIR``. Both closed on this commit, each in one run beside other runs. The slew violations of the second are listed below.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Routing DRC violations
     - Setup WC, BC
     - Hold WC, BC
     - Wall time
   * - ``make synth``
     - 0
     - +84.2 ps, +303.7 ps
     - +44.4 ps, +24.7 ps
     - 29.7 min
   * - ``make synth-margin``
     - 0
     - +66.6 ps, +289.7 ps
     - +39.5 ps, +14.7 ps
     - 12.6 min

Weaknesses
~~~~~~~~~~

- ``build/pnr/summary.txt`` judges slack, routing DRC and opens only. Max slew, max capacitance and max fanout are read by hand from the final report (``6_finish.rpt``), and the counts above were also taken at each corner from the final database with its extracted wires.
- On the netlist of ``make synth-margin`` four hold buffers (``BUFx2_ASAP7_75t_R``) drive a slew of 453 ps to 472 ps against the 320 ps limit, which ``build/pnr/summary.txt`` passes. Its worst setup path is the reset's feedthrough to ``o_pready`` (+66.6 ps at the slow corner), and its worst hold path ends at a coefficient RAM of the matched filter (+14.7 ps at the fast corner).
- The hold repair after clock tree synthesis ends at its buffer limit on both netlists (65,587 and 65,909 buffers), so the repair after global routing carries the rest (46,698 and 51,265 more). A larger netlist or margin can leave hold short there.
- Setup at the slow corner is met by 84 ps, about 3% of the period.

Floorplan
---------

- The die is fixed at 379.878 um square (``DIE_AREA``), with a core of 6,959 sites by 1,391 rows (``CORE_AREA``). That is the die that 45% utilization gave the netlist of an earlier build, before hold repair. Global placement aims at a density of 0.6.
- The 29 macros stand at fixed places (``syn/pnr/macro_placement.tcl``, read as ``MACRO_PLACEMENT_TCL``). Every signal pin of these macros lies on one edge, and each pin edge faces open core or the back of another macro. The two input FIFO register files stand one above the other with their pins to the left. A macro that the file names but the netlist lacks is reported, and the flow's macro placer places it.
- Cells keep an 8 um halo on the pin side of each macro, and rows beside the macros keep the platform's 2 um halo.
- Signal wires are kept off M5 over the open M4 gap at the pin edge of the register files (``syn/pnr/macro_pin_edges.tcl``, after macro placement). See below.
- Signals route on M2 to M7 and the clock on M4 to M7, as the platform sets them. The power grid is the platform's M1, M2, M5 and M6 strategy.
- The flow's pin placer places the 151 ports on M4 and M5.

Register file pin edges
-----------------------

The ``fakeregfile_128x64`` macro has its 210 signal pins on M4 at its left edge, 0.024 um deep. Its M4 obstruction starts 0.1 um in, and its M4 supply rails start 0.048 um in, only 0.024 um past the pin ends. Where an M5 track falls just inside the pin ends, the router enters many pins by a via from M5, and the via's M4 pad lands on a rail. Whether a track falls there depends on where the macro stands to a twentieth of a micron, so a layout that closed could fail after the smallest change of floorplan. We obstruct M5 over the gap for signal nets (not for the supply), which leaves a via only on the pin's outer end or an entry on M4 from outside. The script finds such gaps from the LEF of each macro, so it also covers ``fakeregfile_64x64``, whose rails start at 0.096 um.

History
-------

- The earlier builds closed only once the macro halo was widened (2, 4, 6 and then 8 um), and every failure sat at a macro pin edge. On a later build the release settings left 149 violations, 124 of them at the pin edge of one input FIFO register file. The rest (25) lay in a routing hot spot of the equalizer's context multiplexers near x = 270 um, y = 104 um.
- An M4 obstruction over the register files' gap made it worse (679 violations and unrouted nets), since every pin end then faced the obstruction. The M5 obstruction above closed the release settings on this netlist (setup +56.5 ps and +277.1 ps, hold +53.3 ps and +13.0 ps, measured by ``make pnr`` with the flow's macro placer).
- With a hold margin of 25 ps the build before this one kept only +7.4 ps and +11.6 ps of hold at the fast corner on its two netlists. A margin of 40 ps gave +24.0 ps and +22.0 ps, so the setting is now 40 ps. On that build two to four hold buffer outputs exceeded the 320 ps slew limit.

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

``make synth`` reports -2.8 ns on the netlist as mapped, with an ideal clock and no buffering of wide nets (594 endpoints short). The ten worst endpoints are the write mask pins (``wmask_in``) of one of the scheduler's input FIFO register files. The path runs from the registered input channel (``u_sched.in_chan_r``) to the push decision, and then through a 5-input AND and an inverter of the smallest size. These two gates form the write mask of the two FIFO register files and drive 50 and 48 loads (about 260 fF on each net, mostly the macros' mask pins), which cost 1.7 ns and 3.1 ns. It is a fanout that synthesis leaves to the layout, not a logic depth, and the layout buffers these nets. After routing, the worst setup path at the slow corner is the reset's feedthrough to ``o_m_tvalid`` (+84.2 ps) and the worst path between registers ends in the AGC's context word (+104.2 ps), so no RTL change is needed for it. No other path is left short by the layout's repair either.
