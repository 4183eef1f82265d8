Soft-to-hard handoff
--------------------

``bfec_handoff`` sits between the inner decoder and the staircase window. Every valid word from the decoder carries four inner codewords, which are block rows ``2t`` and ``2t+1`` of the frame. The handoff turns their posteriors into hard bits and reliability bits, applies the burst rule, counts inner corrections, reads the stream-start field of the header, computes the row syndromes and the column syndromes of the block, and writes the block into the window's skewed memory one tile row at a time. Nothing in it waits for the window, and the window takes every transfer in the cycle it is presented.

The rules it implements are those of the interface specification, sections "Inner code and line order", "Staircase code" and "Soft-to-hard handoff". This note covers how it is built and the timing that the window can rely on.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_handoff.sv``
     - held word, burst flags at release, release stage, block markers, end of stream, configuration copy
   * - ``bfec_handoff_burst.sv``
     - saturated runs of the decoder's input word, joins and the burst queue
   * - ``bfec_handoff_rsyn.sv``
     - row syndromes, a constant XOR network in two stages
   * - ``bfec_handoff_csyn.sv``
     - the two column accumulators and their transfer
   * - ``bfec_handoff_tile.sv``
     - skew rotation, tile-row staging and the tile output register
   * - ``bfec_handoff_corr.sv``
     - inner correction count, a three-stage popcount

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_cfg``
     - in
     - ``rx_cfg_t``
     - ``rel_thresh`` and ``n_burst`` are used, the other fields are not
   * - ``i_llr_valid``, ``i_llr``
     - in
     - 1, 1152 x ``llr_t``
     - the frame-aligned word as it enters the inner decoder, for the burst rule
   * - ``i_valid``, ``i_tag``, ``i_cw``
     - in
     - 1, ``word_tag_t``, 4 x ``ldpc_cw_t``
     - one decoded word, codeword ``w`` is row ``2t + w/2``, columns ``256(w%2)`` up
   * - ``i_eos``
     - in
     - 1
     - end of stream, never together with ``i_valid``
   * - ``o_blk_start``, ``o_blk_info``
     - out
     - ``BLK_START_COPIES``, ``blk_info_t``
     - a block begins, with its ``sos`` and stream-start flag
   * - ``o_blk_done``
     - out
     - ``BLK_DONE_COPIES``
     - the block's last tile write and last row syndromes are presented
   * - ``o_eos``
     - out
     - 1
     - the last block of the stream is delivered, column transfer included
   * - ``o_tile_valid``, ``o_tile``
     - out
     - 1, ``tile_wr_t``
     - one plane of one tile row, already in bank order
   * - ``o_rsyn_valid``, ``o_rsyn``
     - out
     - 2, 2 x ``row_syn_t``
     - syndromes of rows ``2t`` (lane 0) and ``2t+1`` (lane 1), positions 512..1023
   * - ``o_csyn_valid``, ``o_csyn``
     - out
     - 1, ``col_syn_t``
     - 32 column syndromes, codes ``32g`` to ``32g+31``, positions 0..511
   * - ``o_ev_inner_corr``
     - out
     - 11
     - inner corrections of one word, four cycles after the word arrives, zero in cycles without a count

Operation
~~~~~~~~~

A word is not processed when it arrives. It waits in the held-word register until the next word of the stream arrives or ``i_eos`` is seen, because the reliability of its last codeword depends on the next word's first codeword. That event is the release of the held word, and every output of the word follows it at a fixed distance.

On arrival we keep only what the rest of the pipeline needs: the hard bit (sign of the posterior), the result of the magnitude test ``|P| >= rel_thresh``, the four count flags ``unsat >= 20`` and the word's entry from the burst queue (below). That is 2,059 bits instead of the 9,240 bits of the word as delivered. The magnitude test avoids a negation: for a negative ``P``, ``|P| >= T`` holds exactly when ``~P[6:0] >= T - 1``, and ``T = 0`` is handled on its own.

At release the burst flag of each held codeword combines its mark from the queue entry, the joins across the word boundary, and the count flags of itself and its line neighbours (below). A reliability bit is the magnitude test with the burst flag of its codeword cleared.

The released word is registered in the release stage together with its four burst flags, and the reliability bits are masked behind that register. Its row pair then goes three ways in the next cycle:

- into the row-syndrome network,
- into the active column accumulator,
- through the skew rotation into the tile path.

The release stage keeps every input port away from the syndrome and tile logic. Without it ``i_valid`` reached the update enables of the 33,792 accumulator flops after the 40% input delay, and the unsatisfied count of the arriving word reached the reliability bits of the skew register.

Timing
^^^^^^

Let ``N`` be the cycle in which a release is seen on the inputs, ``E`` the cycle of ``i_eos`` and ``A`` the cycle in which a word arrives. At full rate a word is released one cycle after it arrives. Every output is a register.

.. list-table::
   :header-rows: 1

   * - Output
     - For
     - Cycle
   * - ``o_blk_start``, ``o_blk_info``
     - row pair 0
     - ``N+2``
   * - ``o_tile_valid``, data plane of tile row ``R``
     - row pair ``8R+7``
     - ``N+2``
   * - ``o_tile_valid``, reliability plane of tile row ``R``
     - row pair ``8R+7``
     - ``N+3``
   * - ``o_rsyn_valid``, ``o_rsyn``
     - every row pair
     - ``N+3``
   * - ``o_blk_done``
     - row pair 255
     - ``N+3``
   * - ``o_csyn_valid``, groups 0 to 15
     - row pair 255
     - ``N+3`` to ``N+18``
   * - ``o_eos``
     - ``i_eos``
     - ``E+19``, unless dropped (below)
   * - ``o_ev_inner_corr``
     - every word
     - ``A+4``

Each bit of ``o_blk_start`` and ``o_blk_done`` is a separate flop with the same value, one for each load group of the window (see the window's reset and block strobes). The copies carry ``keep`` so that synthesis does not merge them.

The window can rely on the following order.

- ``o_blk_start`` comes at least one cycle before the block's first row syndromes and at least seven cycles before its first tile write.
- ``o_blk_done`` is asserted in the same cycle as the block's last row-syndrome pair and its last reliability-plane write. At full rate the next block's ``o_blk_start`` falls in that same cycle. A done always belongs to the older block, so a window that applies the start after the done sees the right order.
- The column transfer begins in the cycle of ``o_blk_done`` and runs for 16 consecutive cycles. At full rate it overlaps the next block's start, its first 15 row-syndrome pairs and both planes of its tile row 0. The next block uses the other accumulator.
- ``o_eos`` comes one cycle after the last column group. An ``o_blk_start`` in any cycle from ``E+1`` to ``E+19`` drops it, so the window never sees a stream's end after the next stream's start. The framer can release a new stream's first word one cycle after ``i_eos`` (``n_lock`` of 0 or 1). The old stream's blocks then leave the window as the new stream's blocks push them.

Burst rule
^^^^^^^^^^

The rule reads the channel LLRs and not the decoder's result. A saturated wrong-sign burst that converges to another codeword cannot be told from a corrected AWGN codeword by anything the decoder reports. In the reference model such codewords have the same unsatisfied count, flip the same number of hard decisions (about half the count) and end with posteriors no stronger, so no test on the count, the flips or the posterior magnitudes marks them without also marking most AWGN codewords that fail 8 or more checks. What does set a burst apart is a run of saturated LLRs. An LLR is saturated when its magnitude is at least 15, which is the values -16, -15 and 15. At the input scale that the interface requires (a noise-free bit at +-12) about 30% of AWGN LLRs saturate near the operating point, almost all with the right sign, and a run of 10 of them is rare.

With ``R = n_burst``, a codeword is part of a burst when

- it holds a run of at least ``R`` consecutive saturated LLRs in line order,
- it and a line neighbour in the same stream (across word and frame boundaries) both have a saturated run at the shared boundary, and the two runs together are at least ``R`` long, in which case both codewords are marked, or
- its own channel hard decisions or those of a line neighbour in the same stream fail at least 20 of the 32 checks (``unsat``).

At the start and the end of a stream the missing neighbour counts as a saturated run of 15, so the first codeword of a stream is marked when it starts with a saturated LLR and the last when it ends with one. A burst that crosses the stream edge is then marked on the side that is released. The cost is about 0.3 codewords at each end of a stream under AWGN.

``R = 0`` marks every codeword and ``R`` of 16 or more turns the run tests off, so the boundary runs are counted up to 15. The default is 10. The count test has a fixed level of 20, which AWGN at the operating point never reaches, and it catches a stretch of inverted LLRs that are not saturated, such as a polarity slip and slip-back inside a frame.

Every codeword touched by a run of ``R`` or more saturated LLRs is marked. A codeword that holds ``R`` of them meets the first test. Where the run crosses a boundary, the runs on both sides of it add up to the part of the burst next to that boundary, or to 15 when a side is fully covered, so the second test holds for both codewords. Saturated AWGN LLRs next to a burst only lengthen these runs. A wrong-sign burst whose LLRs are not saturated is detected only through the count test.

The run marks are formed from the word that enters the inner decoder (``i_llr_valid``, ``i_llr``), in two register stages.

- Stage 1 registers, for each codeword and each length ``k`` from 1 to 15, whether it holds a run of ``k`` saturated LLRs, and whether it starts and ends with one. Each run of ``k`` is an AND of a run of the largest power of two below ``k`` and of the rest, four levels deep.
- Stage 2 picks the run flag of length ``R``, turns the start and end codes into lengths, joins the runs at the three boundaries inside the word, and joins the start of codeword 0 with the end run of the previous word's codeword 3, kept in a register that the reset clears. It pushes one entry of seven bits into the burst queue: the marks of the four codewords, the ``join`` bit of the boundary with the previous word, and whether codeword 0 starts and codeword 3 ends with a saturated LLR.

The burst queue holds 32 entries, and every word from the decoder pops the oldest. The decoder keeps the order of its words and drops them only under the reset that also empties the queue, so the head entry always belongs to the arriving word, whatever the decoder's latency. At the inner decoder's latency of 25 cycles the queue holds at most 24 entries, and it allows a latency of up to 33. An assertion checks that a word never arrives on an empty queue and that the queue never overflows.

At release, codeword 0 takes the held ``join`` bit, or its start flag when the word opens a stream. Codeword 3 takes the ``join`` bit of the arriving word, or its own end flag when the release comes from ``i_eos``. The count test uses the same neighbour structure, with ``unsat >= 20`` formed on arrival.

``n_burst`` is taken at stage 2, so a change applies to words that enter the decoder from the next cycle on.

Row syndromes
^^^^^^^^^^^^^

The syndrome of row ``r`` is the XOR of ``sc_h(512 + c)`` over the columns ``c`` whose hard bit is 1. The 512 constants are built at elaboration, one ``localparam`` per column, because a single function that builds all of them runs past the step limit of some elaborators. The network has two stages: eight partial syndromes over 64 columns each, then their XOR. Each output bit is an XOR of about 32 inputs in the first stage and 8 in the second.

Column syndromes
^^^^^^^^^^^^^^^^

Two accumulators of 512 x 33 bits alternate by block. The one in use XORs ``sc_h(r)`` into column ``c`` for every row ``r`` whose bit ``B[r][c]`` is 1, two rows a cycle. The two values ``sc_h(2t)`` and ``sc_h(2t+1)`` are not read from a table. They are stepped from row pair to row pair by constant multipliers, because moving down two rows divides ``S1``, ``S3`` and ``S5`` by ``alpha^2``, ``alpha^6`` and ``alpha^10``. Row pair 0 loads the constants ``sc_h(0)`` and ``sc_h(1)``, so the stepped registers need no reset.

Row pair 0 also overwrites the accumulator instead of adding to it. The accumulator is therefore never cleared explicitly and needs no reset, which keeps reset off 33,792 flops and makes any start state harmless.

After row pair 255 the accumulator is sent 32 codes a cycle. It shifts down by 32 columns each cycle and ``o_csyn`` is always loaded from columns 0 to 31, so the read side is a fixed two-way choice between the accumulators and not a 16-way multiplexer across the whole array.

Tile staging
^^^^^^^^^^^^

Tile ``(R, C)`` lives in bank ``(R + C) mod 32``, and bit ``16y + x`` of a tile is ``B[16R + y][16C + x]``. Rotating a row up by ``16R`` bits puts the 16 bits of tile column ``C`` in the segment of its bank. We rotate each released row from the release stage (2,048 bits a cycle over both planes, five levels of 2:1 multiplexers) rather than each tile row on its way out (8,192 bits).

The staging buffer holds 14 rows of the data plane and all 16 rows of the reliability plane. When the release stage holds row pair 7 of a tile row, the output register is loaded with the data plane, rows 14 and 15 taken straight from the rotation. In the next cycle it is loaded with the reliability plane from staging, after rows 14 and 15 have been written. At full rate the next tile row's first pair is written into rows 0 and 1 of staging at that same edge, so the reliability plane leaves with the old rows. No row is lost at 100% input valid.

``o_tile`` is a register of 8,192 bits. With the 2:1 plane choice placed behind the staging flops, its select drove 8,192 loads after the clock edge and the output path met the 40% output delay by 1 ps. The register costs 8,192 flops and one cycle, which every other output also takes through the release stage.

Correction count and stream-start flag
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The correction count does not depend on the burst rule, so it is taken at arrival: popcounts of 16 bits, sums of 8, and a final sum of 8 over the 1,024 information bits of the word.

The stream-start flag is ``start_flag_set`` applied to the hard bits of row 0, columns 152 to 167, when row pair 0 is released.

Configuration and reset
^^^^^^^^^^^^^^^^^^^^^^^

``rel_thresh`` and ``n_burst`` are copied into registers every cycle, reset included, so a word in the first cycle after reset sees them. A change of ``rel_thresh`` applies to words that arrive from the next cycle on, and one of ``n_burst`` to words that enter the decoder from the next cycle on. Both are best made between streams.

The synchronous reset clears the held flag, every valid bit of the pipeline, the burst queue's pointers, the previous end run, the accumulator select, the transfer state and the end-of-stream delay line. Words presented while reset is asserted are ignored, and the outputs are idle from the cycle after reset is sampled. Datapath registers are not reset: each is qualified by a valid bit or overwritten at row pair 0.

Input rules
^^^^^^^^^^^

The following hold for the framer and the inner decoder, and each is a concurrent assertion in ``bfec_handoff``.

- Words of a stream arrive in order, and ``sof`` is set exactly on word 0.
- A stream opens with a stream-start frame (``sof`` and ``sos``) and closes with ``i_eos`` after word 255, so a stream-start word never finds a word held.
- ``i_eos`` never comes with ``i_valid``.

Because a stream always closes with ``i_eos``, the right neighbour of a held word is never from another stream and needs no mask.

Resources and timing
~~~~~~~~~~~~~~~~~~~~

Synthesis of the handoff alone at the slow corner (RVT cells, ``make synth-bfec_handoff``) gives 64,096 flops and 376,624 cells, with the 2,083 ps clock met by 103 ps on the layout estimate and by 344 ps with an ideal clock. The worst path runs from ``i_valid``, after the 40% input delay, through its tree of about 2,100 loads (mostly the held word's load enables) to the burst queue's read pointer. A held word in two alternating slots, written every cycle, would take ``i_valid`` off those enables at a cost of 2,048 flops. The tile writes leave a register, and the path from it to ``o_tile`` has over a nanosecond to spare.

.. list-table::
   :header-rows: 1

   * - Part
     - Flops
   * - column accumulators
     - 33,792
   * - tile staging (14 + 16 rows)
     - 15,360
   * - tile output register
     - 8,198
   * - held word
     - 2,070
   * - release stage
     - 2,063
   * - column transfer output
     - 1,061
   * - row-syndrome partials and outputs
     - 623
   * - burst stages and queue
     - 421
   * - correction popcount
     - 397
   * - row-position registers, control, configuration
     - about 130

Verification
~~~~~~~~~~~~

The bench ``dv/units/handoff/tb_handoff.sv`` drives the decoder's input word and, a set latency later, the decoded word, as a stand-in for the inner decoder that drops the words in flight at a reset. Words are random: posteriors weighted towards the threshold, unsatisfied counts weighted towards 20, channel signs that differ from the hard bit one time in ten, and saturation patterns that are scattered, absent, runs near ``n_burst`` inside a codeword or at one of its ends, or long runs, with random data while the valids are low. The bench computes every expected value from the interface specification on its own, the burst rule included. Row and column syndromes come from the reference model's ``bfec_sc_syndrome`` over the corresponding code positions. The monitor checks every output in the exact cycle of the timing table, every tile bit of both planes, the block order rules above, and that nothing arrives that was not expected.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
     - Checks
   * - ``test-handoff-full``
     - 100% input valid, decoder latency 19, a stream of 3 frames then one of 2 with other thresholds
     - 172,439
   * - ``test-handoff-gaps``
     - 30% and 10% idle cycles with runs of 20, decoder latency 2 (the least the queue allows), random thresholds and burst lengths
     - 138,967
   * - ``test-handoff-burst``
     - decoder latency 33 (the most the queue allows), saturated runs that meet at word, frame and stream edges with sums of ``n_burst`` - 1, ``n_burst`` and ``n_burst`` + 1, a long end run against a single start bit, counts of 20 and 32 at word edges, short runs at both stream edges, a stream that ends without a run followed by one that starts with a short run, ``n_burst`` 1, 10, 12 and 15, and the extremes ``rel_thresh`` 0, 1, 127 and ``n_burst`` 0, 16, 33
     - 379,955
   * - ``test-handoff-start``
     - start fields with 0 to 4 mismatches, a zero field with a 16-bit inverted run and with a shorter run
     - 275,836
   * - ``test-handoff-reset``
     - random start state, a reset in mid-frame with words in flight in the decoder, and a new stream whose input word comes in the first cycle after reset
     - 113,047
   * - ``test-handoff-relock``
     - decoder latency 25, streams of one frame that start 1 to 20 cycles after ``i_eos``, at full rate, with word 1 of the new stream at ``E+17`` and at ``E+18``, with random idle cycles after word 0, and with a one-cycle reset 2, 10, 19 or 20 cycles after ``i_eos``. The driver counts the ends that the rule drops, and the monitor must agree
     - 2,724,557

The model's ``test-model-burst`` checks the rule itself: every burst of 10 to 600 saturated wrong-sign LLRs at every start position within a codeword, on a clean channel and on AWGN at pre-FEC BER 1e-2, marks every codeword it touches, and the share of codewords marked by AWGN alone is 0.10% at 5e-3 and 0.15% at 1e-2.

All six pass in the simulator, each in under half a minute on a loaded machine. Faults planted by hand in the burst rule (the join across the word boundary, the stream-start and stream-end edges, the start-run test of a join, the end-run position, the count level) were each caught by ``test-handoff-burst``, and faults in the new tile output register by ``test-handoff-full``. ``test-handoff-relock`` fails on the handoff without the clear of the end-of-stream line and on one that clears it from the registered strobe. Before the release stage was added, faults in the threshold test, the start-field position, both syndrome constants, the skew direction, the staging rows, the done timing, the accumulator overwrite and the end-of-stream delay were each caught by at least one case. The bench also builds and passes under Verilator, where ``make coverage-handoff`` finds every line and branch of the six handoff files hit, by Verilator's coarse points.

Not covered here: a gate-level run and a placed and routed timing check. The top-level cases ``los-relock``, ``noise-free`` and ``full-rate`` were run with this handoff and pass. The cases with bursts (``burst-rows``, ``circulant-bursts``, ``first-codeword-burst``, ``row-burst``, ``start-field-burst``), ``awgn-1e2``, ``slip``, ``outer-burst`` and ``apb-access`` were last run on the handoff before the end-of-stream clear, and ``circulant-burst`` fails as listed in the known failures.
