Implementation
==============

The design is synthesized for the ASAP7 RVT cells (``asap7sc7p5t`` RVT only, no LVT or SLVT) at one clock of 2,083 ps. Synthesis times the slow corner. The router takes the synthesized netlist through the stock OpenROAD-flow-scripts steps and times the slow corner for setup and the fast corner for hold, on wires extracted from the routed layout. The commands behind every make target below, and the tool that runs each step, are in ``tools/README.rst``.

Every figure here was measured by the make target named beside it, on a machine of 8 cores and 24 GB that other simulation and synthesis jobs shared at the same time. Run times are wall times on that machine and move with its load.

Constraints
-----------

One file, ``syn/bfec.sdc``, constrains the whole design and every unit taken alone. It names no port of a particular unit, so it applies unchanged to each top.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``core_clk`` on ``i_clk``
     - 2,083 ps (480 MHz)
   * - clock uncertainty
     - 50 ps for setup, 10 ps for hold
   * - input delay, every input but ``i_clk`` (``i_rst_n`` included)
     - maximum 833.2 ps (40% of the period), minimum 20 ps
   * - output delay, every output
     - maximum 833.2 ps, minimum 20 ps
   * - timing exceptions
     - none

The port budget assumes that the neighbouring unit launches or captures on the same clock and keeps 40% of the period on its side. A path from an input straight to an output therefore has 20% of the period, less the uncertainty. Jitter is charged to setup only, because launch and capture of a hold check are the same edge. The 10 ps of hold uncertainty covers skew that the extraction misses.

Synthesis
---------

``make synth-<unit>`` synthesizes one unit from ``rtl/common.f`` and its own file list at the slow corner (SS, 0.63 V, 100 C). ``bfec_sc_window`` also needs ``rtl/bch/bch.f``, because it instantiates the component decoders. The macros are black boxes described by their Liberty files. Every register keeps the polarity of the RTL. Results, reports and the stages for the equivalence check go to ``build/syn/<unit>``.

Two slacks are given for each unit:

- The estimate includes the placement, clock tree and port buffers that layout will add. Synthesis closes against this figure.
- The ideal-clock slack times the netlist as written, with wires by fan-out and no buffering of large nets.

On the four units that were routed (see Layout), the routed slack at the slow corner was better than the estimate. The ideal-clock slack was pessimistic for ``bfec_regs``, ``bfec_bch_dec`` and ``bfec_outer_dec`` but optimistic for ``bfec_rx_out`` (125 ps before layout, 67 ps after), so it bounds nothing either way. It still ranks the paths that need attention.

.. list-table:: Synthesis at the slow corner (``make synth-<unit>``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Macros
     - Slack, estimate (ps)
     - Slack, ideal clock (ps)
     - Wall time
     - Peak memory (GiB)
   * - ``bfec_regs``
     - 3,893
     - 829
     - 534
     - 0
     - 161
     - 151
     - 1 s
     - 0.09
   * - ``bfec_bch_dec``
     - 17,261
     - 576
     - 1,859
     - 0
     - 7
     - -49
     - 16 s
     - 0.17
   * - ``bfec_outer_dec``
     - 68,799
     - 6,477
     - 9,021
     - 0
     - 12
     - -139
     - 28 s
     - 0.48
   * - ``bfec_rx_out``
     - 160,833
     - 31,371
     - 44,675
     - 8
     - 9
     - 125
     - 41 s
     - 1.08
   * - ``bfec_tx``
     - 314,489
     - 54,843
     - 44,662
     - 0
     - 71
     - 238
     - 1 min 42 s
     - 1.65
   * - ``bfec_handoff``
     - 376,624
     - 64,096
     - 50,428
     - 0
     - 103
     - 344
     - 2 min 38 s
     - 1.90
   * - ``bfec_framer``
     - 597,899
     - 79,028
     - 82,797
     - 0
     - 66
     - 73
     - 5 min 11 s
     - 4.40
   * - ``bfec_ldpc_dec``
     - 1,516,353
     - 220,084
     - 196,058
     - 0
     - 8
     - -278
     - 8 min 42 s
     - 7.70
   * - ``bfec_sc_window``
     - 2,797,761
     - 175,890
     - 685,379
     - 224
     - 1
     - -645
     - 22 min 38 s
     - 14.53

Cells include the macros. Area is the Liberty cell area and includes the macros: 22,015 um2 for the eight ``fakeram7_256x256`` of ``bfec_rx_out`` and 339,900 um2 for the 224 ``fakeram7_64x256`` of ``bfec_sc_window``. ``bfec_sc_window`` holds ten ``bfec_bch_dec``, so its figures include them.

Synthesis checks its own steps. It proved every step for ``bfec_regs``, ``bfec_bch_dec`` and ``bfec_ldpc_dec``. For ``bfec_outer_dec``, ``bfec_rx_out``, ``bfec_tx``, ``bfec_handoff`` and ``bfec_framer`` it checked a few steps by simulation only (at most 129 in any unit). For ``bfec_sc_window`` it left 148,103 of 317,155 word-level steps open. None of this replaces the equivalence check below, which was run on the routed units only.

Worst paths
~~~~~~~~~~~

Each unit meets the clock by the estimate, several of them by a few picoseconds. These paths set the figures above and are the first to check when a unit is laid out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - RTL
     - Slack (ps)
   * - ``bfec_sc_window``
     - ``u_sched.tau_r``
     - ``u_drain.o_drain.syn``
     - ``bfec_sc_win_sched.sv`` line 54 to ``bfec_sc_win_drain.sv`` line 129 (``o_drain.syn``)
     - 1 (estimate)
   * - ``bfec_sc_window``
     - ``u_commit.u_own_m_r``
     - ``u_dq.data_r``
     - ``bfec_sc_win_commit.sv`` line 343 to ``bfec_sc_win_dq.sv`` line 86, 50 levels
     - -645 (ideal clock), 200 or more endpoints negative
   * - ``bfec_handoff``
     - ``i_valid``
     - ``u_burst.rd_ptr_r``
     - the input's tree of about 2,100 loads in ``bfec_handoff.sv`` to ``bfec_handoff_burst.sv``, the queue's read pointer
     - 103 (estimate)
   * - ``bfec_ldpc_dec``
     - ``u_cnu.q_r``
     - ``u_cnu.root_r``
     - ``bfec_ldpc_cnu.sv`` line 70 to line 108, the check-node minimum tree, 36 levels
     - 8 (estimate), -278 (ideal clock)
   * - ``bfec_bch_dec``
     - ``split_9_r``
     - ``log_10_r``
     - ``bfec_bch_dec.sv`` line 181 to line 212
     - 7 (estimate), -49 (ideal clock)
   * - ``bfec_rx_out``
     - ``u_chk.job_list_r``
     - ``u_chk.o_set_fail``
     - ``bfec_rx_out_chk.sv`` line 112 to line 200
     - 9 (estimate)
   * - ``bfec_outer_dec``
     - ``u_affine.elim_r[7]``
     - ``u_affine.o_roots``
     - ``bfec_outer_affine.sv`` line 166 to line 222, 41 levels
     - 12 (estimate), -139 (ideal clock)
   * - ``bfec_framer``
     - ``prev_sign_r``
     - ``u_corr.seg_count_r``
     - ``bfec_framer.sv`` line 63 to ``bfec_framer_corr.sv`` line 44
     - 66 (estimate)
   * - ``bfec_tx``
     - ``i_tx_en``
     - ``o_tx_tready``
     - ``bfec_tx.sv`` line 48 to ``bfec_tx_feed.sv`` line 63, input to output
     - 71 (estimate)
   * - ``bfec_regs``
     - ``i_rst_n``
     - ``o_pslverr``
     - ``bfec_regs.sv`` lines 173 and 175, input to output
     - 161 (estimate)

The two window paths and the check-node tree are the largest risk, because the ideal-clock slack is far below zero on many endpoints and these units have not been laid out. The ``i_tx_en`` path crosses the unit from input to output. At the top level ``i_tx_en`` comes from a register of ``bfec_regs``, so the path has more time there than under the unit budget.

Full design
~~~~~~~~~~~

``make synth`` synthesizes ``bfec_top`` from ``rtl/bfec.f`` with the same script and constraints. It was not run. The units above add up to about 5.8 million cells with the ten component decoders, and synthesis needed 14.5 GiB for the 2.8 million cells of ``bfec_sc_window`` alone. At that rate the whole design needs about 30 GiB, more than the 24 GB of the machine, of which other jobs used part. The full-size figures and the top-level timing are therefore not available.

Layout
------

``make pnr-<unit>`` synthesizes the unit, copies the netlist and constraints into the flow's results folder, and runs the stock flow from floorplan to the final report with ``syn/config.mk``. It then times both corners on the extracted wires with ``syn/report_corners.tcl``, and fails if any slack is negative, any signal net is left without wires, or the router reports a DRC violation. Each unit is laid out alone, whole, in ``build/pnr/<unit>``. ``make pnr`` takes ``bfec_regs`` and ``bfec_bch_dec``, the two units under 40,000 cells.

The flow settings are:

- RVT cells only, ``CORNERS = WC BC`` with WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), the fakeram Liberty files in both corners,
- core utilization 45%, placement density 0.60, square core with a 2 um margin,
- macro halo 2 um, and ``GDS_ALLOW_EMPTY = fake.*`` because the fakeram GDS is empty,
- hold repair to a margin of 10 ps and setup repair to 0 ps.

.. list-table:: Routed results (``make pnr-<unit>``)
   :header-rows: 1

   * - Unit
     - Die (um)
     - Instances
     - Signal nets
     - Unrouted
     - DRC
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``bfec_regs``
     - 38.5 x 38.5
     - 9,575
     - 4,718
     - 0
     - 0
     - 269.9
     - 49.6
     - 320.7
     - 15.8
   * - ``bfec_bch_dec``
     - 68.3 x 68.3
     - 37,379
     - 17,824
     - 0
     - 0
     - 841.4
     - 71.9
     - 1,043.1
     - 26.3
   * - ``bfec_outer_dec``
     - 145.6 x 145.6
     - 165,810
     - 74,903
     - 0
     - 0
     - 305.4
     - 43.1
     - 794.7
     - 13.4
   * - ``bfec_rx_out``
     - 320.2 x 320.2
     - 482,502
     - 201,110
     - 0
     - 0
     - 67.0
     - 61.0
     - 706.6
     - 11.3

Instances include tap, fill and decap cells and the buffers that repair adds. The total negative slack was 0 at both corners for every unit in the table. The layout itself, from floorplan to the corner report, took 2 min 34 s for ``bfec_regs``, 2 min 10 s for ``bfec_bch_dec``, 7 min 57 s for ``bfec_outer_dec`` and 13 min 10 s for ``bfec_rx_out``. ``make pnr`` (both small units with synthesis and equivalence) took 6 min 51 s.

``bfec_outer_dec`` (68,799 cells) and ``bfec_rx_out`` (160,833 cells with eight macros) are past 40,000 cells and were laid out whole from the same config and constraints, by ``make pnr-bfec_outer_dec`` and ``make pnr-bfec_rx_out``. They are not part of ``make pnr``. The other units were not laid out: ``bfec_tx``, ``bfec_handoff``, ``bfec_framer``, ``bfec_ldpc_dec`` and ``bfec_sc_window`` range from 0.31 to 2.8 million cells, and the RTL has no parameter that builds them at a reduced size.

Equivalence
-----------

``make eq-<unit>``, and the last step of ``make pnr-<unit>``, proves the routed netlist (``6_final.v``, without tap and fill cells) equal to the RTL of the unit. The reference is written from the RTL by the synthesis tool's reference writer, the stages that synthesis kept guide the search, and the macros are compared at their pins. Registers are matched freely, and the check is one way: every power-up state of the netlist must behave as some power-up state of the RTL. Only exit code 0 counts as a pass.

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Wall time
   * - ``bfec_regs``
     - equivalent
     - 8 s
   * - ``bfec_bch_dec``
     - equivalent
     - 1 min 38 s
   * - ``bfec_outer_dec``
     - equivalent
     - 1 min 13 s
   * - ``bfec_rx_out``
     - equivalent
     - 5 min 11 s

To show that the check can fail, one ``AND2`` in a copy of the routed ``bfec_regs`` netlist was turned into an ``OR2``, and the check reported the copy not equivalent (exit 1).

Gate-level reset check
----------------------

``make gls-reset-bfec_regs`` simulates the synthesized ``bfec_regs`` netlist with the platform's cell models and with timing switched off (specify blocks ignored). Every flop starts unknown and every input but the clock and reset is unknown. ``i_rst_n`` is held low for four cycles with all other inputs unknown, and every output is then checked. Reset is released with the APB and event inputs idle and the address, write data and header inputs still unknown, and every output is checked in each of the next 16 cycles. All 17 checks found every output known (``o_pready``, ``o_pslverr``, ``o_prdata``, ``o_rx_cfg``, ``o_tx_en``, ``o_tx_status``, ``o_irq``). The same testbench run with no clock edge in reset fails every check, so the check can fail.

Not run
-------

- ``make synth`` on ``bfec_top``, for lack of memory (see Full design).
- Layout and equivalence of ``bfec_tx``, ``bfec_handoff``, ``bfec_framer``, ``bfec_ldpc_dec`` and ``bfec_sc_window``. At 0.31 to 2.8 million cells each they are far past the 40,000 cells of a whole-unit layout, and the RTL cannot be built at a reduced size.
- The top-level test on the synthesized netlist, which needs the full netlist.
- The gate-level reset check of any unit but ``bfec_regs``.
