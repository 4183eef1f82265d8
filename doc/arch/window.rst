Staircase window
----------------

``bfec_sc_window`` holds the newest staircase blocks, keeps the syndromes of their component codes, runs one decoding pass per block with ten ``bfec_bch_dec`` decoders, applies each correction to the stored bits and to the syndromes of both crossing codes, and drains every block once it is final. The pipeline never stalls. Which decodes commit depends only on the pass, the stored data and the rules below, never on gaps in the input, so the reference model can follow it cycle by cycle.

Codes, blocks and sets are those of the interface specification, section "Staircase code". Code ``(i, r)`` has position ``p`` at ``B(i-1)[p][r]`` for ``p < 512`` and at ``B(i)[r][p-512]`` otherwise, and ``h(p)`` is the syndrome column ``{S5, S3, S1}`` of position ``p``.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_sc_win_pkg.sv``
     - constants, pipeline records, ``h`` tables for crossing deltas
   * - ``bfec_sc_window.sv``
     - block indices, pass launch, absent passes, the ten decoders, wiring
   * - ``bfec_sc_win_sched.sv``
     - issue order, stripe events, replay list
   * - ``bfec_sc_win_syn.sv``
     - syndrome store, decoder read buses, handoff writes
   * - ``bfec_sc_win_rec.sv``
     - stripe records of decoder results, reliability lookup, veto, data-plane access record
   * - ``bfec_sc_win_commit.sv``
     - deltas, queue room, stale rule, commit decision, events
   * - ``bfec_sc_win_track.sv``
     - stale bits of the codes in flight
   * - ``bfec_sc_win_dq.sv``
     - merging delta queues, one per syndrome bank
   * - ``bfec_sc_win_flip.sv``
     - flip masks of a stripe, built inside the block memory
   * - ``bfec_sc_win_mem.sv``
     - 224 block-memory macros and their access schedule
   * - ``bfec_sc_win_drain.sv``
     - drain of final blocks with their row-code syndromes

Reset and block strobes
~~~~~~~~~~~~~~~~~~~~~~~

The window takes its reset and the handoff's block strobes as several copies of one signal, each from its own flop in the sending unit, so that no single net crosses into the window with hundreds of loads. All copies of a signal carry the same value in every cycle. Assertions check the reset copies against each other in every cycle after the first, reset or not, and the strobe copies while the window is out of reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Bit and load group
   * - ``i_rst_n``
     - ``WIN_RST_COPIES`` (19)
     - ``WIN_RST_TOP`` the window's own logic, then one bit for each part (``WIN_RST_SCHED`` to ``WIN_RST_DRAIN``), then one for each decoder from ``WIN_RST_DEC``
   * - ``i_blk_start``
     - ``BLK_START_COPIES`` (2)
     - ``BLK_START_SLOT`` the index and slot assignment, ``BLK_START_PASS`` the launch of an absent pass
   * - ``i_blk_done``
     - ``BLK_DONE_COPIES`` (2)
     - ``BLK_DONE_PASS`` the launch of a present block's pass, ``BLK_DONE_CSYN`` the slot of the column syndromes

Storage
~~~~~~~

Block ``b`` lives in slot ``b mod 7``. A slot is 32 ``fakeram7_64x256`` macros behind ``bfec_ram_sp``, one per bank. Tile ``(R, C)`` is in bank ``(R + C) mod 32`` at address ``R`` for the data plane and ``32 + R`` for the reliability plane, so a tile row or a tile column touches every bank once. One slot is being filled, five are in the window and one is being drained.

The syndrome store holds seven sets of 512 x 33 bits in flops, set ``i`` in slot ``i mod 7``, banked 32 ways (code ``r`` is entry ``r div 32`` of bank ``r mod 32``). Seven slots are needed, not six: the drain of block ``j-4`` reads set ``j-4`` during the 256 cycles after pass ``j``, while set ``j+2`` already receives the column syndromes of block ``j+1``. Every entry has a valid flag and reads as zero while the flag is clear. The drain clears the flags of each pair it reads, which releases the slot code by code.

Each bank of each slot has one read port and two write ports:

- the delta port, written by the oldest entry of the bank's delta queue,
- the handoff port, written by a column-syndrome group or a row syndrome.

When both ports write one entry in a cycle, the entry takes the XOR of both. Column groups have priority on the handoff port. A row syndrome that meets a group of the same slot and bank waits in a one-entry register of its bank and is written when the port is free. This happens only in the 16 cycles of a column transfer, and a bank receives a row at most every 16 cycles, so one entry is enough. The handoff never uses the delta port, so queue occupancy, and with it every refusal and stale decision, is independent of input timing.

Row syndromes of the filling block ``f`` go into set ``f``. The column transfer that starts in the cycle of ``i_blk_done`` of block ``f`` goes into set ``f+1``.

Blocks, sets and passes
~~~~~~~~~~~~~~~~~~~~~~~

Indices are assigned from 0 after reset, one per ``i_blk_start`` in the cycle it is presented, and one per absent pass. When ``i_blk_done`` and ``i_blk_start`` come in the same cycle, the done belongs to the older block. Set ``i`` is valid when indices ``i-1`` and ``i`` both hold a present block and block ``i`` has neither ``sos`` nor ``start_flag``.

Pass ``j`` of a present block starts at cycle ``S = T + 2``, where ``T`` is the cycle in which ``i_blk_done`` of block ``j`` is presented, but not before 256 cycles after the previous pass start. Below, ``τ`` is the cycle relative to ``S``. Pass ``j`` decodes the valid sets among ``j-3 .. j``.

Issue order
~~~~~~~~~~~

Decoders 0 to 4 form lane 0 and decoders 5 to 9 form lane 1. Each lane has a stream of codes, five per cycle: stream code ``k`` issues at ``τ = floor(k/5)`` on decoder ``5l + (k mod 5)``.

.. list-table::
   :header-rows: 1

   * - Stream codes ``k``
     - Half
     - Lane 0
     - Lane 1
     - Code index
   * - 0 .. 511
     - first
     - lower even set
     - higher even set
     - ``k``
   * - 512 .. 1023
     - second
     - lower odd set
     - higher odd set
     - ``k - 512``
   * - 1024 ..
     - replay
     - set ``j-3``
     - idle
     - see Replays

For even ``j`` the first half decodes sets ``j-2`` and ``j`` and the second ``j-3`` and ``j-1``. For odd ``j`` the first half decodes ``j-3`` and ``j-1`` and the second ``j-2`` and ``j``. A code of an invalid set is not issued and its decoder idles. At ``τ = 102`` each lane issues codes 510 and 511 of the first half and codes 0, 1 and 2 of the second.

Stripe ``q`` of a lane is stream codes ``16q .. 16q+15``. It is stripe ``q mod 32`` of its set, or a replayed stripe for ``q >= 64``. Its last code issues at ``e(q) = 3q + 3 + floor(q/5)``.

The issue of each decoder is a register. The schedule computes it one cycle ahead from the pass state it will have in the issue cycle (start, ``τ``, parity, valid sets, replay list), so the store's read address starts at a flop and the issue cycles stay as above. The one input taken a cycle early is the stale map of the retiring set, which decides the valid bit of a replayed code. A replayed code therefore issues only if it was marked stale by the end of the cycle before its issue. This changes nothing in practice, because no delta reaches set ``j-3`` after ``τ = 129`` (see Replays), and the list itself is taken at ``τ = 190``.

Pipeline timing
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - syndrome read of a code issued at ``t``
     - ``t``
   * - decoder input
     - ``t + 2``
   * - decoder result
     - ``t + 14``
   * - reliability-plane read of stripe ``q``
     - ``e(q) + 14``
   * - reliability lookup of every code of stripe ``q``
     - ``e(q) + 15``
   * - feed into the first commit stage
     - ``t + 19``
   * - commit decision ``c``
     - ``t + 21``
   * - queue update with the deltas of decision ``c``
     - end of ``c + 2``
   * - data-plane read of stripe ``q``
     - ``e(q+2) + 15``
   * - data-plane write of stripe ``q``
     - ``e(q+2) + 16``

The decoder latency from syndrome read to commit decision is L = 21 cycles. A read at cycle ``t`` sees every store write made up to the end of cycle ``t-1``.

Memory schedule
^^^^^^^^^^^^^^^

Each stripe event opens a window of three cycles at ``e(w) + 14``: the reliability plane of stripe ``w`` is read, then the data plane of the tiles that stripe ``w-2`` flips is read and written back with the flips XORed in. Since ``e(w+1) - e(w)`` is 3 or 4, windows never overlap and a bank sees at most three accesses per window. The data write of a stripe precedes the next stripe's data read, which covers the tiles shared at the half boundary: tile ``(0, 31)`` of ``B(j-1)``, for example, is written by stripe 31 of set ``j`` and then by stripe 0 of set ``j-1`` one window later. The reliability plane is never written by the window, and its lookup uses the macro outputs in the cycle after the read.

The data-plane access is driven from registers of the records part. In the cycle before the data read of stripe ``w - 2`` the records part takes that stripe's record out of its ring and holds it through the write:

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - ``rmw_hit_r``
     - for each slot, the lane and side that own it (side 0 the row tiles of ``B(i)``, side 1 the column tiles of ``B(i-1)``), from the stripe's set offset and the slot table
   * - ``rmw_cand_r``, ``rmw_live_r``
     - for each code, whether it is a candidate, and for each position, whether the code was issued with at least that many positions
   * - ``rmw_pos_r``
     - for each position, its side, its bank (the tile index turned by ``s``) and its bit in the tile
   * - ``rmw_sel_r``
     - the ring entry of the stripe, one-hot
   * - ``rmw_s_r``, ``rmw_rd_r``, ``rmw_wr_r``
     - the stripe's ``s`` and the read and write strobes

The last codes of stripe ``w - 2`` can be decided as late as the cycle of its data read, so their commit bits stay in the ring, and ``rmw_sel_r`` picks them with one AND-OR level. The block memory expands the held record into the tiles to read, the tiles to write and the flip masks (``bfec_sc_win_flip``). A macro that a flip access owns takes the flip address and, as write data, its read data XORed with the mask of its lane and side, whether it writes or not. The flip decode therefore drives only the macro enables and not the select of the 256 data bits. No access moves to another cycle.

Feed to the commit stages
^^^^^^^^^^^^^^^^^^^^^^^^^

A code issued at ``t`` enters the first commit stage at ``t + 19`` with its decoder result, its candidate and veto bits and the tag of its stripe, all from the ring of the records part. A code is fed when the pass is at ``τ >= 19``, its stripe is at most the last stripe of the pass (``q_last``) and the ring holds a result for it. Otherwise its feed is zero.

The feed leaves registers. In the cycle before the feed the records part takes the pass cycle it will have (``τ + 1``), forms the stream code of each decoder, compares its stripe with ``q_last`` and reads the ring entry and the stripe tag:

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - ``feed_r``
     - the feed of each decoder for the next cycle, zero when the code is not fed
   * - ``fresh_r``
     - for each of the five codes of a lane, the code ``y`` of its stripe, one-hot, when that stripe is looked up in this cycle and fed in the next
   * - ``look_cand_r``, ``look_vetoed_r``
     - the candidate and veto bits that the last lookup wrote into the ring, for each lane and code of the stripe

The first codes of stripe ``q`` issue at ``e(q) - 3`` and are fed at ``e(q) + 16``, the cycle after their lookup. Their candidate and veto bits are not yet in the ring when the feed register loads, so these two bits of the feed are taken from the lookup copy through ``fresh_r``, one AND-OR of 16 terms. Every other feed bit is a register output, and no path runs from ``i_busy``, ``i_tau`` or ``i_q_last`` to an output.

The registered feed equals the feed formed in its own cycle from the pass state and the ring, for these reasons:

- A pass starts only while none runs, so a pass at ``τ >= 18`` is at ``τ + 1`` in the next cycle.
- A pass ends 26 cycles after ``e(q_last)``, and its last code is fed at ``e(q_last) + 19``. A feed that would load in the last cycle of a pass already fails the stripe compare, so the feed register needs no busy bit of the next cycle.
- ``q_last`` is at least 63 from the start of a pass to its end, and changes only at a pass start and while the replay list is taken (``τ = 192`` to ``197``). The feeds that load in those cycles are those of ``τ <= 198``, codes up to 899 (stripe 56), which pass the compare for any such ``q_last``. Until ``τ = 222`` every fed stripe is below 64.
- The stream code of the feed is 11 bits and reaches at most 1,164 in the last cycle of a 250-cycle pass, so the stripe compare never wraps.
- The ring takes the result of a code at ``t + 14`` and the tag of stripe ``q`` at ``e(q) + 14``, and stripe ``q + 4`` writes the same entry from ``e(q) + 23``, after the last feed of stripe ``q`` has loaded at ``e(q) + 18``. The lookup at ``e(q) + 15`` is the only ring write that lands in the cycle before a feed, and the copy covers it. The commit bits are also written into the ring, but the feed does not carry them.

An assertion compares every feed with the one formed from the ring and the pass state of its own cycle, in every cycle out of reset, so each window bench case checks the registers against the direct selection. Two more check the range and the steady cycles of ``q_last``. No event moves to another cycle, and the reference model is unchanged. The whole feed register and ``fresh_r`` are reset, so the feed is zero from the cycle after a reset until a new pass reaches ``τ = 19``, whatever the schedule's outputs are during the reset. The lookup copy is not reset, because ``fresh_r`` masks it.

The records part is built alone with ``syn/bfec_sc_win_rec.sdc``. Each port shared inside the window gets the time that the other side leaves it, so the two sides of a crossing add up to no more than the period less the 50 ps uncertainty (2,033 ps). Where the other side is a part with constraints of its own, both files carry the same split. Every input keeps a minimum delay of 100 ps and every output one of 20 ps for the hold check at BC (the earliest insertion on the window's clock tree less skew, and the common constraints):

.. list-table::
   :header-rows: 1

   * - Ports
     - Other side
     - Other side uses (ps)
     - Records part's budget (ps)
     - Sum (ps)
   * - ``i_busy``, ``i_tau``, ``i_q_last``
     - schedule registers, output delay 1,633 in the schedule's own constraints (its last layout delivers them at 308 to 371 ps at WC)
     - 400
     - input delay 400, 1,633 left
     - 2,033
   * - ``i_slot_tab``
     - slot table register of the window top, wired
     - 100
     - input delay 100
     - 2,033
   * - ``i_stripe_valid``, ``i_stripe``
     - stripe event of the schedule, unit budget
     - 1,200
     - input delay 1,200, straight into registers
     - 2,033
   * - ``i_dec_valid``, ``i_dec_loc``, ``i_dec_syn``
     - decoder outputs and the syndrome delay of the window top, unit budget
     - 1,200
     - input delay 1,200, into the ring
     - 2,033
   * - ``i_commit``
     - commit stages, output delay 300
     - 1,733
     - input delay 1,783, 250 left
     - 1,983
   * - ``o_feed``
     - commit stages, unit input budget
     - 1,200
     - output delay 1,200, out by 833
     - 2,033
   * - ``o_rmw_*``
     - block memory, unit input budget
     - 1,200
     - output delay 1,200, out by 833
     - 2,033
   * - ``o_rel_rd``, ``o_rel_lanes``
     - slot select of the window top, then the block memory with the unit input budget
     - 100 and 1,200
     - output delay 1,300, out by 733
     - 2,033
   * - ``i_rel_row``, ``i_rel_col``
     - block memory macros (218 ps to read data) and a select of seven slots, output delay 1,200 in the block memory's own constraints
     - 833
     - input delay 833, 1,200 left
     - 2,033

The pass state keeps 29 ps over the schedule's latest output in its last layout for the wire through the window top. The reliability lookup needs about 1,100 ps from its ports, so the block memory, whose path is one macro read and one select, keeps the rest of the period.

Commit rule
~~~~~~~~~~~

A decode is a candidate when the decoder succeeded with at least one position and no flipped bit is reliable. A reliable flipped bit vetoes the decode. The veto is applied here, in the commit pipeline, where the stripe's reliability read lands, and not in the decoder. A candidate commits unless it is stale or refused.

A committing decode of code ``(i, r)`` whose read syndrome was ``S`` produces these deltas:

- own delta ``S`` into code ``(i, r)``,
- ``h(512 + r)`` into code ``(i-1, p)`` for each position ``p < 512``,
- ``h(r)`` into code ``(i+1, p-512)`` for each position ``p >= 512``.

The own delta is the syndrome the decode read, which equals the XOR of ``h(p)`` over its positions whenever the decoder succeeds. Since the decode is not stale, the code's syndrome becomes zero.

Stale rule
^^^^^^^^^^

A delta is decided at the commit decision ``g`` of the decode that makes it and written into the store at cycle ``w`` (``w >= g + 3``). A decode of code ``X`` read at ``r`` and decided at ``c`` is stale when some delta for ``X`` has ``g < c`` and ``w >= r``, or has ``g = c`` and comes from a decode earlier in the commit order. A stale decode commits nothing and is counted as stale, whatever its result.

The commit order within a cycle is first-half codes before second-half codes, then decoder index. Only ``τ = 123``, the decision of the codes issued at ``τ = 102``, holds both halves. For example, ``(j, 511)`` and ``(j-1, 0)`` share bit ``B(j-1)[0][511]`` and are decided together there for even ``j``: ``(j, 511)`` commits first and stales ``(j-1, 0)``. Within one half no decode can stale another of the same cycle, because the sets of a half share no block.

The tracker keeps one stale bit per code of the four sets. Every delta with ``g < c`` and ``w >= r`` is caught by one of three checks:

- at the read ``r`` the bit is cleared and then set if the code has an entry in its queue, the head included, or in the queue's input stage, which covers every delta decided up to ``r - 2`` and not yet written,
- the crossing deltas of decision ``g`` are held in the mark register during ``g + 1`` and set the bits of their targets at the end of ``g + 1`` (the marks), which covers the decisions from ``r - 1`` to ``c - 3``,
- the bit is read at ``c - 1`` together with a compare against the mark register, which holds decision ``c - 2`` then,
- the decision at ``c`` compares the code with the mark register, now holding decision ``c - 1``, and with the crossing deltas of the earlier commits of its own cycle.

A mark and a read's clear can fall on the same edge, for a delta decided at ``r - 1``. The mark wins, because the bit is written as the old bit without the cleared codes, OR the query result, OR the marks.

Own deltas set no mark. A code is issued again only in a later pass or, once stale, as a replay, and by then its own delta has been written.

Delta queues
^^^^^^^^^^^^

Each of the 32 syndrome banks has a queue of four entries (slot, entry, 33-bit value). At the end of every cycle the oldest entry is XORed into the store. Then the deltas decided two cycles before are added. A bank has five queue inputs per decision, taken in this order:

- input 0, the own delta of lane 0 whose code is in the bank,
- input 1, the own delta of lane 1 whose code is in the bank,
- inputs 2 to 4, the crossing targets of the bank in the order of their first delta among all candidates of the decision (deltas ordered by decoder, then by position). An input carries the XOR of the committed deltas for its target and is valid when at least one of them commits, whether or not the delta that leads its group commits.

The result is defined as if the inputs were taken one after another. An input whose target already has an entry, after the head has left, is XORed into it. Otherwise it takes a new entry at the tail, unless an earlier input of the same decision already took one for that target. All deltas for one code therefore share one entry and one write. A queue holds at most one entry per target.

Commit stages
^^^^^^^^^^^^^

The decisions and the queue update run in five stages. ``c`` is the decision cycle of the codes issued at ``c - 21``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``c - 2``
     - decoder results and reliability in, crossing targets and their slots, every pair of targets compared, one-hot bank of every target and own delta
   * - ``c - 1``
     - leaders of equal targets, rank of each leader in its bank, group bit of each delta, the counts ``x`` and ``u`` as the need of each code per room value, delta values, tracker read, own-input selection per bank and lane, the queue count of the start of ``c`` registered from the queues' look-ahead
   * - ``c``
     - room for each count the queue may hold, refusal, stale rule, commit, marks for the tracker, the count ``a(b)`` of queue inputs per bank and the first room step for the next decision
   * - ``c + 1``
     - queue inputs from the registered commit bits, written into the queue's input stage at the end of the cycle
   * - ``c + 2``
     - merge of the input stage into the queue, queue registers written at the end of the cycle
   * - ``c + 3``
     - earliest store write of a delta of decision ``c``

The two decision stages are built so that no late value drives a wide select:

- the targets are compared pairwise before the register of ``c - 2``, so the group stage starts from registered equality bits,
- a delta is a member of group ``g`` when the leader of its target has rank ``g``, and its bank is applied where the member bits are used,
- ``u`` and ``x`` are kept as thermometers (bit ``t`` set when the count is at least ``t``), summed over the codes by a prefix tree, and the stage registers for each code and bank whether its need exceeds each room value from 0 to 4,
- the room step that takes in ``a(c-2)`` is made at ``c - 1`` for every count ``n`` from 0 to 4, so decision ``c`` only adds ``a(c-1)`` and the queue count picks one of five ready answers,
- the queue count of the start of ``c`` is held one-hot in a register of the commit stages (``count_is_r``), written at the end of ``c - 1`` from the queues' look-ahead count, so no path runs from the queues' registers into the decision,
- the slots of the marks and of the decision's targets are compared with every set of the pass, and the set offset of a code picks a result,
- the flip event is the sum of the position counts of the committing decodes.

None of this changes a decision or the cycle it is made in.

An own input takes its slot, entry and value from registers written at ``c``, so only a one-hot AND-OR with the commit bits is left. A crossing input is the XOR of the values of its committed member deltas. The merge then compares, all at once:

- every input with every entry left after the head,
- every input with every earlier input of the same bank.

The compares between inputs are made when the inputs enter the input stage and are registered with them. An input is new when it hits no entry and no earlier input has its target. Its entry is the number of entries left after the head plus the number of new inputs before it, kept as a thermometer that each new input shifts by one, so the entry an input takes is one AND of two neighbouring bits. An entry that is kept takes the XOR of every input that hits it, and a new entry takes the XOR of its input and every later input with the same target. This gives exactly the queue that the one-after-another rule gives.

Each queue works out in cycle ``t`` the count it will hold at the start of ``t + 2`` and registers it (``ahead_r``, port ``o_count_next``, input ``i_dq_count_next`` of the commit stages), so in cycle ``t + 1`` the port shows the count of the next cycle. The commit stages register it at the end of ``t + 1``, and decision ``t + 2`` reads exactly the count ``n(b)`` of the refusal rule below. The rule, the decisions and the cycle of every event stay as they were. Only the source of ``n(b)`` moves.

The count follows from what the queue already knows in cycle ``t``. ``ahead_r`` holds the count at the start of ``t + 1``, and the merge at ``t + 1`` keeps every entry but the head and adds one entry for each new input of decision ``t - 1``, the inputs that arrive at the input stage in ``t``:

- ``count(t + 2) = min(max(count(t + 1) - 1, 0) + f, 4)``, where ``f`` is the number of new inputs, since a head leaves only when there is one,
- the targets queued after the head leaves at ``t + 1`` are those of the entries kept at ``t`` (all but the head) and of every valid input merging at ``t``, less the head of ``t + 1``,
- that head is the first entry kept at ``t`` when there is one, and otherwise the first valid input merging at ``t``,
- an arriving input is new when it is valid, its target is not among those queued after the head leaves, and no earlier arriving input of the bank has its target (the compare that the input stage already registers).

Every term comes from the queue's registers or from the arriving inputs, and none from the merge itself. The pushes used to go straight into the input stage and now also feed these compares, so both parts budget them. The commit stages must deliver them by 1,240 ps (an output delay of 843 ps), and the queues take them at 1,285 ps, which leaves the look-ahead about 750 ps. Because a queue holds at most one entry per target, the head's target is not queued again, so the set is exact. The limit of 4 keeps the sum within the count's width. A merge that would pass it is an overflow, which the refusal rule prevents and ``a_no_overflow`` checks. ``o_count`` stays as it was, for the window's assertion that a pass launches with empty queues and for the testbench.

The queues assert that the count equals the look-ahead of the cycle before (``a_count_next``) in every cycle that does not follow a reset cycle, because a reset clears the queue and ``ahead_r`` together. Both proofs carry the same property. In the queue proof the induction closes on it together with the properties the proof already holds (one entry per target, contiguous entries). In the commit-stage proof the look-ahead is the only count that the commit stages see.

The input stage at ``c + 1`` was added because synthesis of the commit stages and the queues alone, each at the slow corner with its ports budgeted at 40% of the clock, showed that the two halves do not fit one cycle. The queue inputs leave the commit stages 1,030 to 1,140 ps after the clock on the layout estimate, and the merge needs about 1,350 ps from its inputs. The stage moves the queue update one cycle later than before, which the room, the tracker and the reference model follow.

Refusal
^^^^^^^

Refusal is evaluated at each decision ``c``. ``a(b, g)`` is the number of queue inputs that the commits of decision ``g`` give bank ``b``: one per committing own delta and one per distinct crossing target of the committing decodes, counted before any merge with entries already queued. The inputs of ``c`` merge at the end of ``c + 2``, after those of ``c - 2`` (end of ``c``) and ``c - 1`` (end of ``c + 1``), and a head leaves at the end of each of these cycles when the queue holds one. With ``n(b)`` the number of entries at the start of ``c`` and ``dec(v) = max(v - 1, 0)``:

- ``room(b) = 4 - dec(dec(dec(n(b)) + a(b, c-2)) + a(b, c-1))``,
- for candidate ``d`` in decoder order, ``x(d, b)`` is the number of distinct crossing targets in bank ``b`` among the crossing deltas of candidates ``0 .. d``, and ``u(d, b)`` is ``x(d, b)`` plus the number of candidates among ``0 .. d`` whose own delta is in bank ``b``,
- candidate ``d`` is refused when some bank ``b`` that receives one of its deltas has ``u(d, b) > room(b)`` or ``x(d, b) > 3``.

Stale and refused candidates of decision ``c`` count in its ``x`` and ``u``, but a candidate of ``c - 1`` or ``c - 2`` that did not commit adds nothing to ``a``. No bank takes more than three crossing targets from one decision. A refused decode is refused whole and counted, and a decode that is both stale and refused counts only as stale. Taking the candidates in order means that the first candidate of a cycle always fits a bank with four free entries. An unordered rule (refuse every candidate touching a full bank) was tried first and let two decodes of one cycle, with three crossing targets in one bank, refuse each other in every pass.

The room follows the queue exactly as long as every input takes a new entry, and it is conservative when an input merges with a queued entry, so a queue never holds more than four entries after any update. An earlier form that ignored the heads leaving (``4 - n - a(c-2) - a(c-1)``) refused 50 of the 512 decodes of a one-row burst, whose deltas all meet in one bank. A refused decode leaves no trace: it sets no mark in the tracker, adds nothing to ``a``, has no valid queue input and flips no bit, because the flip masks, the marks and the queue inputs all take the same commit bit. Its code keeps its syndrome and is decoded again in the next pass that holds its set. Set ``j-3`` has no such pass, and its refused codes are not replayed, because the replay list takes only stale codes. Their bits leave uncorrected unless the crossing codes fix them, and the loss shows only in ``o_ev_refused``. A decode is refused for one of two reasons: the entries already queued or in flight leave its bank less room than the inputs that the candidates up to it bring, or one decision brings the bank more than three crossing targets. The second needs no queued entry at all. For example, with empty queues, a candidate with three crossing targets in one bank commits and the next candidate of the same decision with a fourth target there is refused.

Under AWGN refusals are rare. ``make perf-refusals MODEL_JOBS=2`` sends the same frames (the channel of ``make perf``, seed 1, 7,000 counted frames a point) through two receivers of the reference model, one with the rule and one with the rule turned off, where every candidate commits and a queue may hold more than four entries. A frame is about 2,048 component decodes. At pre-FEC BER 1e-2 the 7 refusals each came from one decision alone, with nothing queued or in flight in the banks the decode touched, and none of them was a decode of the retiring set. At no point did a refusal hit the retiring set or change an output bit or flag.

.. list-table::
   :header-rows: 1

   * - Pre-FEC BER
     - Refused
     - Per frame
     - Per decode
     - Retiring set
     - Banks idle
     - Frames with a refusal (most in one)
     - Post-FEC bit errors, rule on and off
     - Output frames that differ
   * - 5e-3
     - 0
     - 0 (below 4.3e-4 at 95% confidence)
     - 0
     - 0
     - 0
     - 0
     - 0 and 0
     - 0
   * - 1e-2
     - 7
     - 1.0e-3 (below 1.9e-3 at 95% confidence)
     - 4.9e-7
     - 0
     - 7
     - 7 (1)
     - 0 and 0
     - 0
   * - 1.4e-2
     - 1,025
     - 0.15
     - 7.2e-5
     - 0
     - 382
     - 848 (4)
     - 0 and 0
     - 0

With the rule off the 1e-2 run had 8 candidates that the rule would have refused, a deepest queue of 5 entries and the same staircase flip count. At 1.4e-2 queues reached 6 entries and the flip counts differ by 44 of 3.9 million, while the decoded frames stay the same. The three points took 1,011, 607 and 433 s with two processes on a shared machine. With none in 7,000 frames, refusals of the retiring set at 1e-2 stay below one in 2,300 frames at 95% confidence.

The decision of ``c`` reads the queue as it stands at the start of ``c``, written at the end of ``c - 1``. A reset of one cycle is enough to cut a pass cleanly. It clears the control state of every step between issue and store:

- the issue registers, the pass state and the replay list of the schedule,
- the decoder valid pipeline and the syndrome store's read valid bits,
- the stripe events and the feed registers of the records, so no feed leaves them until a new pass reaches ``τ = 19``, and the strobes, slot owners and ring entry of the data-plane access record,
- the valid and candidate bits of the first two commit stages, the one-hot bank bits and pair compares that carry a valid bit, the registered commit bits, the marks, the ``a`` count and the first room step, which restart as if no input were in flight,
- the event registers of the commit stages,
- the tracker's stale bits, the valid bits of the queue's input stage and of its entries,
- the store's valid flags and the held row syndrome of each bank, while the block indices restart at 0.

The queue count is the number of valid entries, so it is zero after reset with them. In the reset cycle the event ports still show the decisions of the cycle before, although their deltas and flips are dropped. From the next cycle they are zero, and nothing of the decision made in the reset cycle is shown. The event registers are also held at zero in the cycle after a reset, whose decision has every valid and candidate bit clear and so no events. This keeps the unknown stage registers without reset away from the event ports in a four-state run of the netlist. Both write ports of the store set the flag of the entry they write, and a write into an entry with a clear flag takes the written value alone.

A decode in flight at reset therefore never commits, and no delta or flip of the cut pass reaches a slot that the new stream reuses.

Replays
~~~~~~~

Stale decodes only occur in the second half, when their read precedes the last first-half deltas being written. A stale code of a set that the next pass decodes again waits for it. For even ``j`` the second half holds set ``j-3``, which retires after this pass, and its stale codes are replayed on lane 0 after stream code 1023.

The replay list holds the stale codes of set ``j-3`` decided before ``τ = 190``. Replay stripe ``u`` is lane-0 stream stripe ``q = 64 + u`` and takes the ``u``-th stripe of set ``j-3``, in ascending order, that holds such a code. Only the stale codes of that stripe issue, and the other slots of the stripe idle. A replay stripe issues only if ``q <= 69`` (``e(q) <= 223``), which keeps the pass within 250 cycles. Each stale code of set ``j-3`` that is not replayed, including one decided at ``τ >= 190``, gives one pulse of ``o_ev_unreplayed``. The last first-half deltas are written into the store by ``τ = 129``, so a stale code is read by then and decided by ``τ = 150``.

Pass length
~~~~~~~~~~~

A pass is busy up to ``τ = e(q_last) + 26``, where ``q_last`` is 63 or the last replay stripe: the last decision is at ``e + 21`` and the last data write is at ``e(q_last + 2) + 16``. The queue entries of the last decision are written into the store by ``e + 27``, at most ``τ = 250``, before the drain reads the first syndromes of set ``j-4`` at ``τ = 252`` and long before the next pass. That is one cycle after the busy state ends, and the drain, which reads set ``j-4`` from ``τ = 252``, is the first step that needs them. Without replays a pass takes 231 cycles. Six replay stripes bring it to 250.

Drain
~~~~~

Block ``j-4`` is final after pass ``j``. Its drain starts at ``τ = 250`` of pass ``j``: tile row ``R`` is read at ``τ = 250 + 8R``, and row pair ``p`` (rows ``2p`` and ``2p+1``) leaves at ``τ = 253 + p`` with the syndromes of codes ``(j-4, 2p)`` and ``(j-4, 2p+1)``, which are read and released at ``τ = 252 + p``. ``chk_skip`` is set when set ``j-4`` is not valid. At full rate passes start every 256 cycles and drained blocks follow each other without an idle cycle. An absent block is not drained, but its syndrome slot is released on the same schedule.

The column transfer into set ``j+3``, which reuses the slot of set ``j-4``, begins no earlier than ``τ = 510`` of pass ``j`` and writes codes ``32g`` to ``32g+31`` in its cycle ``g``. The drain has released those codes at least 18 cycles earlier.

Streams and absent blocks
~~~~~~~~~~~~~~~~~~~~~~~~~

After ``i_eos``, and until the next ``i_blk_start``, the window runs passes with an absent newest block so that held blocks slide out. An absent pass starts at ``S`` when, in cycle ``S-1``, an ``i_eos`` has been seen after the last ``i_blk_start``, no ``i_blk_start`` is presented, no pass is running or waiting, one of the four newest indices holds a present block, and ``S`` is at least 256 cycles after the previous pass start. The absent index is assigned in cycle ``S-1``. Its set and the next set are invalid. A new stream's first block simply takes the next index, and its set is invalid because of ``sos``.

The window relies on seeing a stream's ``i_eos`` after the stream's last ``i_blk_done`` and before the next stream's first ``i_blk_start``, or not at all. With ``n_lock`` of 0 or 1 the framer can release a new stream's first word one valid word after the loss, and its block start then reaches the handoff's outputs before the delayed end, so the handoff drops that end. A late end would mark the window idle while the new block fills, and absent passes would then take indices and slots in the middle of the new stream. ``a_eos_outside_block`` fires on an ``i_eos`` in the cycle of an ``i_blk_start`` or between a start and the done of its block.

A stream without an end needs no special handling. Its held blocks leave as the next stream's blocks push them. The passes of the new stream's first blocks decode the old stream's last sets, and the new first block's own set is invalid, as in an absent pass.

Events
~~~~~~

Event ports count the decisions made one cycle earlier.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``o_ev_flips``
     - bits flipped by committing decodes
   * - ``o_ev_veto``
     - vetoed decodes that were not stale
   * - ``o_ev_stale``
     - stale decodes
   * - ``o_ev_refused``
     - refused candidates that were not stale
   * - ``o_ev_unreplayed``
     - one pulse per stale code of the retiring set that was not replayed

Assertions and proof
~~~~~~~~~~~~~~~~~~~~

The tracker's properties are concurrent assertions in the RTL:

- every delta of a committing decode has a queue input, and no queue input carries a delta of a decode that did not commit (``a_no_partial_commit``, ``a_refused_whole``),
- no stale decode commits, and no decode commits while a delta for its code is in a queue entry (``a_no_stale_commit``, ``a_commit_not_queued``). The proof's property of that name also covers the queue's input stage and the queue inputs of the decision of the cycle before,
- a queue never overflows and keeps its entries contiguous (``a_no_overflow``, ``a_contiguous``), and its count equals the look-ahead that it gave in the cycle before (``a_count_next``),
- every flip write goes to the tile read in the cycle before, no macro takes two accesses in a cycle, and no slot has two owners in a data-plane access (``a_flip_on_read_tile``, ``a_one_access``, ``a_one_owner``).

``make formal-window`` proves the lost-update freedom of a delta queue with SymbiYosys by k-induction of depth 12 (``smtbmc`` with Yices), which makes the proof unbounded: with four target codes and the room condition that the commit stage guarantees, the store plus the entries pending in the queue and its input stage always equals the XOR of every delta pushed, each target has at most one entry, the queue never overflows, and the count equals the look-ahead of the cycle before. Values are restricted to one bit, which stands for all 33 because the queue never looks at them. The same harness runs in the simulator with random deltas (``test-window-dqprops``).

A second proof covers the commit stages. The harness holds ``bfec_sc_win_commit``, ``bfec_sc_win_track`` and ``bfec_sc_win_dq`` at a small size (two banks, two decoders of one code each, set by module parameters whose defaults are the full size) and a model of the syndrome store for one code chosen freely at the start (``anyconst``), which stands for every code. Issues and decoder results are free inputs, limited to what the schedule can produce: one code per decoder and cycle, the two lanes on different sets. The delay from issue to the first commit stage is cut to a few cycles, which the tracker does not depend on. A code is not issued again in the four cycles after an issue of it, so the earliest reissue comes two cycles after the previous decision, when that decision's own delta is in the queue's input stage and the read's query finds it. The schedule waits far longer. It proves:

- no accepted commit overflows a queue,
- the chosen code's stored syndrome plus its queued entry and its queue input in flight always equals the XOR of every delta accepted for it, so nothing is lost or applied twice,
- a committing decode of the chosen code read a syndrome that held every delta accepted before its decision, which is the stale rule itself,
- a code with a delta still queued, in the queue's input stage or decided in the cycle before, never commits.

Reset is a free input after the first cycle, so the proof also covers a reset of one cycle in the middle of traffic. The six slots are fixed to 0 to 5, which loses nothing because slots are only compared.

``make formal-window`` runs this proof bounded at 8 cycles from reset (``smtbmc`` with yices). The whole target took 9 min 41 s on the shared machine, of which the commit-stage proof took 25 s and the queue proof the rest. Property-directed reachability (the ``prove`` task of ``commit.sby``, kept for longer runs) did not close in 33 minutes on a loaded machine. Eight cycles take the decision of the first issues through the input stage and the merge to the store. They do not reach a read that meets a delta in the input stage, which needs 10, nor a code issued again two cycles after its decision, which needs 11, nor a decision against a queue already full. A run to 11 cycles (the ``bmc`` task with its depth set to 11) passed in 37 min 35 s on the shared machine, where the harness before the queues' count look-ahead took 21 min 23 s. That is too long for CI, so the depth stays at 8, and ``test-window-staged`` and ``test-window-stale-edges`` cover those cases in simulation.

Each property is written once as an immediate assertion for the proof and once as concurrent SVA in ``dv/formal/window/commit_sva.sv`` (``a_sva_no_overflow``, ``a_sva_no_lost_update``, ``a_sva_commit_reads_current``, ``a_sva_commit_not_queued``). It is bound into the window and runs in every window bench case, with a reference that keeps, per code, the XOR of accepted deltas not yet written and the cycle of its last write. Two mutants applied to a copy were caught: dropping one input's XOR into a queued entry (``test-window-burst``) and leaving the input stage out of the read query (``test-window-staged``, which the other window cases and the bounded proof miss).

Verification
~~~~~~~~~~~~

The bench ``dv/units/window/tb_window.sv`` builds blocks with the reference model's ``bfec_sc_encode`` over random information, injects errors, and drives the handoff contract with full-rate timing (optionally with gaps between row pairs). Row and column syndromes come from ``bfec_sc_syndrome``. Every drained block is compared with the expected block, the drained row-code syndromes are recomputed from the drained data of this and the previous block, and no reliable bit may differ from its received value.

The cases that reset the window for one cycle in mid-pass and those of the review of the queue input stage compare every drain and the event totals with the model's window. They are listed in the test plan (Top-level verification, section "Window cases").

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``clean``
     - noise-free blocks: no flip at all
   * - ``correct``
     - 300 random errors per block, at most three per code: all corrected
   * - ``fullrate``
     - twelve blocks back to back: no idle cycle between drained blocks
   * - ``stall``
     - a 4 x 4 square stays uncorrected and nothing else is flipped
   * - ``veto``
     - 40 reliable errors are never corrected and are counted as vetoes
   * - ``burst``
     - one wrong row: 512 corrections whose crossing deltas all hit one code, none refused
   * - ``shared``
     - ``(4, 511)`` and ``(3, 0)`` in the same decision cycle, and an in-flight pair, each flipping their shared bit once
   * - ``tiles``
     - tile ``(0, 31)`` of ``B(3)`` written by stripe 31 of set 4 and stripe 0 of set 3
   * - ``storm``
     - tracker forced stale for ``τ = 120 .. 160``: six stripes replayed, 97 codes unreplayed, pass of 250 cycles
   * - ``streams``
     - two streams with absent passes between them and a start flag: every block drained once, in order
   * - ``relock``
     - three streams with no end between them, the second starting in the last done cycle of the first and the third two cycles after the second's last done: every block drained once, in order, with ``chk_skip`` on each stream's first block
   * - ``relock-sliding``
     - an end and one absent pass, a one-block stream starting during that pass, and a third stream in its done cycle with no end between them: every block drained once, in order
   * - ``gaps``
     - the same stream with and without 30 % input gaps: identical events and drains
   * - ``pressure``
     - row codes of set 4 whose crossing deltas all go to bank 7 of set 5, decided in consecutive cycles: the queue reaches four entries, every decode of passes 4 and 5 commits or is refused as worked out by hand from the room rule, and the refused bits are corrected in pass 5
   * - ``queuefull``
     - queue 7 holds four entries with nothing in flight when row code ``(4, 167)`` brings its own delta and three crossing targets to bank 7: room 3, refused in pass 4 and committed in pass 5, as worked out by hand
   * - ``staged``
     - ``(3, 25)`` read at τ = 107 of pass 4 while the crossing delta of ``(4, 420)``, decided at 105, waits in the queue's input stage: it is stale and the shared bit is flipped once

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - decoder latency L (read to decision)
     - 21 cycles
   * - pass without replays
     - 231 cycles
   * - pass with six replay stripes (storm case)
     - 250 cycles
   * - flops, window with its ten decoders
     - about 176,000, of which 125,680 in the syndrome store

Each module was synthesized alone at the slow corner with RVT cells, a 2,083 ps clock and 400 ps of input and output delay, and each meets the clock on the layout estimate. A run of the whole window was stopped after 30 minutes in word-level optimization, so the figures below are per module and no path across modules has been timed.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flops
     - Slack (ps)
   * - ``bfec_sc_win_syn``
     - 667,116
     - 125,680
     - 4
   * - ``bfec_sc_win_mem`` (224 macros)
     - 511,950
     - 15
     - 36
   * - ``bfec_sc_win_commit``
     - 340,879
     - 13,877
     - 48
   * - ``bfec_sc_win_track``
     - 148,547
     - 2,048
     - 8
   * - ``bfec_sc_win_rec``
     - 146,295
     - 9,324
     - 13
   * - ``bfec_sc_win_dq``
     - 128,347
     - 5,248
     - 1
   * - ``bfec_sc_win_drain``
     - 76,629
     - 9,336
     - 58
   * - ``bfec_sc_win_sched``
     - 6,141
     - 641
     - 21
   * - ``bfec_bch_dec`` (each of ten)
     - 17,524
     - 576
     - 1

The top level adds the 12-stage syndrome delay beside the decoders (3,960 flops) and the index and launch state.

Timing of the commit stages and queues
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth-bfec_sc_win_commit`` and ``make synth-bfec_sc_win_dq`` synthesize the two parts alone at the slow corner with the 2,083 ps clock. Each reads a constraints file of its own after ``syn/bfec.sdc`` (``syn/bfec_sc_win_commit.sdc``, ``syn/bfec_sc_win_dq.sdc``), which gives the ports that meet a register or a short path of a neighbouring part inside the window the time they have there: 300 ps for the queue count, the query and the commit outputs, 100 ps for the slot table and the queue inputs. Every other port keeps the unit budget of 40% of the period. The first attempt was measured with the same budgets from a file outside the repository, and ``make synth-bfec_sc_win_dq`` on commit ``202d781`` with these files gives the same figures.

Two slacks are given for each path:

- the estimate is synthesis's own estimate of the layout, with wires, the clock tree and the buffers of large fan-outs,
- the ideal clock is the slack with ideal clocks and wire loads by fan-out, before any buffering, so it charges every large fan-out in full.

Neither is a sign-off. The sign-off timing is the router's at both corners (``make pnr-<module>``), which has not been run on these parts. Synthesis aims at the full period and spends spare time on area, so an estimate of a few tens of picoseconds does not show how far the logic is from failing. To see that, both attempts were also synthesized with 150 ps of setup uncertainty instead of 50 ps, which makes synthesis keep 100 ps more. That constraint stayed outside the repository, so these runs have no make target of their own. The last column gives what those runs kept beyond the 100 ps.

The group stage and the queue merge run from register to register inside their part. The decision path starts at registers of the commit stages (the input count of decision ``c - 1``, the fill ahead, the marks and the stage registers) and at the queue count, a port that the queues drive from their entry valid bits through a small encoder. The decision path of the first attempt ran from the queue count. For a path through a port the figure that counts is the one of the window linked from its parts, which has not been run on this design. The query runs from the issue register of the schedule through the queues to the tracker, so it crosses two ports.

.. list-table::
   :header-rows: 1

   * - Path
     - Attempt
     - Levels
     - Slack, estimate (ps)
     - Slack, ideal clock (ps)
     - Estimate beyond 100 ps kept (ps)
   * - decision, to the input count of the decision and the flip event
     - first (``202d781``)
     - 34
     - 65
     - -137
     - 45 (input count 57)
   * -
     - second (``9963ebc``)
     - 33
     - 43
     - -168 (flip event -218)
     - 40 (input count 70)
   * - group stage ``c - 1``, stage registers to stage registers
     - first
     - 36
     - 45
     - -167
     - 55
   * -
     - second
     - 24
     - 44
     - 125
     - above 280
   * - queue merge, input stage to queue registers
     - first
     - 19
     - 36
     - -76
     - 10
   * -
     - second (``81b560f``)
     - 19
     - 71
     - 28
     - 88
   * - queued-delta query, issue register to tracker
     - first
     - 16
     - 34
     - not listed
     - 12
   * -
     - second
     - 17
     - 119
     - not listed
     - 3

"Not listed" means that the path is not among the 200 latest endpoints that the ideal-clock report gives. The queues have not changed since ``81b560f``. At ``4beddbc``, which builds the one-hot target banks from the first-stage targets and holds the event registers at zero in the cycle after a reset, ``make synth-bfec_sc_win_commit`` gives 263,762 cells and 14,777 flops. The decision path keeps 15 ps by the estimate to ``o_commit`` and 26 ps to the flip event, and the worst ideal-clock slack is -199 ps. Neither change adds a gate to the decision path.

.. list-table::
   :header-rows: 1

   * - Part
     - Attempt
     - Cells
     - Flops
     - Worst by the estimate (ps)
     - Spare of a build for speed (ps)
   * - ``bfec_sc_win_commit``
     - first (``202d781``)
     - 345,544
     - 15,068
     - 45
     - 611
   * -
     - second (``9963ebc``)
     - 264,308
     - 14,776
     - 43
     - 782
   * - ``bfec_sc_win_dq``
     - first
     - 102,651
     - 11,808
     - 34
     - 798
   * -
     - second (``81b560f``)
     - 100,866
     - 12,128
     - 71
     - 796

The spare of a build for speed is synthesis's own guess, without loads, of the time that a build for speed alone would leave.

The second attempt shortened the group stage from 36 to 24 levels and moved it to 125 ps on the ideal clock, added 35 ps to the merge on the estimate and 104 ps on the ideal clock, and cut the commit stages by 24% in cells. It did not bring any of the three paths to 100 ps by the estimate, and on the ideal clock the decision path from the queue count lost 31 ps, 82 ps at the flip event.

Asked to keep 100 ps, both parts meet the clock in both attempts, at almost the same cell counts (263,915 and 100,874 for the second, 346,633 and 102,561 for the first). The figures under 100 ps of the plain runs therefore come from area that synthesis recovers, not from logic that cannot be made faster, and with 100 ps kept the second attempt leaves more than the first on the group stage (above 280 against 55 ps) and the merge (88 against 10 ps), about the same on the decision path, and less on the query (3 against 12 ps). A margin for synthesis in the common constraints would keep 100 ps on every unit. It was not added here, because those constraints are shared by all units.

Under the unit budget alone, 40% of the period on every port (``syn/bfec.sdc`` without the part's file, a run on the same make targets with ``module_sdc_<module>`` left empty), both parts have paths from an input straight to an output, which get 20% of the period and miss it by far. Synthesis then relaxes the whole clock, so the other figures of these runs compare the two attempts only with each other:

.. list-table::
   :header-rows: 1

   * - Path, unit budget only
     - First (``202d781``)
     - Second (``9963ebc``, queues ``81b560f``)
   * - worst, input to output of the commit stages
     - -548 (queue count to the commit outputs)
     - -388 (slot table to the retiring stale bits)
   * - group stage, register to register
     - -194 (35 levels)
     - 95 (22 levels)
   * - decision, to the input count
     - -181 (from the queue count)
     - -58 (from the slot table)
   * - worst, input to output of the queues (query)
     - -334
     - -276
   * - queue merge, register to register
     - -138 (22 levels)
     - 57 (19 levels)

All figures are by the estimate, in ps. The register-to-register part of the second attempt's decision path is not listed apart from the paths through the slot table.
The serial merge had 50 levels and -645 ps on the ideal clock. The issue register removes the schedule's issue logic from the drain's syndrome read, which had 1 ps by the estimate. That path crosses modules and has not been timed since.

Timing of the data-plane access
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Up to ``325ef47`` the stripe event picked the record of a stripe out of the ring, the window top turned it into flip masks, and the block memory compared the lane slots and tested each mask against zero before it selected the write data. The window top, synthesized with its parts as black boxes, missed the clock by 188 ps on this crossing, and the full design linked from its unit netlists missed by 1,315 ps with an ideal clock (implementation notes, section "Full design"). Since ``64006b1`` the memory schedule described above takes the record from registers, and the window top has no logic on the crossing. The pass launch then showed as the latest path between parts (8 ps), and ``7d6b20d`` picks the launch context by the pending done alone.

.. list-table::
   :header-rows: 1

   * - Build
     - Commit
     - Cells
     - Flops
     - Estimate (ps)
     - Latest path
   * - window top (``make synth-bfec_sc_window``)
     - ``325ef47``
     - 67,616
     - 4,027
     - -188
     - ``u_rec/o_rmw_lanes`` to ``u_mem/i_col_read``
   * -
     - ``64006b1``
     - 8,542
     - 4,027
     - 8
     - ``u_sched/o_busy`` to ``u_sched/i_set_valid``
   * -
     - ``7d6b20d``
     - 8,542
     - 4,027
     - 144
     - ``u_commit/o_ev_flips`` to ``o_ev_flips``, between parts ``u_rec/o_rel_lanes`` to ``u_mem/i_rel_lane`` (166)
   * - records part (``make synth-bfec_sc_win_rec``)
     - ``325ef47``, unit budget
     - 129,051
     - 9,324
     - -520
     - ``i_tau`` to ``o_feed``
   * -
     - ``7ae86cc``, ``syn/bfec_sc_win_rec.sdc``
     - 129,015
     - 10,438
     - -16
     - ``i_q_last`` to ``o_feed``
   * -
     - ``ffac77c``, ``syn/bfec_sc_win_rec.sdc`` of ``9139123``
     - 125,162
     - 11,381
     - 2
     - ``i_tau`` to ``feed_r``
   * - block memory (``make synth-bfec_sc_win_mem``)
     - ``325ef47``
     - 451,365
     - 15
     - 0
     - ``i_rmw_lane`` to the write data of a macro
   * -
     - ``64006b1``
     - 453,808
     - 15
     - 30
     - ``i_rmw_codes`` to the enable of a macro

Every figure is synthesis's estimate at the slow corner. Paths into or out of a part take the unit port budget unless the part has a constraints file of its own. The records part has one since ``7ae86cc``, because its path from ``i_tau`` to the commit stages missed by 520 ps under the unit budget and synthesis then relaxed the whole part. Inside the window ``i_tau`` comes from a register of the schedule. ``i_q_last`` does not, and it keeps the unit budget. Since ``ffac77c`` the feed leaves registers (see Feed to the commit stages), and the pass state, ``i_q_last`` included, arrives at 400 ps. By the estimate the latest path then ends at the feed registers, the reliability lookup into the ring and its copy follows with 38 ps, and the feed and access outputs leave about 470 ps after the edge.

In the records part at ``7ae86cc`` the latest register-to-register path is the reliability lookup into the ring (90 ps), and the commit bits into the ring keep 51 ps with the 300 ps that the commit stages leave them. The registers of the access record are not among the 200 latest endpoints on the ideal clock. In the block memory the latest path is the 48-term OR behind each macro enable, which synthesis builds as a chain for area while the unit budget leaves it time. Synthesized at ``64006b1`` with 150 ps of setup uncertainty instead of 50 ps, from a constraint kept outside the repository and so without a make target of its own, the block memory still meets the clock with 42 ps beyond the 100 ps kept, at 453,581 cells. Against ``325ef47`` the records part has 1,114 more flops and 36 fewer cells, the block memory 2,443 more cells and the window top 59,074 fewer. The flip masks of the window top turned every position by ``s`` at a variable index, and the records part now adds ``s`` to each position once, when it loads the record.
