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

``make synth-<unit>`` synthesizes one unit from ``rtl/common.f`` and its own file list at the slow corner (SS, 0.63 V, 100 C). The macros are black boxes described by their Liberty files. Every register keeps the polarity of the RTL. Results, reports and the stages for the equivalence check go to ``build/syn/<unit>``. ``bfec_sc_window`` is built from its parts (see Full design).

Two slacks are given for each unit:

- The estimate includes the placement, clock tree and port buffers that layout will add. Synthesis closes against this figure.
- The ideal-clock slack times the netlist as written, with wires by fan-out and no buffering of large nets.

On the units that were routed (see Layout), the routed slack at the slow corner was better than the estimate. The ideal-clock slack was pessimistic for ``bfec_regs``, ``bfec_bch_dec`` and ``bfec_outer_dec`` but optimistic for ``bfec_rx_out`` at ``cf9b300`` (125 ps before layout, 67 ps after), so it bounds nothing either way. It still ranks the paths that need attention.

The table describes the RTL of commit ``325ef47`` and was built by ``make synth``, which runs ``make synth-<unit>`` for every unit (see Full design for which netlists each run rebuilt). The five largest units ran one after another with ``SYN_THREADS=8``, and the smaller ones beside them with 2 threads, while other simulations kept the machine at a load of 13 to 51. ``bfec_regs`` and ``bfec_handoff`` changed after ``202d781`` and were synthesized again, the handoff with 8 threads. The row of ``bfec_framer`` describes ``d5d0657``, where the input word register loads in every cycle and the configuration copies have no reset (see Layout). It was synthesized with ``SYN_THREADS=6`` while simulations of other work kept the machine at a load of 25 to 46. The register that held the previous word's signs now loads on the same valid bit as the first stage of the delay line and holds the same bits, so synthesis merged the two and the unit has 1,152 registers fewer than at ``325ef47``. The netlists of ``bfec_bch_dec`` and ``bfec_outer_dec`` were kept from the build of ``cf9b300``, because none of their sources has changed since then except a comment in ``syn/bfec.sdc`` and constants of ``bfec_pkg`` that they do not read. Their times are those of that build. For the layouts of ``48fc047``, ``bfec_regs``, ``bfec_bch_dec``, ``bfec_outer_dec`` and ``bfec_handoff`` were synthesized again (``make synth-<unit>``), and each netlist came out byte for byte equal to the one the table describes.

.. list-table:: Synthesis at the slow corner (``make synth-<unit>``, commit ``325ef47``)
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
     - 4,428
     - 938
     - 609
     - 0
     - 39
     - 171
     - 2 s
     - 0.08
   * - ``bfec_bch_dec``
     - 17,261
     - 576
     - 1,859
     - 0
     - 7
     - -49
     - 13 s
     - 0.15
   * - ``bfec_outer_dec``
     - 68,799
     - 6,477
     - 9,021
     - 0
     - 12
     - -139
     - 31 s
     - 0.37
   * - ``bfec_rx_out``
     - 160,890
     - 31,371
     - 44,675
     - 8
     - 2
     - 68
     - 1 min 39 s
     - 0.85
   * - ``bfec_tx``
     - 315,217
     - 54,843
     - 44,699
     - 0
     - 57
     - 172
     - 1 min 45 s
     - 1.77
   * - ``bfec_handoff``
     - 376,525
     - 64,109
     - 50,385
     - 0
     - 226
     - 372
     - 2 min 25 s
     - 2.02
   * - ``bfec_framer`` (``d5d0657``)
     - 567,672
     - 83,699
     - 81,354
     - 0
     - 115
     - 106
     - 4 min 10 s
     - 4.42
   * - ``bfec_ldpc_dec``
     - 1,775,709
     - 308,268
     - 235,048
     - 0
     - 241
     - 392
     - 12 min 25 s
     - 10.36
   * - ``bfec_sc_window`` (joined from its parts)
     - 2,101,812
     - 183,838
     - 618,496
     - 224
     - -188 (between parts)
     - see Full design
     - see Sub-module tops
     - 3.84 (largest part)

Cells include the macros. Area is the Liberty cell area and includes the macros: 22,015 um2 for the eight ``fakeram7_256x256`` of ``bfec_rx_out`` and 339,900 um2 for the 224 ``fakeram7_64x256`` of ``bfec_sc_window``. The window's figures are the sums over its top and parts, with ten ``bfec_bch_dec``. Its estimate is that of the window top, which is synthesized with the parts as black boxes and times the paths between them (1 min 43 s, 1.59 GiB). The window top has changed since ``325ef47`` (see Full design).

Synthesis checks its own steps. It proved every step for ``bfec_regs``, ``bfec_bch_dec``, ``bfec_ldpc_dec`` and the top's own logic. For ``bfec_outer_dec``, ``bfec_rx_out``, ``bfec_tx``, ``bfec_handoff`` and ``bfec_framer`` it checked a few steps by simulation only (at most 129 in any unit). Of the window top it left 140,757 of 147,233 word-level steps open, and of the records part 167 of 1,205. None of this replaces the equivalence check below, which was run on the routed units only.

Worst paths
~~~~~~~~~~~

Every unit meets the clock by the estimate, ``bfec_rx_out`` and ``bfec_bch_dec`` by less than 10 ps. These paths set the figures above and are the first to check when a unit is laid out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - RTL
     - Slack (ps)
   * - ``bfec_sc_window``
     - ``u_rec/o_rmw_lanes``
     - ``u_mem/i_col_read``
     - from the records part to the block memory part, through the window top
     - -188 (estimate of the window top)
   * - ``bfec_rx_out``
     - ``u_chk.job_list_r``
     - ``u_chk.o_set_fail``
     - ``bfec_rx_out_chk.sv`` line 112 to line 200
     - 2 (estimate)
   * - ``bfec_regs``
     - ``i_rst_n``
     - ``o_pslverr``
     - ``bfec_regs.sv``, input to output
     - 39 (estimate)
   * - ``bfec_bch_dec``
     - ``split_9_r``
     - ``log_10_r``
     - ``bfec_bch_dec.sv`` line 181 to line 212
     - 7 (estimate), -49 (ideal clock)
   * - ``bfec_outer_dec``
     - ``u_affine.elim_r[7]``
     - ``u_affine.o_roots``
     - ``bfec_outer_affine.sv`` line 166 to line 222, 41 levels
     - 12 (estimate), -139 (ideal clock)
   * - ``bfec_framer``
     - ``pair_valid_r[6]``
     - ``u_shift.mid_r``
     - ``bfec_framer.sv`` line 91 through the state machine's next offset (``bfec_framer_lock.sv`` line 108) to the aligner's coarse select (``bfec_framer_shift.sv`` line 36)
     - 115 (estimate)
   * - ``bfec_tx``
     - ``u_frame.u_gear.off_r``
     - ``u_frame.u_gear.coarse_r``
     - ``bfec_tx_gear.sv`` line 82 to the coarse shift register
     - 57 (estimate)
   * - ``bfec_handoff``
     - ``i_valid``
     - ``u_burst.rd_ptr_r``
     - ``bfec_handoff.sv`` to ``bfec_handoff_burst.sv``, the queue's read pointer
     - 226 (estimate)
   * - ``bfec_ldpc_dec``
     - ``valid_r[12]``
     - ``u_cnu.q_r``
     - ``bfec_ldpc_dec.sv`` line 34 to ``bfec_ldpc_cnu.sv`` line 91, the valid pipeline to a check-node input register
     - 241 (estimate)

The window row describes ``325ef47``. Since ``7d6b20d`` the window top meets the clock with 144 ps by its estimate, and the crossing in that row has no logic in the window top (see Full design).

The check-node tree, which missed by 278 ps with an ideal clock at ``cf9b300``, now keeps 392 ps, so the inner decoder is no longer the risk it was. The largest risk left is the window, whose parts are built alone for port budgets that paths between them cannot meet (see Sub-module tops).

Full design
~~~~~~~~~~~

``make synth`` builds the full design bottom-up. Every unit of ``bfec_top`` is synthesized alone, as by ``make synth-<unit>``. ``bfec_top`` is then synthesized with the units as black boxes, which leaves its own logic: the LLR input register, the registered receive resets with their copies for the window, and the port gates of the output stage. The top netlist is linked over the unit netlists as they are, with nothing synthesized again, and timed as a whole at the slow corner with ``syn/bfec.sdc``. Results go to ``build/syn/bfec_top/linked``, and ``build/syn/bfec_top/netlists.f`` lists the netlists that make up the design. A unit netlist is built again only when its sources, the constraints or the synthesis script change.

We do not synthesize ``bfec_sc_window`` whole, because it needed 14.5 GiB alone at ``cf9b300``. Its parts (``syn/modules.mk``) are synthesized alone instead: the scheduler, syndrome store, records, commit stage, tracker, delta queues, block memory, drain and one ``bfec_bch_dec``, which the ten decoder instances share. The window top is synthesized with these as black boxes, and the part netlists are appended to its own. Up to ``325ef47`` the window top also built the flip masks, which the block memory builds since ``64006b1``. A part taken alone gets the unit port budget on every port, unless ``syn/modules.mk`` names its own constraints (the commit stage, the delta queues, the drain, the tracker and, since ``7ae86cc``, the records part).

Three full runs were made. The latest describes ``3deb312``, with the window's crossings registered and the framer's configuration copies without a reset. The first describes commit ``202d781``. The second describes ``325ef47``, which adds the boundary registers below, the window's second timing pass on its commit stage and delta queues, and the lane-field fix of the block memory (see Gate-level simulation). For the second run, the netlists of ``bfec_regs``, ``bfec_handoff`` and ``bfec_top`` were built from ``5890599``, whose sources for these three are those of ``325ef47``. The commit stage, delta queues, block memory and window top were synthesized again (``make -j3 SYN_THREADS=3 synth``, 12 min 12 s with the link), and every other netlist was kept from the first run. Both links ran with ``tools/time_top.tcl`` as committed in ``4638fcc``.

.. list-table:: Full design linked from the unit netlists (``make synth``)
   :header-rows: 1

   * - Item
     - ``3deb312``
     - ``325ef47``
     - ``202d781``
   * - cells (macros included)
     - 5,330,679
     - 5,399,201
     - 5,493,414
   * - flops
     - 741,645
     - 740,481
     - 740,427
   * - area (um2, macros included)
     - 1,084,532
     - 1,087,719
     - 1,098,760
   * - macros
     - 232
     - 232
     - 232
   * - worst setup slack, ideal clock
     - -1,456.6 ps
     - -1,315.0 ps
     - -3,253.3 ps
   * - total negative slack
     - -3,998,072 ps
     - -63,992,495 ps
     - -80,863,916 ps
   * - link and timing
     - 8 min 3 s, 6.38 GiB peak
     - 8 min 10 s, 6.33 GiB peak
     - 8 min 42 s, 6.42 GiB peak

At ``3deb312`` every path between two units and between two window parts keeps positive slack in the linked timing (``build/syn/bfec_top/linked/crossing_pairs.txt``): the handoff into the window keeps 59.7 ps and the window's parts among themselves 687.4 ps. The unit netlists of ``bfec_ldpc_dec``, ``bfec_handoff``, ``bfec_tx``, ``bfec_rx_out``, ``bfec_outer_dec``, ``bfec_bch_dec`` and ``bfec_regs`` were built again for this run from unchanged sources, and each gave the cells and estimate of the table above. Three groups of paths are negative:

- All 1,000 worst endpoints start at the window top's slot table register ``slot_tab_r``, which drives 118 loads in the window top, and 68 more behind one inverter in the commit stages, with no buffer, so the linked timing gives its net a slew of 1.5 ns. The worst ends in the commit stages' event count (-1,456.6 ps), and others end in the records part, tracker, scheduler and drain. Each part alone takes the slot table at 100 ps by its constraints, and the routed commit stages accept it until 343 ps. The slot table changes only at the launch of a pass, so one registered copy for each part, as the receive reset has, would take the fan-out off these paths. That has not been done, and no layout of the window top shows that the net can be buffered within 343 ps.
- ``i_rx_tready`` into the output stage's correction count, -83.0 ps on two endpoints, with the same 833 ps input budget as the unit alone, which was routed with 103.4 ps of setup at WC.
- ``i_rst_n`` into the register file's read data, -16.4 ps on four endpoints, where the unit alone keeps 39 ps by its estimate and 144.5 ps routed.

Both port paths are negative only in the linked timing, whose wires are estimated from the area of the whole design.

The macros are 224 ``fakeram7_64x256`` and 8 ``fakeram7_256x256``. The link and its reports no longer need most of the machine. At ``cf9b300`` the same step reached 21.7 GiB (22,802,844 kB) and was stopped in the reports of paths between units. Those reports called ``report_checks`` for every ordered pair of units, from every cell of one unit to every cell of the other. The link itself takes 5.6 GiB, so the filters over millions of cells held about 16 GiB. The reports now go through the nets of ``bfec_top`` itself (20,918 at ``325ef47``), grouped by the unit that drives them, because the link flattens the units and every path from one unit into another passes one of these nets. The run logs time and memory after each step:

.. list-table:: Steps of the link at ``325ef47`` (``make synth``, ``STEP`` lines of ``build/syn/bfec_top/linked/time.log``)
   :header-rows: 1

   * - Step
     - Wall time
     - Resident after the step (GiB)
   * - read libraries
     - 0.1 s
     - 0.02
   * - read and link the nine netlists
     - 1 min 54 s
     - 5.63
   * - worst and total slack
     - 21 s
     - 5.81
   * - 40 worst paths, 1,000 worst endpoints
     - 39 s
     - 5.81
   * - slew, capacitance and fan-out violators
     - 16 s
     - 5.81
   * - boundary nets
     - 17 s
     - 5.81
   * - paths between units, 100 endpoints for each driving unit
     - 3 min 12 s
     - 6.33
   * - every negative endpoint through a boundary net
     - 19 s
     - 6.33
   * - paths at the top ports
     - 1 min 11 s
     - 6.33

The thread count was 4 in the first run and 3 in the second and was not varied on its own, so its share of the memory is not known. The largest unit synthesis, the inner decoder, peaked at 10.4 GiB.

The linked timing has no placement, no clock tree and no buffering of large nets, and its wires are estimated from the area of the whole design, which is far larger than that of any unit. It is pessimistic in the same way as the ideal-clock figures of the units, and more so. For example the path from ``i_penable`` to ``u_regs/u_ber.frames_r`` kept 129 ps in ``bfec_regs`` alone and -57 ps in the linked design of ``202d781``, with the same input budget and the same cells.

At ``325ef47`` the 1,000 worst endpoints all lie inside the window, from registers of the records part (``u_rec/ev_r``) to the write data pins of the block memory macros (``u_mem/.../u_macro/wd_in``), worst -1,315 ps. On these paths the stripe event picked a record out of the ring of the records part, the window top turned it into flip masks, and the block memory compared the lane slots and tested each mask against zero before the select of the 256 write data bits of each macro. Two nets on the way drove more than 240 loads each. The window top, synthesized with its parts as black boxes, missed by 188 ps by the estimate on the same crossing between parts (``u_rec/o_rmw_lanes`` to ``u_mem/i_col_read``).

Commit ``64006b1`` loads that record into registers of the records part one cycle before the data read and builds the flip masks inside the block memory, where they drive the macro enables but no longer the write data select (architecture notes of the window, section "Memory schedule"). No access moves to another cycle. The records part gains 1,114 flops and the window top keeps no logic on this crossing. The estimate then showed the next path between parts, from ``u_sched/o_busy`` through the pass launch to ``u_sched/i_set_valid``, with 8 ps, and commit ``7d6b20d`` takes the busy state out of that select. At ``7d6b20d`` the window top meets the clock with 144 ps by the estimate (``make synth-bfec_sc_window``, 8,542 cells and 4,027 flops against 67,616 and 4,027, 22 s, 0.57 GiB), and synthesis proved each of its steps. Its latest path runs from the event count of the commit stages straight to the window output, and the latest between two parts from the reliability lanes of the records part to the block memory (166 ps), both with the unit port budget at each end. The records part and the block memory alone are described under Sub-module tops. ``make synth`` has not been run since, so the linked figures above describe ``325ef47``.

Paths between units and at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every endpoint is counted once, by its worst path through a net of ``bfec_top``. Pairs that do not appear in the table had no endpoint among the 100 worst of their driving unit and no negative one. The row from the window to itself is a window output that the window also reads, whose net takes the top's name after the link.

.. list-table:: Worst paths between units at ``325ef47`` (``make synth``, ``build/syn/bfec_top/linked/crossing_pairs.txt``)
   :header-rows: 1

   * - From
     - To
     - Worst slack (ps)
     - Negative endpoints
     - Worst path
   * - top
     - ``u_rx_out``
     - -83.0
     - 2
     - ``i_rx_tready`` to ``u_axi.corr_count_r[5]``
   * - top
     - ``u_regs``
     - -16.4
     - 4
     - ``i_rst_n`` to ``rdata_r[4]``
   * - ``u_handoff``
     - ``u_sc_window``
     - 114.1
     - 0
     -
   * - top
     - top
     - 127.7
     - 0
     -
   * - top
     - ``u_tx``
     - 256.3
     - 0
     -
   * - ``u_rx_out``
     - top
     - 463.5
     - 0
     - ``u_axi.tkeep_r`` to ``o_rx_tkeep``
   * - ``u_sc_window``
     - ``u_sc_window``
     - 508.7
     - 0
     -
   * - ``u_sc_window``
     - ``u_rx_out``
     - 607.1
     - 0
     -
   * - ``u_framer``
     - ``u_handoff``
     - 785.3
     - 0
     -
   * - ``u_regs``
     - ``u_tx``
     - 971.6
     - 0
     -
   * - ``u_outer_dec``
     - ``u_rx_out``
     - 1,202.0
     - 0
     -
   * - ``u_ldpc_dec``
     - ``u_handoff``
     - 1,301.3
     - 0
     -

The paths to the top outputs keep at least 128 ps (``i_rst_n`` to ``o_pslverr``).

At ``202d781`` 16,384 endpoints had a negative worst path between units or from a top port. The window took 8,928 of them from the top's receive reset copy ``rx_rst_n_r[3]`` (worst -3,253 ps) and 1,708 from the handoff's block strobes (worst -336 ps, ``o_blk_start`` to ``u_sched/o_issue[23]``). The LLR input register took 5,729 from ``i_llr_valid`` (-188 ps), and ``i_rx_tready`` and ``i_penable`` took 3 and 16 (-129 and -57 ps). Each of these paths started at a flop or a port and lost its time in one unbuffered net. ``rx_rst_n_r[3]`` drove 389 loads in the window through one ``INVx1`` (2,372 ps) with a slew of 5.2 ns, and the next two gates of the scheduler's reset logic took another 1,885 ps behind that slew. The RTL of ``325ef47`` therefore gives the window one reset flop for its own logic, one for each part and one for each component decoder, and the handoff two flops for each block strobe, one for each load group of the window top. The LLR input register loads every cycle, so ``i_llr_valid`` drives only its valid bit, ``i_rx_tready`` reaches the output stage without the reset gate, and the register file decodes a configuration write in the setup phase. No unit changes a cycle. The reset, strobe and LLR-valid paths now meet in the linked timing, and ``i_rx_tready`` misses by 83 ps instead of 129.

The two negative port paths that remain start at a top input with the same 833 ps budget that the unit had alone, and end in the unit a few gates later. ``bfec_rx_out`` with the same RTL and budget was routed with 103 ps of setup slack at the slow corner (see Layout), so the miss of ``i_rx_tready`` is the pessimism of the linked timing. The ``i_rst_n`` path of ``bfec_regs`` keeps 39 ps by the unit's own estimate. Neither has been confirmed by a layout of the top.

Sub-module tops
---------------

``syn/modules.mk`` names the sub-modules that synthesis and the router take as tops, with their file lists, parameter overrides (``NAME=VALUE``) and layout settings. ``make synth-<module>``, ``make pnr-<module>`` and ``make eq-<module>`` work on them as on a unit. The window parts have thousands of pins on a small core, so their pins take every routing track.

The window parts below were built by ``make synth`` and describe commit ``325ef47``. The scheduler and tracker were synthesized for ``202d781`` with 2 threads beside the large units, and the commit stage, delta queues and block memory again for ``325ef47`` with 3 threads each, on a machine with little else running. The commit stage and delta queues now read their own port budgets (``syn/bfec_sc_win_commit.sdc``, ``syn/bfec_sc_win_dq.sdc``), and so does the tracker (``syn/bfec_sc_win_track.sdc``, see Layout). The syndrome store, records and drain are unchanged since ``cf9b300`` and kept their netlists, with the figures of the build that made them.

.. list-table:: Sub-modules synthesized alone at the slow corner (``make synth-<module>``)
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Area (um2)
     - Macros
     - Slack, estimate (ps)
     - Wall time
     - Peak memory (GiB)
   * - ``bfec_sc_win_sched``
     - 6,197
     - 744
     - 839
     - 0
     - 30
     - 10 s
     - 0.15
   * - ``bfec_sc_win_syn``
     - 694,140
     - 125,680
     - 101,785
     - 0
     - -731 (``i_rd_code`` to ``o_dr_syn``)
     - 13 min 43 s
     - 3.84
   * - ``bfec_sc_win_rec``
     - 129,051
     - 9,324
     - 17,854
     - 0
     - -520 (``i_tau`` to ``o_feed``)
     - 50 s
     - 1.27
   * - ``bfec_sc_win_commit``
     - 264,308
     - 14,776
     - 33,460
     - 0
     - 43
     - 1 min 41 s
     - 1.19
   * - ``bfec_sc_win_track``
     - 150,126
     - 2,048
     - 15,652
     - 0
     - -343 (``i_query_ofs`` to ``o_query_bit``)
     - 4 min 10 s
     - 1.04
   * - ``bfec_sc_win_dq``
     - 100,866
     - 12,128
     - 13,995
     - 0
     - 71
     - 30 s
     - 0.55
   * - ``bfec_sc_win_mem``
     - 451,365
     - 15
     - 397,837
     - 224
     - 0
     - 2 min 18 s
     - 2.59
   * - ``bfec_sc_win_drain``
     - 65,533
     - 9,336
     - 9,119
     - 0
     - 157
     - 2 min 8 s
     - 0.35

Cells and area include the macros. The negative slacks are paths from an input straight to an output of the part, which the unit port budget leaves 20% of the period. Inside the window these ports connect to registers of the neighbouring parts. The block memory netlist of ``325ef47`` has the same cells, flops and area as before the lane-field fix, which lies in the window top.

The records part and the block memory changed at ``64006b1`` (see Full design) and were synthesized again, each with 2 or 3 threads beside other jobs. The records part reads ``syn/bfec_sc_win_rec.sdc`` since ``7ae86cc``, which gives the pass state and the slot table 100 ps of input delay, because they come from registers, and the commit bits 1,783 ps, as the commit stages' budget leaves them.

.. list-table:: Parts changed after ``325ef47`` (``make synth-<module>``)
   :header-rows: 1

   * - Module
     - Commit
     - Cells
     - Flops
     - Area (um2)
     - Slack, estimate (ps)
     - Wall time
     - Peak memory (GiB)
   * - ``bfec_sc_win_rec``
     - ``7ae86cc``
     - 129,015
     - 10,438
     - 17,889
     - -16 (``i_q_last`` to ``o_feed``)
     - 2 min 49 s
     - 1.11
   * -
     - ``ffac77c``, budgets of ``9139123``
     - 125,162
     - 11,381
     - 17,803
     - 2 (``i_tau`` to ``feed_r``)
     - 1 min 13 s
     - 1.03
   * - ``bfec_sc_win_mem``
     - ``64006b1``
     - 453,808
     - 15
     - 402,193
     - 30
     - 11 min 34 s
     - 2.84

In the records part the commit bits into its ring keep 51 ps and the reliability lookup 90 ps, and the registers that now feed the block memory are not among the 200 latest endpoints on the ideal clock. At ``ffac77c`` the feed to the commit stages leaves registers, and the records part takes the pass state at 400 ps and the stripe events and decoder results at 1,200 ps (window note, section "Feed to the commit stages"). ``make synth-bfec_sc_win_rec`` then ends its latest path at the feed registers, and the lookup keeps 38 ps. With an ideal clock and wires by fan-out the ring's write enables from ``i_tau`` miss by up to 125 ps before any buffering. The latest path of the block memory runs from ``i_rmw_codes`` to a macro enable through the OR of the 48 positions of a lane, which synthesis chains for area while the unit budget leaves it time. With 150 ps of setup uncertainty instead of 50 ps (a constraint outside the repository, as for the commit stages in the window's architecture notes) the block memory meets the clock with 42 ps beyond the 100 ps kept.

The inner decoder's sub-module tops (``bfec_ldpc_cnu``, ``bfec_ldpc_layer`` with ``LAYER=0``, ``bfec_ldpc_codeword``) are in ``syn/modules.mk`` too. ``bfec_ldpc_codeword`` and the check-node tree with its extra register stage did not exist at ``cf9b300``, so these were built from commit ``da9d0d1`` with this flow, and the figures below describe that commit. Two small changes of the decoder came after it (the odd tree node and the last message-delay stage).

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
     - Commit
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
     - ``48fc047``
     - 40.8 x 40.8
     - 10,842
     - 5,310
     - 0
     - 0
     - 144.5
     - 50.0
     - 261.9
     - 15.8
   * - ``bfec_bch_dec``
     - ``48fc047``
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
     - ``48fc047``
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
     - ``202d781``
     - 320.2 x 320.2
     - 474,524
     - 202,004
     - 0
     - 0
     - 103.4
     - 65.2
     - 734.8
     - 9.6
   * - ``bfec_tx``
     - ``69cb6d3``
     - 319.2 x 319.2
     - 761,523
     - 373,165
     - 0
     - 0
     - 41.4
     - 47.1
     - 214.0
     - 13.9
   * - ``bfec_handoff``
     - ``48fc047``
     - 383.4 x 383.4
     - 1,049,838
     - 493,438
     - 0
     - 0
     - 44.7
     - 35.0
     - 691.9
     - 10.3
   * - ``bfec_framer``
     - ``d5d0657``
     - 429.2 x 429.2
     - 1,523,646
     - 899,864
     - 0
     - 0
     - 47.3
     - 49.3
     - 660.3
     - 9.5

Instances include tap, fill and decap cells and the buffers that repair adds. The total negative slack was 0 at both corners for every unit in the table.

The rows of ``48fc047`` come from one round of ``make pnr-<unit>`` with ``PNR_CORES=6``. ``bfec_handoff`` ran in the large lane, and the three small units ran one after another beside it, while simulations of other work kept the machine at a load of 10 to 52. Each of the four met setup and hold at both corners with no unrouted net and no router DRC violation, and in the same run its routed netlist was proved equal to its RTL and left reset with every control output known. ``bfec_bch_dec`` and ``bfec_outer_dec`` were routed from the same netlists as in their earlier layouts, and the router gave the same slacks to the tenth of a picosecond.

.. list-table:: Run times of the layouts of ``48fc047`` and ``69cb6d3`` (``make pnr-<unit>``)
   :header-rows: 1

   * - Unit
     - ``PNR_CORES``
     - Floorplan to corner report
     - Whole target
     - Peak memory of the layout
     - Hold buffers (clock tree, global route)
   * - ``bfec_regs``
     - 6
     - 2 min 3 s
     - 2 min 12 s
     - 0.4 GB
     - 371, 39
   * - ``bfec_bch_dec``
     - 6
     - 4 min 46 s
     - 11 min 12 s
     - 0.5 GB
     - 118, 50
   * - ``bfec_outer_dec``
     - 6
     - 11 min 20 s
     - 12 min 53 s
     - 1.3 GB
     - 117, 121
   * - ``bfec_handoff``
     - 6
     - 30 min 18 s
     - 34 min 46 s
     - 6.1 GB (6,099,612 kB)
     - 37,074, 6,139
   * - ``bfec_tx``
     - 8
     - 17 min 17 s
     - 21 min 14 s
     - 5.6 GB (5,614,764 kB)
     - 18,502, 8,342

The whole target includes the equivalence check and the reset check, and for the handoff and the transmit path their synthesis (1 min 2 s with ``SYN_THREADS=6`` and 1 min 19 s with 8). The three small units had been synthesized by ``make synth-<unit>`` just before. The equivalence check of ``bfec_bch_dec`` took 6 min 20 s at a load of about 50, against 1 min 38 s at ``cf9b300``.

``bfec_handoff`` is laid out with its own settings from ``syn/modules.mk``, a core at 35% utilization and pins on every track. Its first attempt, at ``202d781``, stopped at pin placement, because 24,404 pins do not fit the 14,052 positions that a core at 45% utilization has at every second track. Hold repair found 2,672 endpoints short at the clock tree stage and inserted 37,074 buffers, then 1,268 after global route with 6,139 buffers. The global route first overflowed on 6,465 tracks and ended with one track over on one edge. Detailed routing, where the layout peaked, finished with no violation. The worst setup path at the slow corner keeps 44.7 ps. It runs from the input ``i_cw[671]`` into the adder tree of the correction count (``u_corr.leaf_r[27]``), and 25 of its cells are hold buffers (911 ps), because the clock reaches that register 348 ps after the ideal edge while the input's minimum delay of 20 ps is taken from the ideal edge. The framer keeps its late inputs off such paths in the RTL (below). The routed netlist has 477,293 cells without tap and fill cells.

``bfec_tx`` was laid out at ``69cb6d3``, whose transmit sources are those of ``48fc047``, with ``PNR_CORES=8`` at a load of 4 to 12, after the other layouts had ended. The first start stopped at the end of clock tree synthesis, when the disk was full for a moment, and the second started again from an empty folder. Synthesis gave the netlist of ``325ef47`` byte for byte (1 min 19 s). Hold repair found 2,137 endpoints short at the clock tree stage and inserted 18,502 buffers, then 2,062 after global route with 8,342 buffers. The global route first overflowed on 34,095 tracks and ended with 1,845 edges over their adjusted capacity, each with free tracks left. Detailed routing, where the layout peaked, finished with no violation. The worst setup path at the slow corner keeps 41.4 ps and runs from ``i_tx_en`` straight to ``o_line_valid``, a path that the port budgets leave 20% of the period. The earlier layout, at ``cf9b300`` or earlier and before the path resets were registered (``c65801d``), took 55 min 27 s with ``PNR_CORES=6`` at a load of 40 to 80 and peaked at 5.4 GB.

``bfec_rx_out`` took 18 min 11 s from floorplan to the corner report at ``202d781`` with ``PNR_CORES=8``, and peaked at 3.1 GB. Its routed netlist was proved equal to its RTL and passed the reset check in the same run of ``make pnr-bfec_rx_out`` (22 min 13 s in all). Its fast-corner hold slack (9.6 ps) is below the 10 ps margin that hold repair aims at but not negative, so the layout passes. ``make pnr`` (both small units with synthesis and equivalence) took 6 min 51 s at ``cf9b300``.

``bfec_framer`` meets setup and hold at both corners at ``d5d0657``, where the input word register loads in every cycle and the configuration copies have no reset. The first keeps ``i_valid`` off the 5,760 enables of that register and the second keeps ``i_rst_n`` off the copies, and both inputs arrive behind hold buffers (see ``doc/arch/framer.rst``). Hold repair inserted 117,618 buffers at the clock tree stage and 21,474 after global routing. The worst setup path at the slow corner runs between registers, from the input word register ``word_r`` into the correlator's segment counts (``u_corr.seg_count_r``). The worst hold path at the fast corner lies in the LLR delay line (``delay_r[3]`` to ``delay_r[4]``), and its 9.5 ps are below the 10 ps margin that repair aims at but not negative. The layout ran with ``PNR_CORES=6`` while simulations of other work kept the machine at a load of about 20 to 45. The routed netlist has not been proved equal to its RTL, because the equivalence check in the same run ended at its wall budget without a verdict.

.. list-table:: ``bfec_framer`` at ``d5d0657``
   :header-rows: 1

   * - Figure
     - Result
     - Make target
   * - netlist
     - 567,672 cells, estimate 115 ps
     - ``make synth-bfec_framer``
   * - setup at WC, worst and total
     - 47.3 ps, 0 ps
     - ``make pnr-bfec_framer``
   * - hold at WC
     - 49.3 ps
     - ``make pnr-bfec_framer``
   * - setup at BC
     - 660.3 ps
     - ``make pnr-bfec_framer``
   * - hold at BC, worst and total
     - 9.5 ps, 0 ps
     - ``make pnr-bfec_framer``
   * - unrouted nets, router DRC violations
     - 0 of 899,864, 0
     - ``make pnr-bfec_framer``
   * - time from netlist to corner report
     - 58 min 29 s
     - ``make pnr-bfec_framer``
   * - peak memory
     - 9.3 GiB (9,746,532 kB), in detailed routing
     - ``make pnr-bfec_framer``
   * - equivalence of the routed netlist with the RTL
     - no verdict: the wall budget of 3,600 s ran out (exit 2), at up to 14.7 GB
     - ``make pnr-bfec_framer``
   * - reset check of the routed netlist
     - pass, 33 checks, 5 s, 0.9 GB
     - ``make gls-reset-routed-bfec_framer``

``bfec_outer_dec``, ``bfec_rx_out``, ``bfec_tx``, ``bfec_handoff`` and ``bfec_framer`` are past 40,000 cells and were laid out whole from the same config and constraints, by ``make pnr-<unit>``. They are not part of ``make pnr``.

Sub-modules are laid out by ``make pnr-<module>`` with the same config and constraints. The window parts and the inner decoder's sub-modules place their pins on every routing track (``PLACE_PINS_ARGS`` in ``syn/modules.mk``), because the first attempt at ``bfec_sc_win_drain`` stopped at pin placement with 9,389 pins for 6,036 positions.

.. list-table:: Routed sub-modules (``make pnr-<module>``)
   :header-rows: 1

   * - Module
     - Size
     - Commit
     - Die (um)
     - Instances
     - Signal nets
     - Unrouted
     - DRC
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Time
     - Peak memory (GB)
     - ``PNR_CORES``
   * - ``bfec_sc_win_drain``
     - full
     - ``cf9b300``
     - 146.4 x 146.4
     - 189,364
     - 126,051
     - 0
     - 0
     - 578.2
     - -52.8
     - 895.1
     - -53.1
     - 36 min 42 s
     - not recorded
     - not recorded
   * - ``bfec_sc_win_drain``, second attempt
     - full, ``syn/bfec_sc_win_drain.sdc``
     - ``a83832a``
     - 146.4 x 146.4
     - 174,414
     - 90,689
     - 0
     - 0
     - 662.7
     - 44.5
     - 897.0
     - 18.5
     - 3 min 51 s with synthesis and equivalence
     - 2.0
     - 8
   * - ``bfec_sc_win_sched``
     - full
     - ``48fc047``
     - 47.2 x 47.2
     - 15,132
     - 6,912
     - 0
     - 0
     - 153.9
     - 68.6
     - 699.8
     - 27.7
     - 1 min 42 s with synthesis and equivalence
     - 0.43
     - 6
   * - ``bfec_sc_win_dq``
     - full, ``syn/bfec_sc_win_dq.sdc`` with a minimum input delay of 120 ps
     - ``edc7dec``
     - 180.4 x 180.4
     - 287,531
     - 176,157
     - 0
     - 0
     - 493.2
     - 64.4
     - 865.8
     - 33.9
     - 9 min 6 s with equivalence
     - 2.4
     - 6
   * - ``bfec_sc_win_commit``
     - full, ``syn/bfec_sc_win_commit.sdc``
     - ``93df988``
     - 279.8 x 279.8
     - 684,882
     - 336,696
     - 0
     - 0
     - 24.4
     - 35.7
     - 257.1
     - 10.8
     - 28 min 24 s with synthesis and equivalence
     - 5.1
     - 3
   * - ``bfec_sc_win_track``
     - full, ``syn/bfec_sc_win_track.sdc`` with the unit minimum delay
     - ``346debc``
     - 188.8 x 188.8
     - 355,344
     - 173,633
     - 0
     - 0
     - -9.0
     - 140.6
     - 376.1
     - 58.5
     - 18 min 22 s, stopped at the slack check
     - 2.7
     - 6
   * - ``bfec_sc_win_track``, second attempt
     - full, ``syn/bfec_sc_win_track.sdc``
     - ``35c3c4e``
     - 188.8 x 188.8
     - 352,350
     - 171,789
     - 0
     - 0
     - 33.3
     - 121.7
     - 391.4
     - 87.1
     - 15 min 19 s with synthesis and equivalence
     - 2.7
     - 6
   * - ``bfec_sc_win_rec``, second attempt
     - full, ``syn/bfec_sc_win_rec.sdc``, core at 9%
     - ``79ac866``
     - 449.8 x 449.8
     - 926,673
     - 232,458
     - 0
     - 0
     - -155.4
     - 30.6
     - 77.1
     - 11.6
     - 11 min 46 s, stopped at the slack check
     - 4.1
     - 6
   * - ``bfec_sc_win_rec``, third attempt
     - full, ``syn/bfec_sc_win_rec.sdc``, core at 9%
     - ``21c8d93``
     - 448.8 x 448.8
     - 925,585
     - 230,115
     - 0
     - 0
     - -39.1
     - 46.8
     - 162.4
     - 12.6
     - 14 min 46 s, stopped at the slack check
     - 3.8
     - 3
   * - ``bfec_sc_win_rec``, fourth attempt
     - full, ``syn/bfec_sc_win_rec.sdc`` with a minimum input delay of 145 ps, core at 9%
     - ``2b7693c``
     - 448.8 x 448.8
     - 923,327
     - 229,592
     - 0
     - 0
     - 65.6
     - 32.6
     - 208.5
     - 11.4
     - 25 min from synthesis to the reset check, beside other layouts
     - 3.8
     - 3
   * - ``bfec_ldpc_cnu``
     - one check-node unit
     - ``da9d0d1``
     - 39.7 x 39.7
     - 10,842
     - 5,711
     - 0
     - 0
     - 306.5
     - 42.2
     - 774.7
     - 13.8
     - 4 min 55 s
     - not recorded
     - not recorded
   * - ``bfec_ldpc_layer``
     - one layer stage of one codeword (``LAYER=0``)
     - ``da9d0d1``
     - 149.2 x 149.2
     - 184,452
     - 108,648
     - 0
     - 0
     - 126.5
     - 64.8
     - 702.0
     - 21.7
     - 23 min 17 s
     - not recorded
     - not recorded
   * - ``bfec_ldpc_cnu``
     - one check-node unit
     - ``da91404``
     - 39.7 x 39.7
     - 10,842
     - 5,711
     - 0
     - 0
     - 306.5
     - 42.2
     - 774.7
     - 13.8
     - 1 min 35 s with synthesis and equivalence
     - 0.41
     - 6
   * - ``bfec_ldpc_layer``
     - one layer stage of one codeword (``LAYER=0``)
     - ``346debc``
     - 151.0 x 151.0
     - 191,393
     - 114,856
     - 0
     - 0
     - 428.6
     - 62.9
     - 846.9
     - 24.6
     - 6 min 19 s with synthesis and equivalence
     - 1.6
     - 6
   * - ``bfec_sc_win_syn`` (``make pnr-bfec_sc_win_syn``)
     - full, ``syn/bfec_sc_win_syn.sdc``
     - ``33afcff``
     - not reached (core of 224,585 um2)
     - not reached
     - not reached
     - not routed
     - not routed
     - not timed
     - not timed
     - not timed
     - not timed
     - stopped in global placement after 9 min 45 s
     - 5.1 when stopped
     - 3
   * - ``bfec_sc_win_mem`` (``make pnr-bfec_sc_win_mem``)
     - full, ``syn/bfec_sc_win_mem.sdc``, 224 macros placed by the flow
     - ``e5529ba``
     - not reached (core of 913,657 um2)
     - not reached
     - not reached
     - not routed
     - not routed
     - not timed
     - not timed
     - not timed
     - not timed
     - stopped in global placement after 37 min 38 s with synthesis
     - 5.4 when stopped
     - 3
   * - ``bfec_sc_win_sched`` (``make pnr-bfec_sc_win_sched``)
     - full, ``syn/bfec_sc_win_sched.sdc``
     - ``e5529ba``
     - 47.4 x 47.4
     - 15,069
     - 6,880
     - 0
     - 0
     - 22.4
     - 68.6
     - 135.3
     - 25.6
     - 1 min 34 s with synthesis, equivalence and reset check
     - 0.43
     - 3
   * - ``bfec_sc_win_track`` (``make pnr-bfec_sc_win_track``)
     - full, ``syn/bfec_sc_win_track.sdc``
     - ``e5529ba``
     - 188.8 x 188.8
     - 352,350
     - 171,789
     - 0
     - 0
     - 33.3
     - 121.7
     - 391.4
     - 87.1
     - 13 min 18 s with synthesis, equivalence and reset check
     - 2.7
     - 3

``bfec_sc_win_drain`` misses hold at both corners on about 8,000 endpoints, by up to 53 ps, in the table's attempt from commit ``cf9b300``. Each is a path from an input port, which the constraints give a minimum delay of 20 ps, through a few gates into a row register whose clock arrives 140 ps (BC) or 218 ps (WC) after the ideal edge. Hold repair inserted 16,684 buffers at the clock tree stage and stopped at its buffer limit. The input budget assumes an ideal clock at the launching neighbour, while the router measures a propagated clock at the capturing register, so a block whose inputs feed registers almost directly misses hold by about its clock insertion delay. Equivalence and the reset check were not run on the drain, because ``make pnr-<module>`` stops at the failed slack check.

Inside the window every drain input is launched by a block memory macro or a register on the same clock tree as the drain's rows. For the second attempt ``syn/bfec_sc_win_drain.sdc`` is therefore read after ``syn/bfec.sdc`` for the drain alone, by synthesis and layout. It gives every input a minimum delay of 120 ps, the smaller insertion delay of the first attempt less 20 ps for skew between branches. The units keep their constraints and port budgets. Synthesis does not time hold, so the drain netlist was kept and not synthesized again for this file. The second attempt was laid out from commit ``a83832a`` (the drain's RTL is that of ``325ef47``) by ``make pnr-bfec_sc_win_drain PNR_CORES=8`` with the machine to itself. It met setup and hold at both corners with no unrouted net and no router DRC violation, and its routed netlist was proved equal to its RTL. It took 3 min 51 s from synthesis to the equivalence verdict and peaked at 2.0 GB, against 36 min 42 s for the first attempt, whose hold repair had inserted 16,684 buffers. ``make pnr-<unit>`` then ran the reset check for units only. It was run later on the copy of the routed netlist that the equivalence check kept (see Reset check of sub-modules).

The drain's file now also takes the store's syndromes at 1,933 ps, where the store delivers them, and holds the read addresses to 300 ps and the memory read strobe to 400 ps, where the store and the block memory take them. The drain has not been laid out with these budgets yet.

The other rows name the commit they were laid out from. Up to the tracker's first attempt the RTL is that of ``48fc047``, which holds the two decoder changes after ``da9d0d1`` (the odd tree node and the last message-delay stage), and later rows take the RTL of ``d2e80f0``, where the tracker is unchanged. Each ran as ``make pnr-<module> PNR_CORES=6`` while a unit layout held the large lane, on a machine shared by the whole team at a load of 40 or more. The time runs from the start of the target to the equivalence verdict, with synthesis where the netlist was out of date, and the peak is the resident memory of the largest process. Every one of them that passed the slack check was proved equal to its RTL by the last step of the target.

The scheduler reads ``syn/bfec_sc_win_sched.sdc`` (see Crossings inside the window). Its issue register must be out by 250 ps, so that the window top can select the read slot before the 300 ps at which the store, the queues and the tracker take the issue. The pass state and last stripe must be out by 400 ps, the launch arrives at 900 ps, the handoff's strobe at the unit budget with the window top's gates behind it, and the stale returns arrive at 1,733 ps, the latest that the commit stages' budget allows. Laid out at ``e5529ba`` by ``make pnr-bfec_sc_win_sched PNR_CORES=3``, it meets both corners. Its worst setup path at WC runs from ``i_ret_stale[4]`` into the unreplayed count (22.4 ps), and its issue register reaches the ports at 220 ps. The estimate of synthesis had missed by 24 ps on that register, which the router closed by sizing. Hold repair inserted 24 buffers at the clock tree stage and 64 after global routing. The routed netlist was proved equal to its RTL and passed all 33 reset checks in the same run.

The syndrome store reads ``syn/bfec_sc_win_syn.sdc``. Its decoder reads arrive with the scheduler's issue register, its drain addresses with the drain's output stage, and its drain syndromes go straight into the drain's output registers, so the path from a read to ``o_dr_syn``, which missed by 731 ps with the unit budget, now has 1,633 ps. Synthesized with these budgets at ``33afcff`` (``make synth-bfec_sc_win_syn SYN_THREADS=3``, 7 min 33 s, 4.1 GiB), the store has 690,384 cells and 125,680 flops and meets the clock with 4 ps by the estimate. Its latest path now runs from the column slot ``i_csyn_slot``, which arrives at 900 ps, into a syndrome register. The synthesized netlist passes all 33 reset checks (``make gls-reset-bfec_sc_win_syn``, 16 s, 1.4 GB).

The store is not laid out. ``make pnr-bfec_sc_win_syn PNR_CORES=3`` at ``33afcff`` peaked at 4.7 GB in the floorplan (4 min 31 s, with the timing repair of the netlist) and had reached 5.1 GB at the 60th iteration of global placement when we stopped it, 9 min 45 s after its start, because the small lane is meant for jobs up to 5 GB and the peak of a layout comes later, in routing. The store has no parameters, so it cannot be laid out at a reduced size without a change to its RTL. It belongs in the large lane.

The block memory reads ``syn/bfec_sc_win_mem.sdc``. Its access inputs arrive with the registers that drive them, and its read buses must be through by the 833 ps at which the records part and the drain take them. Synthesized at ``e5529ba`` (4 min 15 s, 2.9 GB) it has 451,913 cells with its 224 macros and meets the clock with 8 ps by the estimate, on the path from ``i_rmw_codes`` to a macro enable. ``make pnr-bfec_sc_win_mem PNR_CORES=3`` at ``e5529ba`` took 3 min 28 s and 3.8 GB for the floorplan (a core of 913,657 um2 at 45% utilization) and 17 min 11 s for the flow's macro placement, which reported about 698,000 wires more than the channels between the macros take. It was stopped in global placement at 5.4 GB, 37 min 38 s after its start, synthesis included. The macro settings of ``syn/config.mk`` (halo of 2 um, the fakeram LEF and Liberty files in both corners) were taken as they are. The block memory belongs in the large lane too.

The delta queues read ``syn/bfec_sc_win_dq.sdc``. The queries come from the scheduler's issue register, and the slot through the window top's select on the slot table, at 300 ps. The pushes arrive at 1,933 ps, the latest that the commit stages' budget allows, and go straight into the input stage. The heads and counts must be out by 300 ps, where the store and the commit stages take them, and the query hits by 1,300 ps, where the tracker needs them. These budgets are newer than the layout in the table, which kept the unit budget on the pushes, heads and counts and gave the hits 300 ps. The queues have not been laid out with them yet. Every input is launched by a register on the window's clock tree, and the input stage takes the pushes straight into registers, so the inputs also get a minimum delay. Their layout used the drain's 120 ps. The part's own clock reaches its registers 126 ps after the ideal edge at BC at the earliest (205 ps at WC), so the drain's rule gives 106 ps, and the file now says 100 ps. The same routed layout timed again with 100 ps keeps 44.4 ps of hold slack at WC and 31.0 ps at BC, on a push into the input stage. One minimum delay cannot follow both corners, so hold repair still buffered the input paths at WC, where the clock arrives about 100 ps later than at BC. It inserted 24,180 buffers at the clock tree stage, where it stopped at its buffer limit, and 27,927 after global routing, and the slack check still passed.

The commit stages read ``syn/bfec_sc_win_commit.sdc``. The stale bits arrive at 1,733 ps, because the query path starts at the commit stages' own query registers and passes the tracker's select of one bit in 2,048, and go through one OR into the stale registers. Since ``ac4f423`` the queue count is registered one-hot before the decision, loaded from a count that the queues work out a cycle ahead (window note, section "Commit stages"). Its input ``i_dq_count_next`` is budgeted at 450 ps, the 405 ps at which the queues' layout delivered their decoded count at WC plus 45 ps of wire, and it ends at that register. The pushes now also feed the queues' look-ahead, so they must leave by 1,240 ps (an output delay of 843 ps). With 943 ps, synthesis estimated a miss of 46 ps on the XOR of the crossing values into ``o_push``, and with 843 ps it met by 8 ps (``make synth-bfec_sc_win_commit``, 269,995 cells and 14,939 flops, 1 min 35 s, 1.3 GB). The inputs keep the drain's minimum delay of 120 ps. Since ``i_slot_tab`` has a maximum delay of 100 ps, below that minimum, the timer swaps the two on its 18 bits and warns.

The layout of ``93df988`` (``make pnr-bfec_sc_win_commit PNR_CORES=3`` in the small lane, beside other layouts) meets both corners with no unrouted net and no router DRC violation. The worst setup path at WC is now a push, from ``u_x_commit_r`` to ``o_push[1371]`` with 24.4 ps to spare, and the worst hold path is register to register (``p2_own_sel_r`` to ``u_own_sel_r``, 10.8 ps at BC). Hold repair inserted 7,682 buffers at the clock tree stage and 3,368 after global routing. The layout took 23 min 35 s from the netlist to the corner report and peaked at 5.1 GB in detailed routing, just above the 5 GB of the small lane. The routed netlist was proved equal to its RTL in 3 min 11 s, and it leaves reset with every control output known in all 33 checks (``make gls-reset-routed-bfec_sc_win_commit``), as does the synthesized netlist (``make gls-reset-bfec_sc_win_commit``). On the routed design the count input reaches ``count_is_r`` at 1,138 ps at WC, most of it hold buffers behind the 450 ps budget, with 1,141 ps to spare, and the pushes leave by 1,166 ps. These two figures were read from the worst path through each port group of the routed design. ``make port-times-bfec_sc_win_commit`` gives every port of the part in the same way and was not run on this layout.

The check-node unit gave the same figures on the RTL of ``48fc047`` as on that of ``da9d0d1``, and its netlist has the same 4,522 cells and 652 flops, so the odd tree node changed no gate count. The layer stage now registers its messages inside the stage. Its netlist has 75,154 cells and 11,456 flops against 73,655 and 10,944 at ``da9d0d1``, and its setup slack at WC grew from 126.5 to 428.6 ps, with the worst path from ``i_post`` into a check-node register.

The tracker reads ``syn/bfec_sc_win_track.sdc``. Its query path is one register-to-register path of the commit stages that passes the tracker's select of one bit in 2,048, so both ends of its budget come from the commit stages' layout, timed in their clock. The queries leave at 1,056 ps at WC and the stale bits must be in by 1,828 ps, which leaves the tracker 772 ps (input delay 1,060 ps, output delay 210 ps). The queued flags come from the delta queues' compare, which their layout delivers 940 ps after queries that the scheduler's layout delivers within 300 ps, so they arrive at 1,300 ps. The marks arrive at 730 ps, the commit stages' figure for their mark register. The first attempt kept the unit minimum delay of 20 ps and missed setup at WC by 9.0 ps on one endpoint, from ``i_queued[2]`` into ``bit_r[1876]``. Of that path's 940 ps, about 340 ps were hold buffers, two behind the input and eight in front of the register, which hold repair had inserted for the short paths from the other inputs into the same stale bits. The part's clock reaches those registers 116 ps after the ideal edge at BC and 195 ps at WC, while the unit minimum delay assumes an ideal launching clock. The select itself met with the commit stages' budget. The second attempt gives every input a minimum delay of 95 ps, the part's earliest insertion less 20 ps. Hold repair then inserted 10 buffers at the clock tree stage and 671 after global routing, against 842 and 1,053 in the first attempt, and the tracker met both corners. The tracker was laid out again at ``e5529ba``, with the RTL and constraints of its second attempt, by ``make pnr-bfec_sc_win_track PNR_CORES=3``. Synthesis gave the same 144,769 cells, and the router gave the same figures to the tenth of a picosecond. The worst path at WC is still the select itself (``i_query_ofs[9]`` to ``o_query_bit[4]``), with 33.3 ps of the 772 ps to spare. The routed netlist was proved equal to its RTL and passed all 33 reset checks in the same run.

``make pnr-<module>`` does not run the reset check. The reset benches for the parts, which are not yet in this tree, were run on these routed netlists in place (``make gls-reset-routed-<module>``), with 33 checks for a window part and 16 for the check-node unit, whose outputs have no reset and are checked once the first word has passed. The scheduler, delta queues and check-node unit passed. The commit stages failed one check of 33, with ``o_ev_refused[0]`` unknown in the first cycle after a one-cycle reset, as on their synthesized netlist. That layout describes ``48fc047``, and the RTL has since held the event registers at zero in the cycle after a reset (``4beddbc``).

The records part was laid out twice from the RTL of ``d2e80f0``, whose access record registers the crossing to the block memory. The first attempt stopped at pin placement, because 35,473 pins do not fit the 16,828 positions at every track around a core at 45% utilization, and the second, on a core at 9% (``syn/modules.mk``), missed setup at WC by 155.4 ps from ``i_q_last[5]`` to ``o_feed[615]``, where the compare with the last stripe number gated every bit of the feed through a chain of seven inverters.

The third attempt (RTL of ``21c8d93``, whose logic is that of ``ffac77c``) takes the feed from registers (window note, section "Feed to the commit stages"). It missed setup at WC by 39.1 ps (total -323.9 ps) from ``i_tau[1]`` into ``feed_r[782]``, behind 230 ps of hold buffers, and on two paths from ``i_rst_n`` into the reset of the feed registers behind 481 ps of hold buffers. The hold buffers came from the minimum input delay of 100 ps, taken from the delta queues, while this part's clock reaches its registers 165 to 195 ps after the edge at BC. The fourth attempt (``make pnr-bfec_sc_win_rec PNR_CORES=3`` at ``2b7693c``, RTL unchanged) takes the minimum input delay from the part's own earliest insertion, 165 ps less 20 ps for skew, as for the tracker. It meets both corners (WC setup 65.6 ps, WC hold 32.6 ps, BC setup 208.5 ps, BC hold 11.4 ps) with no unrouted net and no router DRC violation, its routed netlist was proved equal to its RTL, and it leaves reset with every control output known (``make gls-reset-routed-bfec_sc_win_rec``). No path from ``i_q_last`` reaches an output any more.

Units not laid out whole
~~~~~~~~~~~~~~~~~~~~~~~~

We do not lay out ``bfec_ldpc_dec`` (1,775,709 cells) or ``bfec_sc_window`` (2,190,336 cells and 224 macros) whole. ``bfec_handoff``, with 376,525 cells, took 30 minutes and 6.1 GB on 6 cores at ``48fc047``. At the same memory for each cell the inner decoder would need about 29 GB and the window more, against 24 GB on a shared machine, and at the same time for each cell the inner decoder alone would take over two hours. Their parts are laid out alone instead (see the table above):

- Inner decoder: one check-node unit (``bfec_ldpc_cnu``, 4,522 cells) and one layer stage of one codeword (``bfec_ldpc_layer`` with ``LAYER=0``, 75,154 cells), each at ``48fc047`` and before at ``da9d0d1``. Not laid out this round: ``bfec_ldpc_codeword``, a large-lane job.
- Window: the scheduler (6,228 cells) and the tracker (144,769) at ``e5529ba``, the commit stages (269,995) at ``93df988``, the delta queues (100,866) with the RTL of ``48fc047``, and the drain (65,533) at ``325ef47``. The records part (125,162 cells) met both corners in its fourth layout, at ``2b7693c``. Not laid out: the syndrome store (690,384 cells) and the block memory (451,913 cells with 224 macros), whose layouts went past 5 GB in global placement and were stopped (above), and the window top. Neither part has parameters that would lay it out smaller without a change to its RTL, so both need a layout with the machine to itself.

Every part listed met setup and hold at both corners, with no unrouted net and no router DRC violation, and was proved equal to its RTL. A part alone is timed against its own clock tree and its neighbours' budgets, so the window's paths between parts are closed only as far as the budgets and the routed port times agree (see below). The queue count no longer crosses from the delta queues into the commit decision within a cycle, because the commit stages register a count that the queues work out one cycle ahead (see the commit stages above). The pushes feed that look-ahead instead, budgeted at 1,240 ps out of the commit stages, which their layout of ``93df988`` meets, and at 1,285 ps into the queues, whose layout predates the look-ahead.

Crossings inside the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A path between two window parts is timed only in halves, each half in the layout of its own part against the port budget that the part reads. Every port that meets another part has a budget in ``syn/bfec_sc_win_*.sdc``, with a comment that names the neighbour and its figure. A neighbour's register output is taken at 300 ps after the edge, its clock insertion and clock-to-output at WC. For every crossing the driver's output delay and the receiver's input delay add up to at least the period less the setup uncertainty (2,033 ps), so the time the driver may use and the time the receiver may use add up to no more than 2,033 ps. The exceptions are the query loop between the commit stages and the tracker, the marks, and the records part's ports in this tree (see below). Ports that meet the window's own ports keep the unit budget of ``syn/bfec.sdc``.

The budgets only show that the two sides were asked for consistent figures. The crossings are checked on the routed layouts. ``make port-times-<module>`` reads a routed part from the flow's final DEF, constraints and SPEF with OpenROAD's timer at WC (``syn/port_times.tcl``) and writes ``build/pnr/<module>/port_times.txt``. For every output it gives the arrival of the latest path. For every input it gives the latest arrival that still meets the input's worst endpoint, which is the input delay plus that endpoint's setup slack. Both are taken from the ideal clock edge and include the part's own clock insertion, and the worst bit of each bus is listed. A port with no constrained path (a constant output, for example) is listed as having none. ``PORT_TIMES_PNR_BUILD`` may name the layout folder of another build.

In the table the driver's time is the output arrival of its worst bit. The receiver's time is 2,033 ps less the latest arrival of its worst input bit, because that latest arrival already holds the 50 ps of setup uncertainty. A crossing fits when the two add up to no more than 2,033 ps, that is, when the driver's output arrives no later than the receiver's input may. Each part is timed on its own clock tree from an ideal edge, so the skew between the parts' trees, the wire between them and any logic of the window top on the way are not in the figures. Ports of the window itself count with the unit budget of 833 ps on the other side. The figures of the scheduler and the tracker are from their layouts at ``e5529ba`` in the table of routed sub-modules above.

.. list-table:: Crossings between window parts at WC (``make port-times-<module>``)
   :header-rows: 1

   * - Crossing
     - Driver, output arrival (ps)
     - Receiver, time used (ps)
     - Sum (ps)
     - Verdict
   * - issues to the store's reads (``o_issue``, ``i_rd_*``)
     - scheduler, 220 (``o_issue``)
     - syndrome store, not laid out
     - n/a
     - figure missing, the slot passes the window top's select
   * - issues to the queues' queries (``o_issue``, ``i_query_*``)
     - scheduler, 220 (``o_issue``)
     - delta queues, not laid out with their new budgets
     - n/a
     - figure missing, the slot passes the window top's select
   * - issues to the tracker (``o_issue``, ``i_issue``)
     - scheduler, 220 (``o_issue``)
     - tracker, 1,548 (``i_issue``)
     - 1,768
     - fits, 265 ps to spare
   * - pass state and last stripe (``o_busy``, ``o_tau``, ``o_q_last``)
     - scheduler, 341 (``o_tau``)
     - records, 1,672 (``i_tau``)
     - 2,013
     - fits, 20 ps to spare, records from the worst path of its WC report
   * - stripe events (``o_stripe*``)
     - scheduler, 841 (``o_stripe_valid``)
     - records, port times not taken (see below)
     - n/a
     - figure missing
   * - stale returns (``o_ret_*``, ``i_ret_*``)
     - commit stages, 1,509 (``o_ret_stale``)
     - scheduler, 278 (``i_ret_stale``)
     - 1,787
     - fits, 246 ps to spare
   * - decoder inputs (``o_dec_*``, ``i_valid``, ``i_syn``)
     - syndrome store, not laid out
     - component decoders, not laid out in this round
     - n/a
     - figure missing
   * - decoder results (``o_valid``, ``o_loc``, ``i_dec_*``)
     - component decoders, not laid out in this round
     - records, port times not taken (see below)
     - n/a
     - figure missing
   * - drain syndromes (``o_dr_syn``, ``i_syn``)
     - syndrome store, not laid out
     - drain, not laid out with their new budgets
     - n/a
     - figure missing
   * - queue heads (``o_wr``, ``i_dq_wr``)
     - delta queues, not laid out with their new budgets
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - drain reads of the store (``o_syn_*``, ``i_dr_*``)
     - drain, not laid out with their new budgets
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - reliability planes (``o_rel_row``, ``o_rel_col``)
     - block memory, not laid out
     - records, port times not taken (see below)
     - n/a
     - figure missing
   * - feed (``o_feed``, ``i_feed``)
     - records, port times of its fourth layout not finished
     - commit stages, 1,096 (``i_feed``)
     - n/a
     - figure missing, the records' budget sends the feed by 833 ps, which would make the sum 1,929
   * - commit bits (``o_commit``, ``i_commit``)
     - commit stages, 1,556 (``o_commit``)
     - records, port times of its fourth layout not finished
     - n/a
     - figure missing, the records' budget takes the commit bits until 1,783 ps, which would make the sum 1,806
   * - reliability reads (``o_rel_rd``, ``o_rel_lanes``)
     - records, port times not taken (see below)
     - block memory, not laid out
     - n/a
     - figure missing, the lanes pass the window top's slot select
   * - data-plane accesses (``o_rmw_*``)
     - records, port times not taken (see below)
     - block memory, not laid out
     - n/a
     - figure missing
   * - queries (``o_query_ofs``, ``o_query_code``)
     - commit stages, 551 (``o_query_ofs``), 901 (``o_query_code``)
     - tracker, 939 (``i_query_ofs``)
     - 1,490 for the offset
     - fits for the offset, 543 ps to spare, and the tracker's time for the code was not read
   * - stale bits (``o_query_bit``, ``i_query_bit``)
     - tracker, 1,789 (``o_query_bit``)
     - commit stages, 175 (``i_query_bit``)
     - 1,964
     - fits, 69 ps to spare
   * - queue counts of the next cycle (``o_count_next``, ``i_dq_count_next``)
     - delta queues, not laid out with the look-ahead
     - commit stages, 442 (``i_dq_count_next``)
     - n/a
     - figure missing, the count leaves the queues' look-ahead register
   * - marks (``o_mark``, ``i_mark``)
     - commit stages, 714 (``o_mark``)
     - tracker, 1,218 (``i_mark``)
     - 1,932
     - fits, 101 ps to spare
   * - pushes (``o_push``, ``i_push``)
     - commit stages, 1,166 (``o_push``)
     - delta queues, not laid out with the look-ahead
     - n/a
     - figure missing
   * - query hits (``o_query_hit``, ``i_queued``)
     - delta queues, not laid out with their new budgets
     - tracker, 691 (``i_queued``)
     - n/a
     - figure missing
   * - drain reads of the memory (``o_mem_*``, ``i_dr_*``)
     - drain, not laid out with their new budgets
     - block memory, not laid out
     - n/a
     - figure missing
   * - drained tiles (``o_dr_tiles``, ``i_mem_tiles``)
     - block memory, not laid out
     - drain, not laid out with their new budgets
     - n/a
     - figure missing
   * - tile writes (``i_tile_valid``, ``i_tile``)
     - window port, 833 (unit budget)
     - block memory, not laid out
     - n/a
     - figure missing
   * - row and column syndromes (``i_rsyn*``, ``i_csyn*``)
     - window port, 833 (unit budget)
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - reset copies (``i_rst_n``) into the scheduler
     - window port, 833 (unit budget)
     - scheduler, 1,000 (``i_rst_n``)
     - 1,834
     - fits, 200 ps to spare
   * - reset copies (``i_rst_n``) into the tracker
     - window port, 833 (unit budget)
     - tracker, 1,063 (``i_rst_n``)
     - 1,896
     - fits, 137 ps to spare
   * - reset copies (``i_rst_n``) into the queues
     - window port, 833 (unit budget)
     - delta queues, not laid out with their new budgets
     - n/a
     - figure missing
   * - reset copies (``i_rst_n``) into the drain
     - window port, 833 (unit budget)
     - drain, not laid out with their new budgets
     - n/a
     - figure missing
   * - reset copies (``i_rst_n``) into the records
     - window port, 833 (unit budget)
     - records, port times not taken (see below)
     - n/a
     - figure missing
   * - drained rows (``o_drain_valid``, ``o_drain``)
     - drain, not laid out with their new budgets
     - window port, 833 (unit budget)
     - n/a
     - figure missing
   * - event counts (``o_ev_*``)
     - commit stages, layout of the new RTL not finished
     - window port, 833 (unit budget)
     - n/a
     - figure missing
   * - unreplayed event (``o_unreplayed``)
     - scheduler, 462 (``o_unreplayed``)
     - window port, 833 (unit budget)
     - 1,294
     - fits, 738 ps to spare

The pass-state row uses the records part's third layout, whose worst path at WC starts at ``i_tau[1]`` with 400 ps of input delay and -39.1 ps of slack, so the pass state may arrive until 360.9 ps, and the scheduler delivers it by 340.9 ps. The fourth layout of the records part meets both corners with the same input budget, so that row holds. Its port times (``make port-times-bfec_sc_win_rec``) did not finish in this round, so the records' side of the feed, the commit bits, the stripe events, the decoder results and the memory accesses is given by its budget only. The commit stages' rows come from their layout of ``93df988`` (``make port-times-bfec_sc_win_commit``).

Three budget pairs do not add up, all on the commit stages' side of the tracker. ``syn/bfec_sc_win_commit.sdc`` gives the queries an output delay of 300 ps where the tracker takes them at 1,060 ps, gives the stale bits an input delay of 1,733 ps where the tracker delivers them by 1,823 ps, and leaves the marks the unit budget where the tracker takes them at 730 ps. The routed figures of both parts close all three (queries, stale bits and marks in the table), so this loop is closed by routed figures, not by the budgets.

No crossing with routed figures on both sides misses. Most rows have no routed figure on one side: the syndrome store and the block memory have no layout (above), the component decoders were not laid out in this round, and the delta queues and the drain were not laid out again with their new budgets. For these crossings the window's closure still rests on the budgets alone. The queue count no longer crosses within a cycle, since the commit stages register the count of the next cycle, and they take it with 1,141 ps to spare on their layout. The crossing most at risk is now the pushes into the queues' count look-ahead: the commit stages deliver them by 1,166 ps, and the queues' synthesis (``make synth-bfec_sc_win_dq`` at ``3deb312``) misses by 186 ps with an ideal clock on ``i_push`` into ``ahead_r`` at the 1,285 ps budget, and by 43 ps by its layout estimate, whose worst path is a register to ``o_wr``.

Equivalence
-----------

``make eq-<unit>``, and the last step of ``make pnr-<unit>``, proves the routed netlist (``6_final.v``, without tap and fill cells) equal to the RTL of the unit. The reference is written from the RTL by the synthesis tool's reference writer, the stages that synthesis kept guide the search, and the macros are compared at their pins. Registers are matched freely, and the check is one way: every power-up state of the netlist must behave as some power-up state of the RTL. Only exit code 0 counts as a pass.

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Wall time
   * - ``bfec_regs`` (``48fc047``)
     - equivalent (72 compare points)
     - 7 s
   * - ``bfec_bch_dec`` (``48fc047``)
     - equivalent (34 compare points)
     - 6 min 20 s, 2.3 GB
   * - ``bfec_outer_dec`` (``48fc047``)
     - equivalent (65 compare points)
     - 1 min 28 s, 2.2 GB
   * - ``bfec_rx_out`` (``202d781``)
     - equivalent
     - 4 min
   * - ``bfec_tx`` (``69cb6d3``)
     - equivalent (1,157 compare points)
     - 3 min 52 s, 5.0 GB
   * - ``bfec_handoff`` (``48fc047``)
     - equivalent (9,364 compare points)
     - 3 min 19 s, 5.9 GB
   * - ``bfec_sc_win_drain`` (``a83832a``, second attempt)
     - equivalent
     - not recorded
   * - ``bfec_ldpc_cnu`` (``da9d0d1``)
     - equivalent
     - 24 s
   * - ``bfec_ldpc_layer`` (``da9d0d1``)
     - equivalent
     - 1 min 22 s
   * - ``bfec_sc_win_sched`` (``48fc047``)
     - equivalent
     - 10 s
   * - ``bfec_sc_win_dq`` (``edc7dec``)
     - equivalent
     - 1 min 5 s
   * - ``bfec_sc_win_commit`` (``edc7dec``)
     - equivalent
     - 4 min 14 s
   * - ``bfec_ldpc_cnu`` (``da91404``)
     - equivalent
     - 6 s
   * - ``bfec_ldpc_layer`` (``346debc``)
     - equivalent
     - 48 s
   * - ``bfec_sc_win_track`` (``35c3c4e``, second attempt)
     - equivalent
     - 1 min 25 s
   * - ``bfec_sc_win_sched`` (``e5529ba``)
     - equivalent
     - 8 s
   * - ``bfec_sc_win_track`` (``e5529ba``)
     - equivalent
     - 1 min 41 s
   * - ``bfec_framer`` (``d5d0657``)
     - no verdict, the wall budget ran out (exit 2)
     - 60 min, 14.7 GB

Every row was checked by ``make pnr-<unit>`` or ``make pnr-<module>`` in the same run as the layout. To show that the check can fail, one ``AND2`` in a copy of the routed ``bfec_regs`` netlist of ``202d781`` was turned into an ``OR2``, and the check reported the copy not equivalent (exit 1).

Gate-level simulation
---------------------

The synthesized netlists run in the simulator on the platform's cell models, with timing switched off (specify blocks ignored) and every flop and RAM word unknown at the start. The figures below are for the unit netlists that ``make synth`` built from commit ``202d781``, read in place with ``GLS_NETLIST_DIR`` and ``GLS_TOP_NETLISTS``, and for the testbench of that commit with ``+known_check`` added.

Reset check
~~~~~~~~~~~

``make gls-reset-<unit>`` holds ``i_rst_n`` low for four cycles with every other input unknown and checks the control outputs once. Reset is then released with the control inputs idle (valid and start strobes low, ready high, the configuration at its register reset values), while data inputs stay unknown, and the control outputs are checked in each of the next 16 cycles. The control inputs are then unknown for eight cycles, ``i_rst_n`` is low for a single cycle, which the interface specification makes a complete reset, and the control outputs are checked in each of the 16 cycles after it. They are not checked within that reset cycle, because a unit that takes a registered copy of the reset reaches its reset values one cycle later. A unit passes only if all 33 checks find every control output known. The benches in ``dv/gls`` share one checker (``bfec_gls_reset_check``), which drives clock and reset and checks the outputs it is given. Each bench declares only the inputs it drives idle and the control outputs it checks. Data inputs and the other outputs are left unconnected, so every data input is unknown in every cycle. ``bfec_regs`` keeps its own bench, which checks every output, after the first reset only. ``make pnr-<unit>`` runs the same check on the routed netlist, and ``make gls-reset-routed-<unit>`` runs it alone. The checker run with no clock edge in reset fails every check on the transmit netlist, so the check can fail.

Before this run the handoff bench left ``i_llr_valid`` open, and the output-stage bench ``i_ram_en``. Both are now driven: the LLR valid is low once reset is released, and the RAM enable follows the reset as in ``bfec_top``.

.. list-table:: Reset check from unknown state (``make gls-reset-<unit>``)
   :header-rows: 1

   * - Unit
     - Control outputs checked
     - Synthesized
     - Routed
   * - ``bfec_regs``
     - every output
     - pass
     - pass, ``48fc047``
   * - ``bfec_bch_dec``
     - ``o_valid``
     - pass
     - pass, ``48fc047``
   * - ``bfec_outer_dec``
     - ``o_res_valid``
     - pass
     - pass, ``48fc047``
   * - ``bfec_rx_out``
     - ``o_tvalid``, ``o_tlast``, ``o_tuser`` and the seven event outputs
     - pass
     - pass, ``202d781``
   * - ``bfec_tx``
     - ``o_tx_tready``, ``o_line_valid`` and the three event outputs
     - pass
     - pass, ``69cb6d3``
   * - ``bfec_handoff``
     - block strobes, ``o_eos``, the tile, row and column syndrome valids, ``o_ev_inner_corr``
     - pass
     - pass, ``48fc047``
   * - ``bfec_framer``
     - ``o_valid``, ``o_eos``, ``o_locked``, ``o_inverted`` and the three event outputs
     - pass, ``d5d0657``
     - pass, ``d5d0657``
   * - ``bfec_ldpc_dec``
     - ``o_valid``, ``o_eos``
     - pass
     - not laid out
   * - ``bfec_sc_window``
     - ``o_drain_valid``, ``o_ev_unreplayed`` and the four event counts
     - pass (joined from its parts)
     - not laid out

The table describes the first reset alone (17 checks). The one-cycle reset after unknown inputs was added in ``a4125fa``. With it, ``bfec_bch_dec`` and ``bfec_outer_dec`` (synthesized from ``48fc047``) and ``bfec_rx_out``, ``bfec_handoff`` and ``bfec_framer`` (netlists of another build, read with ``GLS_NETLIST_DIR``) pass all 33 checks, and every unit bench passes on its RTL. The synthesized and routed netlists of ``bfec_tx`` (``69cb6d3``) and the routed ``bfec_bch_dec``, ``bfec_outer_dec`` and ``bfec_handoff`` of ``48fc047`` pass all 33 checks as well (``make gls-reset-bfec_tx``, ``make gls-reset-routed-<unit>`` at ``3ac7f9b``). ``bfec_regs`` keeps its own bench of 17 checks. ``bfec_ldpc_dec``, ``bfec_sc_window`` and ``bfec_top`` were not run again on a netlist, because they are over a million cells.

The routed results of ``48fc047``, ``69cb6d3`` and ``202d781`` were obtained by ``make pnr-<unit>`` in the same run as the layout. The routed ``bfec_outer_dec`` was checked for the first time at ``48fc047``. The four routed netlists of ``48fc047`` passed again by ``make gls-reset-routed-<unit>`` after ``86c1a3e``, which fails a simulation on any error line in its log and not only on its exit status. Both results of ``bfec_framer`` describe ``d5d0657``, whose configuration copies have no reset and take an unknown ``i_cfg`` in reset in this check. Its synthesized netlist passed all 33 checks (``make gls-reset-bfec_framer``, 14 s, 0.9 GB), and the routed netlist passed them as well (``make gls-reset-routed-bfec_framer``, 5 s, 0.9 GB).

``make gls-reset-bfec_top`` runs the same check on the linked netlist (5,493,414 cells), with the eight control outputs of ``bfec_top``: ``o_rx_tvalid``, ``o_rx_tlast``, ``o_rx_tuser``, ``o_tx_tready``, ``o_line_valid``, ``o_pready``, ``o_pslverr`` and ``o_irq``. All 17 checks passed, in 56 s and 7.0 GB.

Reset check of sub-modules
~~~~~~~~~~~~~~~~~~~~~~~~~~

The window parts are synthesized and laid out as tops of their own, so each has a reset bench in ``dv/gls`` too. ``make gls-reset-<module>`` runs it on the synthesized netlist and ``make gls-reset-routed-<module>`` on the routed one (``GLS_PNR_BUILD`` may name another build's layout folder). ``make pnr-<module>`` runs the routed check after the equivalence check, as for units. The benches share the checker, its two resets and the unconnected data ports with the unit benches, 33 checks in all.

Inside the window a part's inputs come from other parts, which take the same reset. The idle inputs follow from the reset state the window note gives for the sending part:

- valid, start and strobe inputs are low, and so is the valid bit of every issue, mark, queue entry and feed,
- the candidate bit of a feed is low as well, because the commit stages read it as control (see below),
- the slot tables hold consecutive slots from 0, as after the block indices restart at 0, and the queue counts are zero,
- the schedule's cycle and last stripe hold one random known value for the run, since no value is given for them out of reset,
- the tracker's queries take a new random code in every cycle, because a stale bit read at an unknown code is unknown in RTL as well.

The control outputs are those that another part or the window top reads as control without a qualifier. Addresses, slots, lane fields, flip codes, syndromes and drained rows count only under a strobe or valid bit that is checked, and are left out.

.. list-table:: Control outputs of the window parts
   :header-rows: 1

   * - Part
     - Control outputs checked
     - Reason
   * - ``bfec_sc_win_sched``
     - ``o_busy``, ``o_stripe_valid``, ``o_unreplayed``, the valid bit of the ten issues, ``o_tau``, ``o_q_last``
     - issue registers and pass state, which a reset clears. The records take the cycle and last stripe as control
   * - ``bfec_sc_win_syn``
     - ``o_dec_valid`` (10), ``o_row_held``
     - decoder valid pipeline and held row syndromes. ``o_dr_syn`` is data of the drain's read
   * - ``bfec_sc_win_rec``
     - ``o_rel_rd``, ``o_rmw_rd``, ``o_rmw_wr``, the valid and candidate bits of the ten feeds
     - memory strobes, and the bits of a feed that the commit stages read as control
   * - ``bfec_sc_win_commit``
     - ``o_commit`` (10), ``o_ret_stale`` (5), the valid bit of the 30 marks and the 160 queue inputs, the four event counts
     - decisions, replay list input, tracker marks, queue inputs and events
   * - ``bfec_sc_win_track``
     - ``o_query_bit`` (10)
     - stale bits of the codes about to be decided
   * - ``bfec_sc_win_dq``
     - the valid bit of the 32 heads written to the store, ``o_count`` (32 x 3), ``o_query_hit`` (10)
     - store writes, the room input of the commit stages and the tracker's read
   * - ``bfec_sc_win_drain``
     - ``o_mem_rd``, ``o_syn_rd``, ``o_drain_valid``
     - read strobes and the drain valid

``bfec_sc_win_mem`` has no reset bench, because it drives only macro read data and has no control output to check.

The check-node unit and the layer stage of the inner decoder have no reset port and only datapath outputs. No datapath register of the inner decoder is reset, and its valid and eos shift registers are in ``bfec_ldpc_dec``, whose own reset check covers them. The decoder takes a word in the first cycle after reset, so its datapath must not depend on the unknown state it starts in. Their bench under the same targets therefore checks that instead (``bfec_gls_flush_check``). Loads and inputs are unknown for four cycles. Then every stage loads from the cycle the first word reaches it, as behind a reset, with a new random known word every cycle, and every output bit must be known in each of the 16 cycles after the first word has passed every stage (four stages, and the message register ahead of the layer stage). ``bfec_ldpc_codeword`` (about 440,000 cells) was not synthesized in this build and has no bench.

The tracker's stale bit follows its query code within the cycle. Its bench therefore drives idle inputs from the last cycle of each reset (``IDLE_IN_RESET`` of the checker), as the parts that send those inputs are in reset as well. With unknown inputs in every cycle of the first reset, the query bits were unknown in reset on the netlist, and all 16 checks after it passed. The records' bench did the same up to ``d2e80f0``, when the feed followed the schedule's cycle within the cycle. Since ``ffac77c`` the feed leaves registers that a reset clears, and the records' bench keeps every input unknown through each reset.

The commit stages take the candidate bit of a feed as control without its valid bit. With every valid bit low and the candidate bits unknown, the RTL of the commit stages gave unknown decisions in 15 of the 17 checks of the first reset, and its own assertion that a commit is a candidate fails. Inside the window this holds only while the records keep the candidate bit known out of reset, which their bench checks. We left the design as it is.

.. list-table:: Reset check of sub-modules from unknown state
   :header-rows: 1

   * - Part
     - Netlist
     - RTL commit
     - Checks
     - Cycles
     - Result
     - Time, memory
     - Make target
   * - ``bfec_sc_win_sched``
     - synthesized, 6,197 cells
     - ``75b9657``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 0.3 s, 86 MB
     - ``make gls-reset-bfec_sc_win_sched``
   * -
     - routed, 6,824 cells
     - ``48fc047``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 0.3 s, 96 MB
     - ``make gls-reset-routed-bfec_sc_win_sched``
   * -
     - routed, 6,802 cells
     - ``e5529ba``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 0.4 s, 87 MB
     - ``make pnr-bfec_sc_win_sched``
   * - ``bfec_sc_win_syn``
     - synthesized, 694,140 cells
     - ``48fc047``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 10.6 s, 1.4 GB
     - ``make gls-reset-bfec_sc_win_syn``
   * -
     - synthesized, 690,384 cells
     - ``33afcff``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 15.7 s, 1.4 GB
     - ``make gls-reset-bfec_sc_win_syn``
   * - ``bfec_sc_win_rec``
     - synthesized, 125,162 cells
     - ``ffac77c``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 1.8 s, 329 MB
     - ``make gls-reset-bfec_sc_win_rec``
   * -
     - routed, 196,035 cells
     - ``21c8d93``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 1.4 s, 347 MB
     - ``make gls-reset-routed-bfec_sc_win_rec``
   * - ``bfec_sc_win_commit``
     - synthesized, 263,762 cells
     - ``75b9657``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 3.7 s, 494 MB
     - ``make gls-reset-bfec_sc_win_commit``
   * -
     - synthesized, 264,308 cells
     - ``48fc047``
     - 33
     - 4 + 16, 8 + 1 + 16
     - fail, 1 of 33 (below)
     - 2.5 s, 444 MB
     - ``make gls-reset-bfec_sc_win_commit``
   * -
     - routed, 329,283 cells
     - ``48fc047``
     - 33
     - 4 + 16, 8 + 1 + 16
     - fail, 1 of 33 (below)
     - 4.2 s, 484 MB
     - ``make gls-reset-routed-bfec_sc_win_commit``
   * - ``bfec_sc_win_track``
     - synthesized, 150,126 cells
     - ``75b9657``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 2.3 s, 328 MB
     - ``make gls-reset-bfec_sc_win_track``
   * -
     - routed, 171,145 cells
     - ``d2e80f0``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 2.9 s, 334 MB
     - ``make gls-reset-routed-bfec_sc_win_track``
   * -
     - routed, 171,145 cells
     - ``e5529ba``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 2.6 s, 300 MB
     - ``make pnr-bfec_sc_win_track``
   * - ``bfec_sc_win_dq``
     - synthesized, 100,866 cells
     - ``75b9657``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 1.6 s, 278 MB
     - ``make gls-reset-bfec_sc_win_dq``
   * -
     - routed, 169,433 cells
     - ``48fc047``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 1.8 s, 285 MB
     - ``make gls-reset-routed-bfec_sc_win_dq``
   * - ``bfec_sc_win_drain``
     - synthesized, 65,533 cells
     - ``75b9657``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 1.1 s, 206 MB
     - ``make gls-reset-bfec_sc_win_drain``
   * -
     - routed, 82,423 cells
     - ``325ef47``
     - 33
     - 4 + 16, 8 + 1 + 16
     - pass
     - 0.8 s, 223 MB
     - ``make gls-reset-routed-bfec_sc_win_drain``
   * - ``bfec_ldpc_cnu``
     - synthesized, 4,522 cells
     - ``48fc047``
     - 16
     - 4 + 4 + 16
     - pass
     - 0.4 s, 87 MB
     - ``make gls-reset-bfec_ldpc_cnu``
   * -
     - routed, 5,211 cells
     - ``48fc047``
     - 16
     - 4 + 4 + 16
     - pass
     - 0.4 s, 91 MB
     - ``make gls-reset-routed-bfec_ldpc_cnu``
   * - ``bfec_ldpc_layer`` (``LAYER=0``)
     - synthesized, 75,154 cells
     - ``48fc047``
     - 16
     - 4 + 5 + 16
     - pass
     - 2.5 s, 251 MB
     - ``make gls-reset-bfec_ldpc_layer``
   * -
     - routed, 106,808 cells
     - ``48fc047``
     - 16
     - 4 + 5 + 16
     - pass
     - 1.4 s, 270 MB
     - ``make gls-reset-routed-bfec_ldpc_layer``

For the window parts the cycles are the four reset cycles and 16 checked cycles of the first reset, then eight cycles of unknown inputs, the one-cycle reset and its 16 checked cycles. For the decoder modules they are the unknown cycles, the fill and the checked cycles. ``make synth-bfec_sc_win_syn`` built the syndrome store in 5 min 42 s with a peak of 4.7 GB, in the small lane with ``SYN_THREADS=4``. Its estimate missed the clock by 731 ps on a path from ``i_rd_code`` to ``o_dr_syn``, and those of the records and the tracker by 520 and 343 ps, all from an input port, which the reset check does not depend on.

``75b9657`` is this branch with the window changes of ``d2e80f0`` merged, and the syndrome store, the check-node unit and the layer stage were not synthesized again for it. At ``48fc047`` the commit stages failed one check, synthesized and routed. In the first cycle after the one-cycle reset, bits of ``o_ev_refused`` were unknown (two in the synthesized netlist, one in the routed one), while every other check passed. The RTL gave zero in the same bench, as the window note requires from the cycle after the reset cycle, and a reset of two cycles cleared the netlist as well. A two-state run of the netlist with random start states and random known inputs gave zero events in that cycle after each of 300 one-cycle resets, so we took it for pessimism of four-state simulation rather than a fault. Probing the netlist between the reset edge and the next one showed where it came from. The second-stage need counts and over-limit bits (``p2_need_r``, ``p2_over_x_r``) are cleared in the netlist by a first-stage condition rather than by the reset, and that condition still came from before the reset, so they stayed unknown. So did the stage registers that are not reset (``p2_stale_r``, ``p2_cross_code_r``, ``p2_mark_code_r``), and the netlist's refusal count did not mask them by the candidate bits that the reset cleared. An ``if`` with an unknown condition takes its else branch in RTL simulation, which would hide the same unknown there.

Commit ``4beddbc`` of the window holds the four event registers at zero in the cycle after a reset as well, so the unknown stage-2 registers no longer reach them in the first decision after it. The commit stages synthesized at ``75b9657`` pass all 33 checks, and so do the synthesized and routed commit stages of ``93df988``. At ``3deb312``, with the queue count look-ahead, the synthesized commit stages and delta queues of ``make synth`` pass all 33 checks each, as does the linked netlist of the whole design (``make gls-reset-bfec_top``, 41 s, 7.0 GiB). With either of the two netlists in the RTL top the noise-free case passes (``make gls-unit-noise-free-bfec_sc_win_commit``, ``make gls-unit-noise-free-bfec_sc_win_dq``, 4,002 checks each).

The routed delta queues, check-node unit and layer stage are layouts of ``make pnr-<module>`` from the RTL of ``48fc047`` in another build (the queues with the port budgets of that time), the schedule and tracker are layouts of ``e5529ba``, and the commit stages one of ``93df988``, each checked in its own build. All met both corners and were proved equal to their RTL. They were checked in place with ``GLS_PNR_BUILD``. The records part was routed from ``2b7693c``, met both corners and was proved equal to its RTL, and its routed netlist passed the reset check in the same run of ``make pnr-bfec_sc_win_rec``. The layout folder of the drain's second attempt (``a83832a``, drain RTL as in ``325ef47`` and ``48fc047``) no longer holds ``6_final.v``, but the equivalence step's copy of it (``eq/in/net.v``) was kept. That copy was placed where ``GLS_PNR_BUILD`` expects the routed netlist and checked. The other parts have not been laid out. Every netlist here is well under a million cells and ran outside the large lane.

To show that each bench can fail, a copy of each synthesized netlist (the window parts at ``75b9657``, the syndrome store and decoder modules at ``48fc047``) had one register's reset tied off: the reset input of the gate in front of each flop of that register was tied to its inactive value. The decoder modules have no reset, so there one register was kept from loading instead. These are deliberate test bugs, and the copies are not committed.

.. list-table:: Reset checks on netlist copies with one reset broken
   :header-rows: 1

   * - Part
     - Register, gates tied
     - Result
   * - ``bfec_sc_win_sched``
     - ``busy_r``, 1
     - fail, 33 of 33 checks (busy, stripe valid and two bits of the cycle unknown)
   * - ``bfec_sc_win_syn``
     - ``hold_r``, 85
     - fail, 33 of 33 checks
   * - ``bfec_sc_win_rec``
     - ``ev_valid_r``, 15
     - fail, 29 of 33 checks (the three memory strobes unknown)
   * - ``bfec_sc_win_commit``
     - ``p1_feed_r``, 30
     - fail, 4 of 33 checks (decisions and event counts unknown in the first two cycles after each reset)
   * - ``bfec_sc_win_track``
     - ``bit_r``, 2,048
     - fail, 33 of 33 checks (every query bit unknown)
   * - ``bfec_sc_win_dq``
     - ``valid_r``, 128
     - fail, 4 of 33 checks (head valids, counts and hits unknown in the first reset and after the one-cycle reset)
   * - ``bfec_sc_win_drain``
     - one bit of ``a_r``, 1
     - fail, 33 of 33 checks (``o_mem_rd`` and later ``o_syn_rd`` unknown)
   * - ``bfec_ldpc_cnu``
     - ``min1_r``, 5 flops whose data input was tied to their own output
     - fail, 16 of 16 checks (118 output bits unknown)
   * - ``bfec_ldpc_layer``
     - ``min1_r`` of check 0, 5 flops tied the same way
     - fail, 16 of 16 checks (119 output bits unknown)

Noise-free case with one unit's netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-unit-noise-free-<unit>`` runs the top-level noise-free case of ``dv/tb`` on ``bfec_top`` in RTL with one unit's netlist in place of that unit's RTL. It is the per-unit form of both gate-level checks of the whole design:

- six frames are sent, and the four that follow the lock are compared with the model exactly as in the RTL case,
- with ``+known_check`` the eight control outputs of ``bfec_top`` are checked in every cycle out of reset (3,017 cycles), as in ``test-top-x-start``.

The run is four-state from unknown flops and RAM words, with the reset of 8 cycles that ``test-top-x-start`` also uses. The same case runs with the top's own netlist (glue and registered resets, units in RTL) and with each window part's netlist. To show that the case can fail, one output inverter of ``o_rx_tdata[100]`` in a copy of the output-stage netlist was turned into a buffer, and every frame then differed from the model in 239 bits.

.. list-table:: Noise-free case, one netlist in the RTL top (``make gls-unit-noise-free-<unit>``)
   :header-rows: 1

   * - Netlist
     - Cells
     - Result
     - Time, memory
   * - ``bfec_top`` alone
     - 17,343
     - pass
     - 36 s, 2.0 GB
   * - ``bfec_framer`` (``d5d0657``)
     - 567,672
     - pass
     - 3 min 1 s, 3.1 GB
   * - ``bfec_ldpc_dec``
     - 1,775,709
     - pass
     - 2 min 41 s, 4.9 GB
   * - ``bfec_handoff``
     - 376,436
     - pass
     - 33 s, 2.0 GB
   * - ``bfec_sc_window``
     - about 2.19 million
     - fail, unknown output data (see below)
     - 4 min 5 s, 6.1 GB
   * - ``bfec_sc_win_sched``
     - 6,197
     - pass
     - 1 min 15 s, 1.6 GB
   * - ``bfec_sc_win_syn``
     - 694,140
     - pass
     - 4 min 39 s, 3.3 GB
   * - ``bfec_sc_win_rec``
     - 129,051
     - pass
     - 1 min 56 s, 1.7 GB
   * - ``bfec_sc_win_track``
     - 150,126
     - pass
     - 2 min 7 s, 2.1 GB
   * - ``bfec_sc_win_mem``
     - 451,365
     - fail, unknown output data (see below)
     - 4 min 47 s, 3.6 GB
   * - ``bfec_sc_win_drain``
     - 65,533
     - pass
     - 1 min 24 s, 1.6 GB
   * - ``bfec_bch_dec``
     - 17,261
     - pass
     - 35 s, 1.5 GB
   * - ``bfec_outer_dec``
     - 68,799
     - pass
     - 35 s, 2.0 GB
   * - ``bfec_rx_out``
     - 160,890
     - pass
     - 31 s, 1.7 GB
   * - ``bfec_regs``
     - 4,446
     - pass
     - 35 s, 1.4 GB
   * - ``bfec_tx``
     - 315,217
     - pass
     - 41 s, 2.3 GB

The table describes the netlists of ``202d781``. On the netlists of ``325ef47``, which hold the lane-field fix below, the two cases that failed were run again after ``make synth``. ``make gls-unit-noise-free-bfec_sc_win_mem`` passed in 1 min 16 s and 2.5 GB, and ``make gls-unit-noise-free-bfec_sc_window`` (2,101,812 cells) in 1 min 59 s and 6.6 GB. In both, four frames came out in order and matched the model in all 4,002 checks, and the control outputs were known in all 3,017 cycles out of reset. Their lines were taken out of ``dv/known_failures.txt``.

The block memory of ``64006b1`` takes its flip access from the access record of the records part, whose strobes and slot owners are reset. Its netlist, synthesized with 150 ps of setup uncertainty (see Sub-module tops), passed ``make gls-unit-noise-free-bfec_sc_win_mem`` in 1 min 7 s and 2.3 GiB: four frames came out in order and matched the model in all 4,002 checks, and the control outputs were known in all 3,017 cycles out of reset. The netlist of the plain run was not simulated.

The records part's netlist of ``21c8d93`` (125,162 cells), whose feed leaves registers, passed ``make gls-unit-noise-free-bfec_sc_win_rec`` in 40 s and 2.1 GB. Four frames came out in order and matched the model in all 4,002 checks, and the control outputs were known in all 3,017 cycles out of reset.

The commit stages and the delta queues run the case as well. One assertion of ``bfec_sc_window`` (``a_commit_not_queued``) reads their registers by name, so it is compiled only while both are in RTL. Their two targets define ``BFEC_COMMIT_DQ_NETLIST``, which removes it, and every other build keeps it. On the netlists of ``48fc047`` both passed: four frames in order and equal to the model in all 4,002 checks, and the control outputs known in all 3,017 cycles out of reset.

.. list-table:: Noise-free case with the commit stages or the queues as a netlist
   :header-rows: 1

   * - Netlist
     - Cells
     - Result
     - Time, memory
     - Make target
   * - ``bfec_sc_win_commit``
     - 264,308
     - pass
     - 1 min 23 s, 1.9 GB
     - ``make gls-unit-noise-free-bfec_sc_win_commit``
   * - ``bfec_sc_win_dq``
     - 100,866
     - pass
     - 1 min 19 s, 1.9 GB
     - ``make gls-unit-noise-free-bfec_sc_win_dq``

On the netlists of ``75b9657``, after the window merge, both passed again with the same counts: the commit stages (263,762 cells) in 1 min 45 s and 1.8 GB, and the queues in 1 min 31 s and 2.1 GB.

Unknown data from the block memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the window and, of its parts, the block memory (``bfec_sc_win_mem``) fail, both with unknown output data. With the memory netlist alone, 540 of the 956 output beats carry unknown data bits, 368 drained words carry unknown bits (421 of 1,101 in the first of them), and ``o_rx_tuser`` is unknown in 5 cycles out of reset.

The lane fields of the reliability and data-plane accesses (``i_rel_lane``, ``i_rmw_lane``) come from registers of the record stage that are not reset, and they stay unknown until the first stripes have passed. Their strobes (``rel_rd``, ``rmw_rd``, ``rmw_wr``) are low then, so the RTL ignores them. In the netlist the access logic of the 224 macros reconverges on those bits, so an unknown bit reaches the macro pins although every completion of it gives the same value. We showed this on the memory netlist alone:

- with every strobe low and the lane fields unknown, 207 of the 224 macros see an unknown chip or write enable,
- with 2,000 random known lane values and every strobe low, no macro is enabled,
- a tile write from the handoff with known data writes 104 of 256 bits unknown while the lane fields are unknown, and none once they are 0.

This is pessimism of four-state gate-level simulation, not a fault of a cell model, and it does not change what the netlist computes from known values. It still keeps the netlist from passing from unknown state. An assertion in ``bfec_sc_win_mem`` that the lane fields are known out of reset fails 1,073 times in ``test-top-x-start`` on the RTL of ``202d781``, so the RTL case can show it. Setting the lane fields to zero while their strobe is low, in ``bfec_sc_window``, clears the assertion, the memory netlist then passes the noise-free case above with every control output known, and the 15 window cases, ``test-top-x-start`` and ``test-top-noise-free`` pass. That change is not in ``202d781``, and the window netlist must be built again after it.

Whole netlist
~~~~~~~~~~~~~

``make gls-top-noise-free`` runs the same noise-free case on the linked netlist, in four states from unknown flops and RAM words, and checks the eight control outputs in every cycle with ``+known_check``. On the linked netlist of ``3deb312`` it passed: four frames came out in order with none flagged or dropped and matched the model, and the control outputs were known in all 3,017 cycles out of reset (4,002 checks, 3 min 27 s, 9.3 GiB). The earlier attempts on ``cf9b300`` and ``202d781`` are kept below for the cause of their failure.

``make gls-top-noise-free`` runs the same noise-free case on the linked netlist. Two attempts were made on the linked netlist of ``cf9b300`` (5.2 million cells):

- From a random two-state start, as in the RTL case, the simulator reached 22.9 GB in 3 min 9 s while compiling, and the run was stopped.
- In four states from unknown flops and memories it ran in 3 min 37 s and 9.4 GB and failed. Four frames came out in order with none flagged or dropped, but every one of the 956 output beats carried unknown data bits, and one ``tlast`` beat an unknown ``o_rx_tuser``.

That failure has the signature of the block-memory pessimism above. The rule now starts in four states from unknown flops and RAM words, checks the control outputs in every cycle with ``+known_check``, and passes the testbench's own DPI library, which it had left out since the top-level testbench moved its frame exchange into ``dv/tb/bfec_tb.c``.

A third attempt ran on the linked netlist of ``202d781`` with the window top synthesized again from a copy of ``bfec_sc_window.sv`` in which the lane fields are zero while their strobes are low, joined with the unchanged window parts. It passed. Four frames came out in order and matched the model, with the RTL latency of 1,647 cycles, and the eight control outputs were known in all 3,017 cycles out of reset (``make gls-top-noise-free``, 5 min 55 s, 9.6 GB). The window top grew by 128 cells, and its synthesis estimate moved from 179 to 184 ps short of the clock on a path that does not pass through the change. Until that change is in the design, the linked netlist of the committed RTL carries the block-memory failure, as the window's own case above shows. The change is in ``325ef47``. On its linked netlist (5,399,201 cells) ``make gls-top-noise-free`` passed as well: four frames in order and equal to the model, the latency of 1,647 cycles, and the eight control outputs known in all 3,017 cycles out of reset, in 3 min 55 s and 9.2 GiB (9,663,260 kB).

Not run
-------

- A verdict on the routed ``bfec_framer``. Its equivalence check in ``make pnr-bfec_framer`` ran to the wall budget of 3,600 s at ``d5d0657`` and ended without one (exit 2).
- Layout of ``bfec_ldpc_dec`` and ``bfec_sc_window`` whole, and of ``bfec_ldpc_codeword``, the syndrome store, the block memory and the window top (see Units not laid out whole), and a layout of the delta queues with the count look-ahead.
- ``bfec_rx_out`` again. Its layout describes ``202d781``, and since then only constants of ``bfec_pkg`` have changed among its sources.
- Equivalence of any netlist of ``make synth`` before layout. The full design is not checked for equivalence as a whole.
- The reset check on the routed syndrome store and block memory, which have not been laid out.
- A reset check of ``bfec_sc_win_mem``, which has no control output, and the known-output check of ``bfec_ldpc_codeword``, which was not synthesized.
- A timing of the linked design with its large nets buffered. The negative paths between units above are therefore judged by where they lose their time, not by a closed figure.
- A gate-level run of any top-level case other than the noise-free one.
