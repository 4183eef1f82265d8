Implementation
==============

The design is synthesized for the ASAP7 RVT cells (``asap7sc7p5t`` RVT only, no LVT or SLVT) at one clock of 2,083 ps. Synthesis times the slow corner. The router takes the synthesized netlist through the stock OpenROAD-flow-scripts steps and times the slow corner for setup and the fast corner for hold, on wires extracted from the routed layout. The commands behind every make target below, and the tool that runs each step, are in ``tools/README.rst``.

Every figure here was measured by the make target named beside it, on a machine of 8 cores and 24 GB that other simulation and synthesis jobs shared at the same time. Run times are wall times on that machine and move with its load.

Constraints
-----------

``syn/bfec.sdc`` constrains the whole design and every unit taken alone. It names no port of a particular unit, so it applies unchanged to each top. A unit or part that needs more names its own file in ``syn/modules.mk`` (``module_sdc_<block>``), which synthesis and layout read after the common one.

A path between two units has the period less the setup uncertainty, 2,033 ps at the slow corner. The driving unit gets 733 ps, the wire between the units 100 ps, and the receiving unit 1,200 ps from an input that arrives at 833 ps. Unit boundaries are registered almost everywhere, so the driver's share is a clock-to-output and a buffer chain. The ports of ``bfec_top`` face the neighbour outside the block, which keeps 40% of the period on its side, and the unit ports wired straight to them keep that budget.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``core_clk`` on ``i_clk``
     - 2,083 ps (480 MHz)
   * - clock uncertainty
     - 50 ps for setup, 10 ps for hold
   * - input delay, every input but ``i_clk`` (``i_rst_n`` included)
     - maximum 833 ps, minimum 20 ps (180 ps on the data inputs of ``bfec_handoff``)
   * - output delay of a port that meets another unit or a register of ``bfec_top``
     - maximum 1,300 ps (out by 733 ps), minimum -10 ps (-170 ps on the outputs that feed ``bfec_handoff``)
   * - output delay of a port of ``bfec_top``, or of a unit port wired straight to one
     - maximum 833 ps (out by 1,200 ps), minimum -10 ps
   * - driving cell of every input but ``i_clk``
     - ``BUFx2_ASAP7_75t_R`` (output ``Y``)
   * - load on every output
     - 5 fF, three buffer inputs of about 0.5 fF and 20 um of wire at 0.17 fF/um
   * - timing exceptions
     - none

Synthesis reads the driving cell and the load without a warning, and the router carries both into the constraints of every stage, so its path reports show them at every port. In the layout of ``bfec_regs`` the input ``i_pwrite`` has a slew of 14.9 ps at WC and 7.2 ps at BC, so each corner takes the buffer of its own library, and the port buffer of ``o_irq`` drives 6.3 fF, the 5 fF and the wire to the pin.

The minimum delays make the two sides of a hold check agree. A receiver takes its inputs to change no earlier than 20 ps after the edge, and the hold check at a driver's output adds the 10 ps of hold uncertainty to the -10 ps, so every output must hold until 20 ps. Jitter is charged to setup only, because launch and capture of a hold check are the same edge. The 10 ps of hold uncertainty covers skew that the extraction misses.

The ports that face the outside are those of the AXI4-Stream, line, APB and interrupt interfaces. The LLR input and the receive resets pass registers of ``bfec_top`` first, so the framer and the other receive units see the budget between units on every port.

.. list-table:: Unit ports with the outside budget
   :header-rows: 1

   * - Block
     - Outputs at 833 ps
     - Other outputs
     - File
   * - ``bfec_regs``
     - ``o_pready``, ``o_prdata``, ``o_pslverr``, ``o_irq``
     - ``o_rx_en_nxt`` at 150 ps
     - ``syn/bfec_regs.sdc``
   * - ``bfec_tx``
     - ``o_tx_tready``, ``o_line_valid``, ``o_line_bits``
     -
     - ``syn/bfec_tx.sdc``
   * - ``bfec_rx_out``
     - ``o_tdata``, ``o_tkeep``, ``o_tlast``, ``o_tuser``
     - ``o_tvalid`` at 933 ps
     - ``syn/bfec_rx_out.sdc``
   * - ``bfec_top``
     - every output
     -
     - ``syn/bfec_top.sdc``

The inputs of these interfaces (``i_rst_n`` among them, which also reaches ``bfec_rx_out`` as ``i_ram_en``) have 833 ps like every other input, so they need no line of their own. The next RX_EN of the register file runs from the APB inputs, at 833 ps, straight into the register ``out_rx_en_r`` of ``bfec_top``, so it could never leave by 733 ps. It gets an output delay of 150 ps, for the wire and that register's setup. The AXI4-Stream valid passes an AND with the output stage's reset copy in ``bfec_top`` on its way to ``o_rx_tvalid``, so it leaves 100 ps before the other outputs of that port.

The handoff's data inputs have a minimum delay of 180 ps instead (``syn/bfec_handoff.sdc``), its own earliest clock insertion at BC (203 ps) less 20 ps for skew, the rule of the window parts. With 20 ps, hold repair put so many buffers in front of the correction count's adder tree that the tree missed setup at WC. The units that drive these inputs hold their outputs until then with a minimum output delay of -170 ps: the inner decoder (``syn/bfec_ldpc_dec.sdc``), the framer's LLR words (``syn/bfec_framer.sdc``) and the register file's configuration (``syn/bfec_regs.sdc``). The handoff's reset copy comes from a register of ``bfec_top`` and keeps 20 ps.

Inside the window the ports between parts have budgets of their own in ``syn/bfec_sc_win_*.sdc`` (see Crossings inside the window). The parts' ports that meet the window's own ports take the budget between units, and so do those that meet the component decoders, which sit inside the window and are laid out alone as ``bfec_bch_dec``. Every input of a window part also has a minimum delay taken from the clock insertion of the parts, because each is launched by a register on the window's clock tree. The outputs of the parts are held to 20 ps only, so these minimums rest on the clock insertion of the driving part, not on its constraints.

The synthesis figures below were taken with the earlier budget of 833 ps of output delay, no driving cell and no load. The layouts were made with the budgets above.

Synthesis
---------

``make synth-<unit>`` synthesizes one unit from ``rtl/common.f`` and its own file list at the slow corner (SS, 0.63 V, 100 C). The macros are black boxes described by their Liberty files. Every register keeps the polarity of the RTL. Results, reports and the stages for the equivalence check go to ``build/syn/<unit>``. ``bfec_sc_window`` is built from its parts (see Full design).

Two slacks are given for each unit:

- The estimate includes the placement, clock tree and port buffers that layout will add. Synthesis closes against this figure.
- The ideal-clock slack times the netlist as written, with wires by fan-out and no buffering of large nets.

On the units that were routed (see Layout), the routed slack at the slow corner was better than the estimate. The ideal-clock slack was pessimistic for ``bfec_regs``, ``bfec_bch_dec`` and ``bfec_outer_dec`` but optimistic for ``bfec_rx_out`` at ``cf9b300`` (125 ps before layout, 67 ps after), so it bounds nothing either way. It still ranks the paths that need attention.

The table describes the RTL of commit ``325ef47`` and was built by ``make synth``, which runs ``make synth-<unit>`` for every unit (see Full design for which netlists each run rebuilt). The five largest units ran one after another with ``SYN_THREADS=8``, and the smaller ones beside them with 2 threads, while other simulations kept the machine at a load of 13 to 51. ``bfec_regs`` and ``bfec_handoff`` changed after ``202d781`` and were synthesized again, the handoff with 8 threads. The row of ``bfec_framer`` describes ``d5d0657``, where the input word register loads in every cycle and the configuration copies have no reset (see ``doc/arch/framer.rst``). It was synthesized with ``SYN_THREADS=6`` while simulations of other work kept the machine at a load of 25 to 46. The register that held the previous word's signs now loads on the same valid bit as the first stage of the delay line and holds the same bits, so synthesis merged the two and the unit has 1,152 registers fewer than at ``325ef47``. The netlists of ``bfec_bch_dec`` and ``bfec_outer_dec`` were kept from the build of ``cf9b300``, because none of their sources has changed since then except a comment in ``syn/bfec.sdc`` and constants of ``bfec_pkg`` that they do not read. Their times are those of that build. For the layouts of ``48fc047``, ``bfec_regs``, ``bfec_bch_dec``, ``bfec_outer_dec`` and ``bfec_handoff`` were synthesized again (``make synth-<unit>``), and each netlist came out byte for byte equal to the one the table describes.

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

``make pnr-<unit>`` synthesizes the unit, copies the netlist and constraints into the flow's results folder, and runs the stock flow from floorplan to the final report with ``syn/config.mk``. It then times both corners on the extracted wires with ``syn/report_corners.tcl``, and fails if any slack is negative, any signal net is left without wires, or the router reports a DRC violation. In the same target the routed netlist is proved equal to its RTL (see Equivalence) and the reset check runs on it (see Reset check). Each unit is laid out alone, whole, in ``build/pnr/<unit>``, and ``make pnr-<module>`` does the same for a sub-module of ``syn/modules.mk``. ``make pnr`` runs every one of them in turn.

The flow settings are:

- RVT cells only, ``CORNERS = WC BC`` with WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), the fakeram Liberty files in both corners,
- core utilization 45%, placement density 0.60, square core with a 2 um margin,
- macro halo 2 um, and ``GDS_ALLOW_EMPTY = fake.*`` because the fakeram GDS is empty,
- hold repair to a margin of 10 ps and setup repair to 0 ps.

A few blocks have pins for which a core at 45% utilization has too few positions, and ``syn/modules.mk`` gives them their own settings. The window parts and the inner decoder's sub-modules place their pins on every routing track. ``bfec_handoff`` (24,404 pins) does so on a core at 35% utilization, and ``bfec_sc_win_rec`` (35,473 pins) on a core at 9%.

Every block in the tables below was laid out with the constraints of this document at the commit named. The large units ran one at a time with ``PNR_CORES=4``, and the small units and sub-modules one at a time beside them with ``PNR_CORES=2``, on a machine of 8 cores and 24 GB that simulations of other work shared. ``bfec_rx_out`` lays out on a core at 40% utilization with a macro halo of 4 um, and ``bfec_framer`` repairs hold to a margin of 20 ps (``syn/modules.mk``).

.. list-table:: Routed units (``make pnr-<unit>``)
   :header-rows: 1

   * - Block
     - Commit
     - Cells
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Equivalence
     - Reset check
     - Layout
     - Whole target
     - Peak memory
     - ``PNR_CORES``
   * - ``bfec_regs``
     - ``33be0ed``
     - 5,364
     - 251.4
     - 46.6
     - 311.0
     - 13.6
     - 0
     - 0
     - proved
     - passed
     - 12 s
     - 31 s
     - 0.4 GiB
     - 2
   * - ``bfec_bch_dec``
     - ``7ecf8c4``
     - 17,834
     - 507.0
     - 70.4
     - 614.3
     - 26.0
     - 0
     - 0
     - proved
     - passed
     - 56 s
     - 3 min 18 s
     - 0.5 GiB
     - 2
   * - ``bfec_outer_dec``
     - ``820c192``
     - 73,561
     - 197.2
     - 40.9
     - 543.6
     - 10.9
     - 0
     - 0
     - proved
     - passed
     - 3 min 38 s
     - 5 min 8 s
     - 1.2 GiB
     - 2
   * - ``bfec_rx_out``
     - ``a6ec16c``
     - 197,061
     - 167.5
     - 53.4
     - 453.7
     - 13.9
     - 0
     - 0
     - proved
     - passed
     - 7 min 37 s
     - 9 min 54 s
     - 3.4 GiB
     - 4
   * - ``bfec_tx``
     - ``7ecf8c4``
     - 373,574
     - 79.2
     - 54.1
     - 218.8
     - 17.0
     - 0
     - 0
     - proved
     - passed
     - 10 min 43 s
     - 16 min 25 s
     - 4.6 GiB
     - 4
   * - ``bfec_handoff``
     - ``96ebc98``
     - 457,073
     - 61.4
     - 43.0
     - 378.5
     - 13.0
     - 0
     - 0
     - proved
     - passed
     - 10 min 31 s
     - 13 min 31 s
     - 5.9 GiB
     - 4
   * - ``bfec_framer``
     - ``09ff7d1``
     - 762,581
     - 18.8
     - 46.9
     - 306.9
     - 5.3
     - 0
     - 0
     - no verdict, stopped
     - passed
     - 18 min 49 s
     - 29 min 37 s, equivalence stopped
     - 9.3 GiB
     - 4


.. list-table:: Routed sub-modules (``make pnr-<module>``)
   :header-rows: 1

   * - Block
     - Commit
     - Cells
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Equivalence
     - Reset check
     - Layout
     - Whole target
     - Peak memory
     - ``PNR_CORES``
   * - ``bfec_sc_win_sched``
     - ``72238a2``
     - 6,852
     - 7.6
     - 76.4
     - 127.8
     - 29.8
     - 0
     - 0
     - proved
     - passed
     - 33 s
     - 1 min 9 s
     - 0.4 GiB
     - 2
   * - ``bfec_sc_win_rec``
     - ``33be0ed``
     - 196,550
     - 73.2
     - 46.0
     - 186.5
     - 18.2
     - 0
     - 0
     - proved
     - passed
     - 7 min 17 s
     - 10 min 49 s in two runs
     - 3.8 GiB
     - 2
   * - ``bfec_sc_win_commit``
     - ``1c85530``
     - 337,639
     - 58.4
     - 28.2
     - 225.6
     - 10.6
     - 0
     - 0
     - proved
     - passed
     - 12 min 7 s
     - 14 min 55 s
     - 4.7 GiB
     - 2
   * - ``bfec_sc_win_track``
     - ``72238a2``
     - 170,400
     - 19.8
     - 128.9
     - 383.1
     - 81.7
     - 0
     - 0
     - proved
     - passed
     - 8 min 49 s
     - 11 min 7 s
     - 2.5 GiB
     - 2
   * - ``bfec_sc_win_dq``, second attempt
     - ``09ff7d1``
     - 188,539
     - -50.1
     - 49.4
     - 220.5
     - 37.1
     - 0
     - 0
     - proved
     - passed
     - 6 min 32 s
     - 7 min 19 s
     - 2.5 GiB
     - 2
   * - ``bfec_sc_win_drain``, second attempt
     - ``491202c``
     - 83,810
     - -22.3
     - 47.9
     - 103.4
     - 16.9
     - 0
     - 0
     - proved
     - passed
     - 2 min 36 s
     - 3 min 1 s
     - 1.3 GiB
     - 2
   * - ``bfec_ldpc_cnu``
     - ``820c192``
     - 5,210
     - 291.5
     - 35.1
     - 607.3
     - 11.9
     - 0
     - 0
     - proved
     - passed
     - 22 s
     - 54 s
     - 0.4 GiB
     - 2
   * - ``bfec_ldpc_layer``
     - ``820c192``
     - 106,262
     - 329.4
     - 63.1
     - 525.9
     - 22.2
     - 0
     - 0
     - proved
     - passed
     - 3 min 4 s
     - 4 min 37 s
     - 1.3 GiB
     - 2
   * - ``bfec_sc_win_drain``, first attempt
     - ``820c192``
     - 82,089
     - -36.8
     - 53.7
     - 64.5
     - 18.8
     - 0
     - 0
     - not run
     - not run
     - 5 min 23 s
     - 6 min 25 s
     - 1.3 GiB
     - 2
   * - ``bfec_sc_win_dq``, first attempt
     - ``96ebc98``
     - 198,744
     - -106.2
     - 78.8
     - 87.9
     - 38.2
     - 0
     - 0
     - not run
     - not run
     - 7 min 13 s
     - 8 min 27 s
     - 2.4 GiB
     - 2


Cells are those of the routed netlist without tap and fill cells. "Layout" is the flow from floorplan to the final report, summed over its steps, and the peak memory is that of its largest step. "Whole target" is the wall time of ``make pnr-<unit>`` or ``make pnr-<module>``, with synthesis, the corner report, the equivalence check and the reset check. The total negative slack was 0 at both corners for every block that met.

.. list-table:: Worst paths of the routed blocks
   :header-rows: 1

   * - Block
     - Worst setup path at WC
     - Worst hold path at BC
   * - ``bfec_regs``
     - ``i_rst_n`` to ``o_pslverr``, 251.4 ps
     - ``i_tx_ev_len_long`` to ``tx_long_r``, 13.6 ps
   * - ``bfec_bch_dec``
     - ``o_loc[26]`` (register) to ``o_loc[26]``, 507.0 ps
     - ``s1_6_r[10]`` to ``s1_7_r[10]``, 26.0 ps
   * - ``bfec_outer_dec``
     - ``i_drain[337]`` to ``u_syn.part_r[33]``, 197.2 ps
     - ``u_locate.u_log.p129_r[49]`` to ``u_locate.u_log.power_5_r[35]``, 10.9 ps
   * - ``bfec_rx_out``
     - ``i_drain_valid`` to ``s0_pair_r[6]``, 167.5 ps
     - ``u_gather.word_data_r[1380]`` to ``u_buf.g_ram[5].u_ram.g_macro_256x256.u_macro``, 13.9 ps
   * - ``bfec_tx``
     - ``i_line_ready`` to ``u_buf.o_data[280]``, 79.2 ps
     - ``u_frame.u_feed.skid_r[0][3]`` to ``u_frame.u_feed.o_hdr[3]``, 17.0 ps
   * - ``bfec_handoff``
     - ``i_valid`` to ``held_relmag_r[444]``, 61.4 ps
     - ``held_hard_r[651]`` to ``rls_hard_r[651]``, 13.0 ps
   * - ``bfec_framer``
     - ``o_llr[785]`` (register) to ``o_llr[785]``, 18.8 ps
     - ``delay_r[1][817]`` to ``delay_r[2][817]``, 5.3 ps
   * - ``bfec_sc_win_sched``
     - ``i_ret_code[41]`` to ``stale_map_r[156]``, 7.6 ps
     - ``list_r[39]`` to ``list_r[39]``, 29.8 ps
   * - ``bfec_sc_win_rec``
     - ``i_commit[7]`` to ``ring_r[5736]``, 73.2 ps
     - ``ev_r[7][16]`` to ``ev_r[8][16]``, 18.2 ps
   * - ``bfec_sc_win_commit``
     - ``i_query_bit[2]`` to ``p2_stale_r[2]``, 58.4 ps
     - ``p2_feed_r[247]`` to ``u_feed_r[247]``, 10.6 ps
   * - ``bfec_sc_win_track``
     - ``i_query_code[27]`` to ``o_query_bit[3]``, 19.8 ps
     - ``i_mark[1284]`` to ``bit_r[1250]``, 81.7 ps
   * - ``bfec_sc_win_dq``
     - ``i_push[4876]`` to ``ahead_r[69]``, -50.1 ps
     - ``i_push[6556]`` to ``in_r[6556]``, 37.1 ps
   * - ``bfec_sc_win_drain``
     - ``a_r[8]`` to ``o_mem_slot[0]``, -22.3 ps
     - ``b_r[9]`` to ``c_r[9]``, 16.9 ps
   * - ``bfec_ldpc_cnu``
     - ``i_msg[11]`` to ``q_r[128]``, 291.5 ps
     - ``i_post[51]`` to ``q_r[51]``, 11.9 ps
   * - ``bfec_ldpc_layer``
     - ``i_enable[0]`` to ``g_check[14].u_cnu.q_r[116]``, 329.4 ps
     - ``u_pass.stage_r[0][31]`` to ``u_pass.stage_r[1][31]``, 22.2 ps

The worst setup path of most blocks starts at an input and ends in a register a few gates later. Every input has a minimum delay of 20 ps from the ideal edge, while the clock reaches the registers 200 to 370 ps after it, so hold repair lengthens the short input paths until they hold at BC, which slows them at WC. The handoff's data inputs take 180 ps for this reason (see Constraints).

Two window parts miss setup at WC after two attempts each:

- ``bfec_sc_win_drain`` delivers its read addresses (``o_mem_slot``, ``o_mem_row``) at 372 ps, and the store and the block memory take them at 350 ps, so it misses by 22.3 ps. Its clock reaches the read registers 238 ps after the edge at WC, and the register, an inverter and the port buffer add 135 ps. In the first attempt, with the reads due at 300 ps, the clock arrived at 202 ps and the addresses left at 337 ps (-36.8 ps). The best figure is therefore an arrival of 337 ps, 37 ps later than the 300 ps that the other parts take for a neighbour's register.
- ``bfec_sc_win_dq`` takes the pushes into its count look-ahead (``ahead_r``) only until 1,236 ps, against the 1,285 ps of its budget, and misses by 50.1 ps. The look-ahead compares each push with every queued target in the cycle the push arrives. In the first attempt the heads (``o_wr``) also missed, at 456 ps against 350 ps (-106.2 ps), and now leave by 500 ps.

``make pnr-<module>`` stops at the failed slack check, so the routed netlists of both second attempts were proved equal to their RTL and passed the reset check by ``make eq-<module>`` and ``make gls-reset-routed-<module>`` afterwards.


Units not laid out whole
~~~~~~~~~~~~~~~~~~~~~~~~

We do not lay out ``bfec_ldpc_dec`` (1,775,709 cells) or ``bfec_sc_window`` (2,190,336 cells and 224 macros) whole. At the memory for each cell of ``bfec_handoff`` (5.9 GiB for 376,736 cells of netlist) the inner decoder would need about 28 GB and the window more, against 24 GB on a shared machine. Their parts are laid out alone instead (see the table above):

- Inner decoder: one check-node unit (``bfec_ldpc_cnu``) and one layer stage of one codeword (``bfec_ldpc_layer`` with ``LAYER=0``). ``bfec_ldpc_codeword`` is not laid out.
- Window: the scheduler, records, commit stages, tracker, delta queues and drain, and the component decoder (``bfec_bch_dec``, of which the window has ten). The syndrome store (690,384 cells) and the block memory (451,913 cells with 224 macros) are not laid out, because their layouts went past 5 GB in global placement beside other jobs and were stopped, and neither has parameters that would lay it out smaller without a change to its RTL. The window top is not laid out alone either.

A part alone is timed against its own clock tree and its neighbours' budgets, so the paths between parts are closed only as far as the budgets and the routed port times agree (see below).

Crossings between units
~~~~~~~~~~~~~~~~~~~~~~~

A path between two units is timed only in halves, each in the layout of its own unit against the budget of Constraints. ``make port-times-<unit>`` and ``make port-times-<module>`` read a routed block from the flow's final DEF, constraints and SPEF with OpenROAD's timer at WC (``syn/port_times.tcl``) and write ``build/pnr/<block>/port_times.txt``. For every output they give the arrival of the latest path. For every input they give the latest arrival that still meets the input's worst endpoint, which is the input delay plus that endpoint's setup slack. Both are taken from the ideal clock edge and include the block's own clock insertion, and the worst bit of each bus is listed. A port with no constrained path (a constant output, for example) is listed as having none. ``PORT_TIMES_PNR_BUILD`` may name the layout folder of another build.

In the table the driver's time is the output arrival of its worst bit. The receiver's time is 2,033 ps less the latest arrival of its worst input bit, because that latest arrival already holds the 50 ps of setup uncertainty. The sum adds the 100 ps of wire that the budget allows between units, and a crossing fits when it is at most 2,033 ps. Each block is timed on its own clock tree from an ideal edge, so the skew between the trees of two blocks is not in the figures. The registers of ``bfec_top`` itself are not laid out, and count with the 733 ps of the budget. A unit port that reaches a window part through the window top counts as the part's port, with no time for the window top's gates.

.. list-table:: Crossings between units at WC (``make port-times-<unit>``)
   :header-rows: 1

   * - Crossing
     - Driver, output arrival (ps)
     - Wire (ps)
     - Receiver, time used (ps)
     - Sum (ps)
     - Verdict
   * - LLR word and valid from the input register
     - ``bfec_top`` registers, 733 (budget)
     - 100
     - framer, 609 (``i_llr``)
     - 1,442
     - fits, 591 ps to spare
   * - receive resets from the top's registers into the framer
     - ``bfec_top`` registers, 733 (budget)
     - 100
     - framer, 808 (``i_rst_n``)
     - 1,641
     - fits, 392 ps to spare
   * - LLR words to the inner decoder
     - framer, 714 (``o_llr``)
     - 100
     - inner decoder, not laid out whole
     - n/a
     - figure missing
   * - LLR words to the handoff
     - framer, 714 (``o_llr``)
     - 100
     - handoff, 937 (``i_llr_valid``)
     - 1,751
     - fits, 282 ps to spare
   * - framer state and events to the registers
     - framer, 636 (``o_locked``)
     - 100
     - register file, 105 (``i_fr_ev_slip``)
     - 841
     - fits, 1,192 ps to spare
   * - configuration and next RX_EN to the top's registers
     - register file, 1,250 (``o_rx_en_nxt``)
     - 100
     - ``bfec_top`` registers, not laid out
     - n/a
     - figure missing
   * - configuration to the framer
     - register file, 474 (``o_rx_cfg``)
     - 100
     - framer, 570 (``i_cfg``)
     - 1,144
     - fits, 889 ps to spare
   * - codewords to the handoff
     - inner decoder, not laid out whole
     - 100
     - handoff, 1,138 (``i_valid``)
     - n/a
     - figure missing
   * - configuration to the handoff
     - register file, 474 (``o_rx_cfg``)
     - 100
     - handoff, 722 (``i_cfg``)
     - 1,296
     - fits, 738 ps to spare
   * - receive reset into the handoff
     - ``bfec_top`` registers, 733 (budget)
     - 100
     - handoff, 1,092 (``i_rst_n``)
     - 1,925
     - fits, 108 ps to spare
   * - handoff events to the registers
     - handoff, 556 (``o_ev_inner_corr``)
     - 100
     - register file, 117 (``i_ho_ev_inner_corr``)
     - 773
     - fits, 1,260 ps to spare
   * - block start to the scheduler's launch, through the window top's gates
     - handoff, 526 (``o_blk_start``)
     - 100
     - window scheduler, 1,102 (``i_start``)
     - 1,728
     - fits, 305 ps to spare
   * - tile writes to the block memory
     - handoff, 611 (``o_tile``)
     - 100
     - block memory, not laid out
     - n/a
     - figure missing
   * - row and column syndromes to the store
     - handoff, 622 (``o_csyn``)
     - 100
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - decoder inputs from the store
     - syndrome store, not laid out
     - 100
     - component decoder, 306 (``i_valid``)
     - n/a
     - figure missing
   * - decoder results to the records
     - component decoder, 226 (``o_loc``)
     - 100
     - window records, 418 (``i_dec_loc``)
     - 744
     - fits, 1,289 ps to spare
   * - drained rows to the outer decoder
     - window drain, 428 (``o_drain``)
     - 100
     - outer decoder, 999 (``i_drain``)
     - 1,527
     - fits, 506 ps to spare
   * - drained rows to the output stage
     - window drain, 428 (``o_drain``)
     - 100
     - output stage, 1,032 (``i_drain_valid``)
     - 1,560
     - fits, 473 ps to spare
   * - window event counts to the registers
     - window commit stages, 437 (``o_ev_refused``)
     - 100
     - register file, 117 (``i_sw_ev_refused``)
     - 654
     - fits, 1,379 ps to spare
   * - unreplayed event to the registers
     - window scheduler, 371 (``o_unreplayed``)
     - 100
     - register file, 91 (``i_sw_ev_unreplayed``)
     - 562
     - fits, 1,471 ps to spare
   * - receive reset into the outer decoder
     - ``bfec_top`` registers, 733 (budget)
     - 100
     - outer decoder, 669 (``i_rst_n``)
     - 1,502
     - fits, 531 ps to spare
   * - outer results to the output stage
     - outer decoder, 345 (``o_res``)
     - 100
     - output stage, 748 (``i_res_valid``)
     - 1,193
     - fits, 840 ps to spare
   * - reset and RX_EN copies into the output stage
     - ``bfec_top`` registers, 733 (budget)
     - 100
     - output stage, 977 (``i_rst_n``)
     - 1,810
     - fits, 223 ps to spare
   * - output events to the registers
     - output stage, 510 (``o_hdr_status``)
     - 100
     - register file, 117 (``i_ro_ev_outer_corr``)
     - 727
     - fits, 1,306 ps to spare
   * - transmit enable and status
     - register file, 260 (``o_tx_status``)
     - 100
     - transmit path, 1,113 (``i_tx_en``)
     - 1,473
     - fits, 560 ps to spare
   * - transmit events to the registers
     - transmit path, 511 (``o_ev_len_long``)
     - 100
     - register file, 89 (``i_tx_ev_len_short``)
     - 700
     - fits, 1,332 ps to spare


Every crossing between units with routed figures on both sides fits, and the closest is the handoff's reset copy from the register of ``bfec_top`` (108 ps to spare against the budget of that register). The register file's configuration leaves at 474 ps, against 283 ps in its layout before it had to hold until 180 ps for the handoff, because hold repair buffered it. The crossings without a figure on one side start or end in the inner decoder, the syndrome store or the block memory, which are not laid out, or in a register of ``bfec_top``. The AXI4-Stream, line and APB ports face the outside and keep 833 ps on that side, which the layouts meet (see the worst paths above).

The minimum delays are met on the side that the layouts check: the handoff holds at BC with its inputs at 180 ps, and the register file and the framer hold their outputs to 180 ps at BC in their own layouts. The inner decoder's side is not laid out.

Crossings inside the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port that meets another window part has a budget in ``syn/bfec_sc_win_*.sdc``, with a comment that names the neighbour and its figure. A neighbour's register output is taken at 300 ps after the edge, its clock insertion and clock-to-output at WC, except for the drain's reads (350 ps) and the queue heads (500 ps), whose layouts showed later figures. For most crossings the driver's output delay and the receiver's input delay add up to at least 2,033 ps, so the time the driver may use and the time the receiver may use add up to no more than 2,033 ps. Four pairs do not add up, and are closed only by the routed figures of both parts, if at all:

- the queries, which the commit stages' budget sends by 1,733 ps and the tracker takes at 1,060 ps,
- the stale bits, which the tracker delivers by 1,823 ps and the commit stages take at 1,733 ps,
- the marks, which the commit stages send by 1,200 ps and the tracker takes at 730 ps,
- the query hits, which the delta queues send by 1,320 ps and the tracker takes at 1,300 ps.

The table is read as the one between units, with no wire allowance, because the parts sit next to each other inside the window. The wire and any logic of the window top on the way are therefore not in the figures.

.. list-table:: Crossings between window parts at WC (``make port-times-<module>``)
   :header-rows: 1

   * - Crossing
     - Driver, output arrival (ps)
     - Receiver, time used (ps)
     - Sum (ps)
     - Verdict
   * - issues to the store's reads (``o_issue``, ``i_rd_*``)
     - window scheduler, 237 (``o_issue``)
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - issues to the queues' queries (``o_issue``, ``i_query_*``)
     - window scheduler, 237 (``o_issue``)
     - delta queues, 1,702 (``i_query_code``)
     - 1,939
     - fits, 94 ps to spare
   * - issues to the tracker (``o_issue``, ``i_issue``)
     - window scheduler, 237 (``o_issue``)
     - tracker, 1,514 (``i_issue``)
     - 1,751
     - fits, 282 ps to spare
   * - pass state and last stripe (``o_busy``, ``o_tau``, ``o_q_last``)
     - window scheduler, 349 (``o_tau``)
     - window records, 1,545 (``i_tau``)
     - 1,894
     - fits, 138 ps to spare
   * - stripe events (``o_stripe*``)
     - window scheduler, 827 (``o_stripe_valid``)
     - window records, 101 (``i_stripe``)
     - 928
     - fits, 1,105 ps to spare
   * - stale returns (``o_ret_*``, ``i_ret_*``)
     - window commit stages, 1,550 (``o_ret_stale``)
     - window scheduler, 292 (``i_ret_code``)
     - 1,842
     - fits, 191 ps to spare
   * - drain syndromes (``o_dr_syn``, ``i_syn``)
     - syndrome store, not laid out
     - window drain, 63 (``i_syn``)
     - n/a
     - figure missing
   * - queue heads (``o_wr``, ``i_dq_wr``)
     - delta queues, 471 (``o_wr``)
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - drain reads of the store (``o_syn_*``, ``i_dr_*``)
     - window drain, 372 (``o_syn_pair``)
     - syndrome store, not laid out
     - n/a
     - figure missing
   * - reliability planes (``o_rel_row``, ``o_rel_col``)
     - block memory, not laid out
     - window records, 863 (``i_rel_row``)
     - n/a
     - figure missing
   * - feed (``o_feed``, ``i_feed``)
     - window records, 672 (``o_feed``)
     - window commit stages, 1,063 (``i_feed``)
     - 1,735
     - fits, 298 ps to spare
   * - commit bits (``o_commit``, ``i_commit``)
     - window commit stages, 1,551 (``o_commit``)
     - window records, 177 (``i_commit``)
     - 1,728
     - fits, 305 ps to spare
   * - reliability reads (``o_rel_rd``, ``o_rel_lanes``)
     - window records, 518 (``o_rel_lanes``)
     - block memory, not laid out
     - n/a
     - figure missing
   * - data-plane accesses (``o_rmw_*``)
     - window records, 652 (``o_rmw_codes``)
     - block memory, not laid out
     - n/a
     - figure missing
   * - queries (``o_query_ofs``, ``o_query_code``)
     - window commit stages, 1,071 (``o_query_code``)
     - tracker, 953 (``i_query_code``)
     - 2,024
     - fits, 9 ps to spare
   * - stale bits (``o_query_bit``, ``i_query_bit``)
     - tracker, 1,803 (``o_query_bit``)
     - window commit stages, 242 (``i_query_bit``)
     - 2,044
     - misses by 11 ps
   * - queue counts of the next cycle (``o_count_next``, ``i_dq_count_next``)
     - delta queues, 408 (``o_count_next``)
     - window commit stages, 400 (``i_dq_count_next``)
     - 808
     - fits, 1,225 ps to spare
   * - marks (``o_mark``, ``i_mark``)
     - window commit stages, 772 (``o_mark``)
     - tracker, 1,216 (``i_mark``)
     - 1,987
     - fits, 46 ps to spare
   * - pushes (``o_push``, ``i_push``)
     - window commit stages, 1,160 (``o_push``)
     - delta queues, 797 (``i_push``)
     - 1,958
     - fits, 75 ps to spare
   * - query hits (``o_query_hit``, ``i_queued``)
     - delta queues, 1,289 (``o_query_hit``)
     - tracker, 704 (``i_queued``)
     - 1,993
     - fits, 40 ps to spare
   * - drain reads of the memory (``o_mem_*``, ``i_dr_*``)
     - window drain, 422 (``o_mem_rd``)
     - block memory, not laid out
     - n/a
     - figure missing
   * - drained tiles (``o_dr_tiles``, ``i_mem_tiles``)
     - block memory, not laid out
     - window drain, 230 (``i_mem_tiles``)
     - n/a
     - figure missing


The query loop misses. The commit stages' query registers launch the queries at 1,071 ps at WC, the tracker's select takes 743 ps, and the stale bits must be in the commit stages' stale registers by 1,791 ps, so the loop needs 1,814 ps against 1,791 ps and misses by 23 ps on the routed figures. The two rows of the loop each hide part of this, because each is read against the tracker's budget rather than the other row's figure. A second attempt laid the tracker out with the loop's real ends (queries in at 1,071 ps, stale bits out by 1,791 ps, 720 ps for the select) and missed its own setup by 31.4 ps, because its select then took about 751 ps. The tracker in the tables is therefore the layout of ``72238a2``, with 743 ps, and the loop misses by 23 ps at best.

The pushes fit on the routed figures (1,160 ps out of the commit stages, accepted until 1,236 ps by the delta queues), although the queues miss their own budget of 1,285 ps (see above). The query hits fit with 40 ps to spare, against the tracker's layout rather than its budget. The rows without a figure on one side start or end in the syndrome store or the block memory, which are not laid out.

Equivalence
-----------

``make eq-<unit>``, and the last step of ``make pnr-<unit>``, proves the routed netlist (``6_final.v``, without tap and fill cells) equal to the RTL of the unit. The reference is written from the RTL by the synthesis tool's reference writer, the stages that synthesis kept guide the search, and the macros are compared at their pins. Registers are matched freely, and the check is one way: every power-up state of the netlist must behave as some power-up state of the RTL. Only exit code 0 counts as a pass.

.. list-table:: Equivalence of the routed netlists (``make pnr-<unit>``, ``make pnr-<module>``)
   :header-rows: 1

   * - Block
     - Commit
     - Result
     - Compare points
     - Wall time
     - Peak memory
   * - ``bfec_regs``
     - ``33be0ed``
     - equivalent
     - 72
     - 1 s
     - 0.3 GB
   * - ``bfec_bch_dec``
     - ``7ecf8c4``
     - equivalent
     - 34
     - 1 min 49 s
     - 2.2 GB
   * - ``bfec_outer_dec``
     - ``820c192``
     - equivalent
     - 65
     - 36 s
     - 2.3 GB
   * - ``bfec_rx_out``
     - ``a6ec16c``
     - equivalent
     - 3,327
     - 1 min 34 s
     - 3.9 GB
   * - ``bfec_tx``
     - ``7ecf8c4``
     - equivalent
     - 1,157
     - 4 min 9 s
     - 4.8 GB
   * - ``bfec_handoff``
     - ``96ebc98``
     - equivalent
     - 9,364
     - 1 min 10 s
     - 5.6 GB
   * - ``bfec_framer``
     - ``09ff7d1``
     - no verdict, stopped after 9 min 30 s when free memory fell below 8 GB
     -
     - 9 min 30 s
     - 10.8 GB when stopped
   * - ``bfec_sc_win_sched``
     - ``72238a2``
     - equivalent
     - 159
     - 4 s
     - 0.4 GB
   * - ``bfec_sc_win_rec``
     - ``33be0ed``
     - equivalent
     - 1,967
     - 1 min 40 s
     - 6.8 GB
   * - ``bfec_sc_win_commit``
     - ``1c85530``
     - equivalent
     - 8,127
     - 1 min 2 s
     - 5.1 GB
   * - ``bfec_sc_win_track``
     - ``72238a2``
     - equivalent
     - 10
     - 50 s
     - 3.0 GB
   * - ``bfec_sc_win_dq``
     - ``09ff7d1``
     - equivalent
     - 1,514
     - 25 s
     - 3.1 GB
   * - ``bfec_sc_win_drain``
     - ``491202c``
     - equivalent
     - 1,123
     - 20 s
     - 3.1 GB
   * - ``bfec_ldpc_cnu``
     - ``820c192``
     - equivalent
     - 168
     - 3 s
     - 0.3 GB
   * - ``bfec_ldpc_layer``
     - ``820c192``
     - equivalent
     - 2,816
     - 33 s
     - 1.8 GB

The equivalence check of ``bfec_framer`` had used 10.8 GB after 9 min 30 s without a verdict, when the free memory of the shared machine fell below 8 GB during a simulation run of other work, and it was stopped there. It never had the 60 minutes of its wall budget. Its routed netlist passes the reset check (``make gls-reset-routed-bfec_framer``). The rows of ``bfec_sc_win_drain`` and ``bfec_sc_win_dq`` come from ``make eq-<module>``, run after their layouts stopped at the slack check.

Every other row was checked by ``make pnr-<unit>`` or ``make pnr-<module>`` in the same run as the layout of the tables above. To show that the check can fail, one ``AND2`` in a copy of the routed ``bfec_regs`` netlist of ``202d781`` was turned into an ``OR2``, and the check reported the copy not equivalent (exit 1).

Gate-level simulation
---------------------

The synthesized netlists run in the simulator on the platform's cell models, with timing switched off (specify blocks ignored) and every flop and RAM word unknown at the start. The figures below are for the unit netlists that ``make synth`` built from commit ``202d781``, read in place with ``GLS_NETLIST_DIR`` and ``GLS_TOP_NETLISTS``, and for the testbench of that commit with ``+known_check`` added.

Reset check
~~~~~~~~~~~

``make gls-reset-<unit>`` holds ``i_rst_n`` low for four cycles with every other input unknown and checks the control outputs once. Reset is then released with the control inputs idle (valid and start strobes low, ready high, the configuration at its register reset values), while data inputs stay unknown, and the control outputs are checked in each of the next 16 cycles. The control inputs are then unknown for eight cycles, ``i_rst_n`` is low for a single cycle, which the interface specification makes a complete reset, and the control outputs are checked in each of the 16 cycles after it. They are not checked within that reset cycle, because a unit that takes a registered copy of the reset reaches its reset values one cycle later. A unit passes only if all 33 checks find every control output known. The benches in ``dv/gls`` share one checker (``bfec_gls_reset_check``), which drives clock and reset and checks the outputs it is given. Each bench declares only the inputs it drives idle and the control outputs it checks. Data inputs and the other outputs are left unconnected, so every data input is unknown in every cycle. ``bfec_regs`` keeps its own bench, which checks every output, after the first reset only. ``make pnr-<unit>`` runs the same check on the routed netlist, and ``make gls-reset-routed-<unit>`` runs it alone. The checker run with no clock edge in reset fails every check on the transmit netlist, so the check can fail.

Before this run the handoff bench left ``i_llr_valid`` open, and the output-stage bench ``i_ram_en``. Both are now driven: the LLR valid is low once reset is released, and the RAM enable follows the reset as in ``bfec_top``.

The routed netlist of every block in the layout tables above passes all its checks. Most were checked by ``make pnr-<unit>`` or ``make pnr-<module>`` in the same run as the layout, and ``bfec_framer``, ``bfec_sc_win_rec``, ``bfec_sc_win_drain`` and ``bfec_sc_win_dq`` by ``make gls-reset-routed-<block>`` after their layout targets had stopped. The tables below describe the netlists of earlier commits.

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
