Design review
=============

The plan was reviewed against the requirements before any RTL was written, by reviewers who had no part in it and who worked concrete cases through it by reading. A second reading of the plan added the cases R1 to R5. Later changes of a unit's plan were reviewed the same way, from the requirements and the changed plan alone, and have their own tables below. Each row gives the failing case, its severity, the fix or the reason for none, and the test or run that covers it. Every test named here is in ``make test`` unless marked otherwise, and its status is in the README's known-issues list when it fails.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - At 100% input valid with tready low one cycle in eight, the port carries 224 beats per 256 cycles against 239 per frame. The backlog grows 15 beats a frame and the 512-beat buffer drops frame 19, then about one in 16.
     - serious
     - None is possible with a 1,024-bit output and no input ready. The target stands and is listed as missed. Drops are whole frames and are counted, never partial or silent.
     - ``test-top-bp-full`` (measures when drops start), ``test-top-bp-937`` and ``test-top-full-rate`` (no loss), ``test-out-backpressure`` and ``test-out-sustain``
   * - 2
     - An outer codeword with five or more residual errors decodes to a wrong pattern of at most four errors about 3% of the time, and the frame leaves unflagged and wrong.
     - serious
     - After outer correction every row code of the block must have a zero syndrome, from set b's final syndromes with the outer corrections of this and the previous block. Otherwise the frame is flagged. Skipped only for a block whose set was never decoded.
     - ``test-top-los-midframe``, ``test-top-outer-burst``, ``test-out-errors``, the model's silent-failure count in ``make perf``
   * - 3
     - A saturated wrong-sign burst that ends on a circulant boundary converges to another codeword with saturated posteriors, so its bits are marked reliable and the veto blocks their correction.
     - serious
     - A codeword is unreliable when it or a line neighbour takes part in a run of ``n_burst`` saturated LLRs (B1). Convergence is not used for reliability.
     - ``test-top-circulant-bursts``, ``test-handoff-burst``, ``test-model-burst``
   * - 4
     - A client that repeats a payload equal to the alignment word XOR a fixed-seed PRBS can make the hunt lock on it.
     - serious
     - The PRBS seed is taken from the multiframe counter, so the image moves every frame.
     - ``test-top-align-like``, ``test-top-tx-align-like`` (through the transmitter), ``test-framer-fake``
   * - 5
     - Re-issuing every stale code at the end of a pass costs too many cycles, and ordering the halves by age wastes a quarter of the iterations.
     - serious
     - Halves are ordered by set parity. Stale decodes wait for the next pass, except the retiring set's, which are replayed within the 250-cycle budget. Replays that do not fit are counted.
     - ``test-window-storm`` (pass length 250 cycles with six replay stripes), ``test-top-pass-budget``
   * - 6
     - Holding lock until five blocks drain takes about six frames after a loss, against the three-frame relock target.
     - serious
     - The window runs passes with an absent newest block while no block arrives, and a new stream's first block takes the next index with its set invalid, so the framer never waits.
     - ``test-top-los-relock``, ``test-window-streams``
   * - 7
     - An output buffer of one-beat words in one-port macros needs 1.87 accesses a cycle, and a frame ping-pong fixes that only with store and forward (about 1,840 cycles of latency).
     - serious
     - Two-beat words in eight 256 x 256 macros with a write gather and a read prefetch, cutting through.
     - ``test-top-full-rate`` (latency at most 1,800 cycles), ``test-top-bp-937``, ``test-out-fullrate``
   * - 8
     - When the transmitter restarts, the far end stays locked but the new stream's first set is decoded against the wrong block.
     - minor
     - The header carries a stream-start field, read by the handoff, and that block's set is invalid.
     - ``test-top-tx-restart``, ``test-tx-txen``
   * - 9
     - A single column accumulator cannot be emptied between row 511 and row 0 at full rate.
     - minor
     - Two alternating accumulators, transferred by XOR into a slot zeroed at release.
     - ``test-handoff-full``, ``test-window-fullrate``, ``test-top-full-rate``
   * - 10
     - The tile shared by the last stripe of the first half and the first stripe of the second half is rewritten 3.2 cycles apart, and a read-to-write span above two cycles loses a flip.
     - minor
     - The tile's read-modify-write completes before a later stripe reads it, or the pending tile is forwarded.
     - ``test-window-tiles``, the window's SVA
   * - 11
     - Codes (j,511) and (j-1,0) commit in the same cycle and share bit B(j-1)[0][511], so both would flip it.
     - minor
     - Commits are ordered, first half then decoder index, and an earlier commit's delta in the same cycle makes the later decode stale.
     - ``test-window-shared``, ``test-top-crossing-decodes``
   * - 12
     - The handoff's row-syndrome writes share bank ports with crossing deltas, so refusals and the decoded result depend on input valid gaps.
     - minor
     - The handoff's path never delays a crossing delta.
     - ``test-top-gap-invariance``, ``test-window-gaps``
   * - 13
     - The plan omitted the proof of the framer's lock hysteresis.
     - minor
     - Added.
     - ``make formal-framer`` (unbounded) and the framer's SVA in every framer test
   * - R1
     - A stream's first block is protected only by its column codes and its consistency check is skipped, so a codeword with five or more residual errors can decode wrongly and leave unflagged.
     - serious
     - A stream's first frame is also flagged when any outer codeword needed more than two corrections.
     - ``test-out-first``
   * - R2
     - A burst over one row gives 512 column codes one error each, and all 512 crossing deltas go to one code and one syndrome bank, so most commits are refused.
     - serious
     - Deltas for the same target code are XORed together within a cycle and with a queued entry, so they need one queue entry and one write.
     - ``test-window-burst``, ``test-top-row-burst``, ``test-top-burst-rows``
   * - R3
     - A wrong-sign burst over the alignment word in LOCK passes the inverted test and toggles polarity for a whole frame.
     - serious
     - An inverted word is a slip only when codewords 1 to 3 of the frame's first word also fail more than half of their checks.
     - ``test-framer-burst``, ``test-framer-slip``, ``test-top-first-codeword-burst``
   * - R4
     - A saturated burst over one information circulant is a codeword, so no check fails, its bits are marked reliable and their correction is vetoed.
     - serious
     - Line order walks across the eight circulants and sends the parity in mid-codeword. Every run of 10 or more inverted LLRs inside a codeword fails at least 8 checks, and a saturated one is marked by the run test (B1). A pattern that inverts exactly one circulant's 32 scattered bits is still an inner codeword, and its frame is flagged rather than recovered (a known issue).
     - ``test-ldpc-pkg`` (every run of 10 or more), ``test-top-circulant-burst``
   * - R5
     - A 16-bit burst over the stream-start flag fakes a stream start and disables a whole set.
     - serious
     - A start is sent as 0101 and accepted with at most three mismatches, which no contiguous inversion of a zero field produces.
     - ``test-handoff-start``, ``test-top-start-field-burst``

Four-stage check-node pipeline
------------------------------

The change that split the inner decoder's minimum tree over two register stages was reviewed in the same way, from the requirements and the decoder note alone. No fault was found. The cases below were worked through and are kept with the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - L1
     - The message of layer stage ``k`` is written in register ``4k + 4`` and must sit beside the posteriors of register ``4k + 8`` when layer stage ``k + 2`` forms Q.
     - none
     - The four-stage message delay meets it. Its last stage is the input register of the layer stage that reads it.
     - ``test-ldpc-random``, ``test-ldpc-awgn`` (bit-exact posteriors after three iterations)
   * - L2
     - A valid gap between two words must not move a message, tag or hard decision against its codeword.
     - none
     - Every delay line loads on the same stage enables as the datapath.
     - the gap segments of ``test-ldpc-random``, ``test-ldpc-awgn``, ``test-ldpc-sat``, ``test-ldpc-zero`` and ``test-ldpc-reduced``, ``test-top-gap-invariance``
   * - L3
     - The split tree must keep the lowest slot as ``idx`` on a tie and treat the leaf ``min2`` of 31 as no value.
     - none
     - The levels and comparisons are the same in the same order. The register falls between the comparisons and the multiplexers of the third level, which the review saw as a cut after the third level.
     - ``test-ldpc-sat``, ``test-ldpc-random`` (small magnitudes, many ties)
   * - L4
     - Six more cycles must not push the receive path past 1,800 cycles from a frame's last input to its last output.
     - none
     - The decoder alone takes the path from 1,638 to 1,644 cycles. With the registered input, the handoff release stage and the framer's qualification stage it is 1,647 cycles (``make test-top-full-rate``).
     - ``test-top-full-rate``

Burst rule on saturated runs
----------------------------

The change of the handoff's burst rule was reviewed in the same way, from the requirements and the handoff note alone. The count test of B4 came after that review and was not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - B1
     - At pre-FEC BER 1e-2 the channel-count rule (``unsat >= 8`` in a codeword or a line neighbour) marks 38% of AWGN codewords, so the veto is lost at the operating point it exists for. A saturated burst that converges to another codeword has the same count, flips and posterior strength as a corrected AWGN codeword, so no test on the decoder's result can separate them.
     - serious
     - A codeword is marked for a run of ``n_burst`` (default 10) saturated LLRs in it, or across a boundary with a line neighbour. The marks come from the decoder's input word and wait in a queue for the decoded word.
     - ``test-model-burst`` (every burst of 10 to 600 saturated LLRs at every start, and the AWGN share), ``test-handoff-burst``, ``test-top-circulant-bursts``
   * - B2
     - The share of AWGN codewords marked depends on the input scale. At 1e-2, 0.15% are marked at 12 steps per unit amplitude, 7.7% at 14 steps and 46% at 16 steps, more than the old rule.
     - serious
     - The interface fixes the input scale (a noise-free bit at +-12), and the model reports the share at larger scales. A programmable saturation level was not added, because the scale is set by the equalizer of the same chip and a compare against a register on all 1,152 lanes costs far more than the fixed test.
     - ``test-model-burst``
   * - B3
     - A burst of 20 over the end of an unreleased frame and positions 0 to 8 of the frame that completes the lock leaves 9 saturated LLRs in the stream's first codeword. It has no left neighbour, so neither run test marks it, and a wrong header bit can stay reliable. The mirror case is the last codeword before a loss of lock.
     - minor
     - The missing neighbour at either end of a stream counts as a saturated run of 15, so an edge codeword that starts or ends with a saturated LLR is marked.
     - ``test-handoff-burst`` (stream edges), ``test-model-burst``
   * - B4
     - A polarity slip and slip-back inside a frame inverts whole codewords at +-12. They fail all 32 checks, but no LLR is saturated, so the run tests do not mark them.
     - minor
     - A codeword is also marked when it or a line neighbour fails at least 20 checks, which AWGN at the operating point never reaches.
     - ``test-model-rx`` (slip inside a frame), ``test-handoff-burst``

Qualified hunt of the framer
----------------------------

The change that qualifies every hunt hit on the zero bits of the header was reviewed from the requirements and the framer note alone.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - F1
     - Only the lowest hit of a pair was to be qualified. A payload pattern ahead of the true word in the same input word is refused and hides the true word, so a stream that starts just after an alignment word locks after three frames and one word, and a pattern repeated there in every frame prevents the lock.
     - serious
     - The first hit of every group of 32 offsets is qualified, and the hunt takes the lowest group whose hit qualifies. Two hits less than 32 offsets apart cannot both be within 24 of the alignment word.
     - ``test-framer-fake`` (pattern ahead of the true word in every frame, worst phase), ``test-framer-limits``
   * - F2
     - A wrong-sign burst over all of codeword 0 of the frame that the hunt meets inverts the zero bits with the alignment word, so the inverted candidate qualifies, PRESYNC misses it, and lock comes three frames after the burst.
     - minor
     - None. Refusing the candidate needs the parity test of codewords 1 to 3 at the hunt offset (a second aligner and four stages) or a PRESYNC rule that restarts on the other polarity. The case is listed in the framer's limits.
     - ``test-framer-burst`` (lock at the pair the rules give)
   * - F3
     - The interface specification did not state the qualification, so a model built from it takes a payload pattern that the design refuses and locks at another frame.
     - minor
     - The HUNT rule in the specification gives the zero bits, the limit of 22, the polarity, zero LLRs and the group rule.
     - ``test-top-align-like``, ``test-top-tx-align-like``, the framer unit tests

Commit stages of the window
---------------------------

The restructured commit decision and delta queues of the window were reviewed from the requirements and the window note alone.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - W1
     - The commit stages and delta queues were restructured. A code read while a crossing delta for it is queued but decided before the code was in flight (``(j-1, 25)`` read at τ = 107, its delta decided at 105 behind three entries of bank 25 and written at 109) was not shown to be stale by the plan or its proof.
     - serious
     - The plan states the tracker's three checks (queued at the read, marks, the decision's own compare). The proof and the bound SVA check the stale rule itself: a committing decode read every delta accepted before it.
     - ``test-window-staged`` (the case with the input stage), ``a_sva_commit_reads_current`` in every window bench case, ``make formal-window`` (``a_commit_reads_current``, bounded at 8 cycles, which does not reach this case)
   * - W2
     - A refused code of the retiring set ``j-3`` is never decoded again and is not replayed, although the plan said it would be decoded in the next pass.
     - minor
     - No design change. A refusal needs four entries in one bank's queue and inputs, which is rare at the operating point, it is counted in ``o_ev_refused``, and the outer code takes the residual errors. The plan now says so.
     - ``test-window-pressure`` (refusals counted, refused bits corrected in a later pass where one exists)
   * - W3
     - A one-cycle reset in mid-pass clears the queues and commit bits, but a decode in the first two commit stages could still commit garbage in the first cycles after reset.
     - minor
     - The valid and candidate bits of the first two commit stages and the marks are reset. The plan lists every piece of control state that reset clears.
     - ``make formal-window`` (reset is a free input), ``test-window-reset``
   * - W4
     - Synthesis of the commit stages and queues alone showed that the queue inputs (about 1,030 ps) and the parallel merge (about 1,350 ps) do not fit one cycle, so the reviewed plan could not close timing.
     - serious
     - A queue input stage after the decision. The room counts the inputs of the two decisions in flight and the heads that leave, and the tracker queries the input stage at the read. A first room form that ignored the heads refused 50 of the 512 decodes of a one-row burst. This change was made after the review and was reviewed on its own later (Queue input stage of the window).
     - ``test-window-burst`` (no refusal), ``test-window-pressure``, ``test-window-queuefull`` and ``test-model-window`` (hand-worked refusals), ``make formal-window``

Queue input stage of the window
-------------------------------

The register stage in front of the delta queues and the room count that came with it (W4) were reviewed from the requirements and the window note alone. This review was made after the RTL of the input stage had been written, so it reads the plan of a design that already existed, and every case below with a test was run against that design. All of those cases pass on it. No finding needed a change of the RTL, and the fixes are to the window note.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - I1
     - A mark must outlive the read's clear for a delta decided at ``r - 1`` and must be in the bit that the decision reads at ``c - 1`` for a delta decided at ``c - 2``. The note gives no landing cycle that does both. In pass 4, ``(3, 26)`` read at 107 against ``(4, 428)`` decided at 106, and ``(3, 5)`` decided at 124 against ``(4, 507)`` decided at 122, would commit and flip their shared bit of ``B(3)`` a second time.
     - serious
     - The RTL already lets a mark win over the read's clear on the same edge and compares the bit read at ``c - 1`` with the marks of decision ``c - 2``. The tracker list of the stale rule now says so.
     - ``test-window-stale-edges`` (one pair at each of ``r - 3``, ``r - 2``, ``r - 1``, ``c - 2`` and ``c - 1``), ``a_sva_commit_reads_current`` in every window case
   * - I2
     - Figures from before the stage: the last first-half delta reaches set ``j-3`` at τ = 129, not 128, a stale code is decided by τ = 150, ``w`` is the store write rather than the queue write, and the last store write of a pass is at ``e + 27``.
     - spec
     - The note now gives 129 and 150, defines ``w`` as the store write, sets the end of a busy pass against the last store write and gives ``a_commit_not_queued`` the scope of the proof's property. No behaviour depended on the old figures.
     - none
   * - I3
     - One decision that brings four crossing targets to one bank refuses a decode with every queue empty (``(4, 1)`` after ``(4, 0)`` at decision 21 of pass 4), against the note's claim that a refusal needs four held entries.
     - spec
     - The note now gives both causes of a refusal (too little room left by inputs queued or in flight, or one decision that brings a bank more inputs than its room), with the empty-queue example. The refusal rate at pre-FEC BER 1e-2 was not measured.
     - ``test-window-refuse-empty``
   * - I4
     - Nothing showed that the room stays at one entry or more against a full queue. The commit proof stops at 8 cycles, before any queue fills, and the queue proof assumes the room.
     - minor
     - The window bench asserts in every cycle and bank that ``dec(dec(dec(n) + a2) + a1)`` is at most 3, and covers a decision that meets a full queue with the inputs of both earlier decisions in flight. No count-level proof was added.
     - ``a_room_left`` in every window case, ``c_full_queue_in_flight`` and ``test-window-pressure-random`` (refusals and drains as the model), ``test-window-refuse-five`` (two own deltas and three crossing targets for one bank in one decision, which a later restructure of the commit stages accepted into an empty queue until the proof found it)
   * - I5
     - The note lets the proof issue a code again once its previous decision is a cycle old. A re-issue one cycle after the decision reads neither the queue nor the input stage and misses its own delta.
     - minor
     - The harness already holds a code until two cycles after its decision, when its own delta is in the input stage. The note now says so, and the harness is unchanged.
     - The commit proof at depth 11, which reaches the decision of a re-issue, passes in about 9 minutes (run outside CI). A copy of the harness that allows the re-issue one cycle after the decision fails ``a_commit_not_queued`` at step 9.
   * - I6
     - The reset list leaves out the event registers, the queue count and the row syndrome held in a bank's one-entry register, and does not say which events of the decisions around the reset appear.
     - spec
     - The reset list now holds the event registers (in the reset cycle the ports still show the decisions of the cycle before, and nothing of the decision made in the reset cycle appears), the held row syndrome, the queue count as the sum of the entries' valid bits, and the rule for the store's flags.
     - ``test-window-reset-midpass``, ``test-window-reset-commit``, ``test-window-reset-newblock``
   * - I7
     - A crossing input whose leader is refused while another member commits must be valid and carry the committed delta alone. The note gave the valid bit no rule.
     - spec
     - The RTL already makes a crossing input valid when any member commits and gives it the XOR of the committing members' deltas. The note now says so.
     - ``test-window-refuse-leader``
   * - I8
     - The timing table gives two slack columns of opposite sign for the paths that the stage was added for and names neither as the sign-off.
     - spec
     - The note defines both columns and names the sign-off, the router's timing at both corners (``make pnr-<module>``), which has not been run for these parts.
     - none, a timing run

Registered feed of the records part
-----------------------------------

The change that registers the feed of the records part one cycle early, with its port budgets, was reviewed from the requirements and the window note alone, before its RTL was written. Every finding was accepted, and the note was changed before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - F1
     - With only the valid, candidate and veto bits reset, a one-cycle reset at ``τ = 100`` leaves the result and tag of the feed for ``τ = 101`` in the register, so the feed after the reset is not zero and the feed assertion fires. From power-up those bits are unknown.
     - minor
     - The whole feed register is reset. Its input is zero for a code that is not fed, so this changes only the cycle after a reset.
     - ``a_feed_direct`` in ``test-window-reset-midpass``, ``test-window-reset-commit`` and ``test-window-reset-newblock``, ``make gls-reset-bfec_sc_win_rec`` and ``make gls-reset-routed-bfec_sc_win_rec`` with unknown inputs through every reset cycle
   * - F2
     - The records part takes the pass state at 400 ps, but the schedule keeps the unit budget on those outputs and may deliver them at 1,200 ps, 800 ps over the period on the path that the change is for.
     - minor
     - The schedule's own constraints hold ``o_busy``, ``o_tau`` and ``o_q_last`` to 400 ps (output delay 1,633 ps), the split that the records part's constraints use. They are set with the budgets of the other window parts, not in this change. The schedule's last layout delivers them by 371 ps.
     - none in this change. The schedule was not synthesized or laid out again here.
   * - F3
     - The reliability planes may leave the block memory at 1,200 ps under its unit budget, and the lookup needs about 1,100 ps from the port, 267 ps over the period.
     - minor
     - The block memory's own constraints hold the reliability planes to 833 ps (output delay 1,200 ps), the time at which the records part takes them. They are set with the budgets of the other window parts, not in this change. The path is one macro read (218 ps) and a select of seven slots.
     - none in this change. The block memory was not synthesized or laid out here.
   * - F4
     - The budget table gives no minimum delays, so the hold check at BC could assume that a port changes as late as its maximum delay.
     - spec
     - The constraints already set a minimum of 100 ps on every input of the records part and the common 20 ps on every output. The note now says so.
     - the router's hold check at BC in ``make pnr-bfec_sc_win_rec``
   * - F5
     - The reason given for ``q_last`` held only if ``q_last`` is at least the fed stripe, and "until τ = 223" was one cycle late, because code 1,024 is fed at ``τ = 223``.
     - spec
     - The note states that ``q_last`` is at least 63 through a pass and changes only at a pass start and at ``τ = 192`` to ``197``, and gives ``τ = 222``. Both facts are asserted.
     - ``a_q_last_range`` and ``a_q_last_steady`` in every window case

Queue count look-ahead of the window
------------------------------------

The look-ahead that hands the commit stages the queue count a cycle early was reviewed from the requirements and the changed window note alone, before its RTL was written. The reviewer worked the look-ahead through steady traffic, a head that leaves with an equal arriving target, duplicate staged inputs, a full queue, a queue that empties and refills, a refusal and the first cycles after reset, and found it exact in each. Every finding was accepted. Three were fixed in the note, the constraints or the proof harness, and two needed no change, for the reasons given.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - Q1
     - The look-ahead starts at the pushes, which leave the commit stages 1,030 to 1,140 ps after the clock, but the plan timed it against the unit input budget of 833 ps while the commit stages' own budget let the pushes arrive as late as 100 ps before the edge. A look-ahead about 350 ps too slow would pass every planned run.
     - serious
     - Both parts budget the pushes. The commit stages hold them to 1,240 ps (output delay 843 ps in ``syn/bfec_sc_win_commit.sdc``) and the queues take them at 1,285 ps (``syn/bfec_sc_win_dq.sdc``), which leaves the look-ahead about 750 ps. The review proposed 1,140 ps, the older layout estimate, but synthesis of the changed commit stages put the crossing XOR into the pushes at about 1,190 ps, so 100 ps were moved to the commit side.
     - ``make pnr-bfec_sc_win_commit`` (the pushes leave by 1,166 ps at WC, 24.4 ps inside their budget). ``make synth-bfec_sc_win_dq``, which times ``i_push`` to ``ahead_r``, has not been run on the changed queues, so the look-ahead's side of the budget is not yet shown.
   * - Q2
     - A property that compares the count with the look-ahead of the cycle before fails in the cycle after a one-cycle reset, when the look-ahead still holds the value from before the reset, and at the first step of a proof.
     - minor
     - The property is checked only in a cycle that follows a cycle out of reset, in the RTL assertion and in both harnesses.
     - ``a_count_next`` in ``test-window-reset``, ``test-window-reset-midpass``, ``test-window-reset-commit`` and ``test-window-reset-newblock``, ``make formal-window`` (reset is a free input of the commit proof)
   * - Q3
     - k-induction may start from a state with two entries of one target, gaps in the valid bits or staged compares that disagree with the staged targets, where the look-ahead is wrong although no reachable state is.
     - minor
     - No change. One entry per target and contiguous entries are already properties of the queue proof, and the induction closes with them. A property that the staged compares of two valid inputs agree with their targets was tried as a further lemma. The induction does not need it, and the proof took 20 min with it against 11 min without it on the shared machine, so it was left out.
     - ``make formal-window`` (queue proof, k-induction of depth 12)
   * - Q4
     - The note wrote the count as ``dec(count) + f`` without defining ``dec`` at a count of zero. A wrapping decrement reports 0 for a queue that will hold one entry.
     - spec
     - The note writes ``max(count - 1, 0)``, and the RTL saturates.
     - ``test-window-dqprops`` (random pushes into an often empty queue, ``a_count_next`` in every cycle)
   * - Q5
     - ``i_dq_count_next`` has only a maximum delay, so the hold check at the fast corner could assume a late change.
     - spec
     - No change. The commit stages' constraints already give every input a minimum delay of 120 ps, below the earliest clock insertion of the queues, so hold is checked against an early change.
     - ``make pnr-bfec_sc_win_commit`` (hold at BC)

End of stream at a relock
-------------------------

The change that drops an end of stream still in the handoff's delay line when a new block start is presented was reviewed from the requirements and the changed handoff plan alone, before its RTL was written. The review worked relocks at every distance from 1 to 20 words, gaps around the switch, resets, quick successive switches and a loss while absent passes run. The findings of E3 and E5 were met in the note and the RTL. E8, E9 and E11 needed no change, for the reasons given.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
   * - E1
     - The old stream's last word is released by ``i_eos``, so its ``o_blk_done`` is at ``E+3``, its column groups run from ``E+3`` to ``E+18`` and ``o_eos`` is at ``E+19``. A new first word at ``A`` starts its block at ``A+3`` at full rate, before that ``o_eos`` up to ``A = E+15`` and in its cycle at ``A = E+16``.
     - none
     - The figures hold. The review took a present block's pass to start at its done, while the window starts it two cycles later (window note), so the first absent pass after an end comes two cycles later than the review's figure.
     - ``test-handoff-relock`` (every distance from 1 to 20 cycles at full rate)
   * - E2
     - A relock 1 to 15 words after ``i_eos`` at full rate, with ``n_lock`` of 0 or 1. The strobe loads with the end still in the line, which is cleared. The old block's column groups overlap the new block's first rows, as at a frame boundary.
     - none
     - The case holds.
     - ``test-handoff-relock``. The top-level sweep that compares every frame with the model belongs to the top-level bench and was not run with this change.
   * - E3
     - A relock 16 words after ``i_eos`` puts the start at ``E+19``, the cycle of ``o_eos``. If the clear were taken from the registered strobe, the end would leave together with the start and the window could take it as an end after the start.
     - spec
     - The line is cleared by the term that loads the strobe (``block_opens``), so a start at ``E+19`` drops the end due in that cycle. The note gives the rule in cycles of ``o_blk_start``. A copy of the RTL that clears from the registered strobe fails ``a_eos_apart_from_start`` and the bench at every such boundary.
     - ``test-handoff-relock`` (distance 16 at full rate, and word 1 at ``E+17`` after every distance from 1 to 16), ``a_eos_apart_from_start``
   * - E4
     - A relock 17 to 20 words after ``i_eos`` at full rate. ``o_eos`` leaves at ``E+19`` and the start from ``E+20`` to ``E+23``, so neither new assertion fires.
     - none
     - The case holds.
     - ``test-handoff-relock``
   * - E5
     - With gaps the drop depends on the arrival of the new stream's word 1, not word 0. Word 1 at ``E+17`` drops the end, and at ``E+18`` the end leaves before the start. The plan's distances in words hold only at full rate.
     - spec
     - The note states the rule in cycles, as an ``o_blk_start`` from ``E+1`` to ``E+19``, which comes two cycles after word 1 arrives. The spacing of absent passes is given in cycles in the window note.
     - ``test-handoff-relock`` (word 1 at ``E+17`` and at ``E+18`` after every distance, random idle cycles after word 0). A relock at 87.4% duty near the first absent pass is a window case and was not run here.
   * - E6
     - Two switches in quick succession with single-frame streams. Both ends are dropped, and two ends never share the 19-stage line because they are at least 257 cycles apart.
     - none
     - The case holds.
     - ``test-handoff-relock`` (every stream a single frame, each started 1 to 20 cycles after the end of the one before). That each frame leaves the window once is checked only at the top level.
   * - E7
     - A loss while an older stream slides out with absent passes, followed by a single-frame stream and a relock one word after its end. The window's end flag stays clear from the first start on, so no absent pass falls inside either stream.
     - none
     - The case holds. It concerns the window's end flag, which this change does not touch.
     - ``test-window-relock-sliding`` (an end with one absent pass, a one-block stream that starts during that pass, and a third stream with no end before it)
   * - E8
     - An absent pass and a new block start in the same cycle, for example a relock 256 words after ``i_eos`` at full rate. The plan does not say which index each takes, and both could claim the same one.
     - minor
     - No change. The window assigns the absent index in the cycle before the absent pass starts, and only in a cycle without ``i_blk_start`` (window note, Streams and absent blocks). A block start in the next cycle takes the index after the absent one.
     - No test places a start in the cycle after an absent index is assigned. This is a window case and was not run here.
   * - E9
     - ``rx_en`` cleared inside the new stream's first frame, after its start has dropped the old end. If no end followed, the old frames would wait in the window for a later stream, and an end forced in mid-frame would trip the new assertion.
     - serious
     - No change. The interface specification defines clearing ``rx_en`` as a receive-path reset, which discards every frame in progress. The top level applies it to the framer, the decoder, the handoff and the window together, so no end is needed and none comes in mid-frame.
     - ``test-handoff-relock`` (a one-cycle reset 10 and 19 cycles after ``i_eos``, inside the new stream's first block). The top-level ``rx_en`` cases were not run with this change.
   * - E10
     - A receive reset 2, 10 or 19 cycles after ``i_eos``, followed by a relock. The line is empty after the reset, and the first start after it clears an empty line.
     - none
     - The case holds.
     - ``test-handoff-relock`` (resets 2, 10, 19 and 20 cycles after ``i_eos``, each followed by a new stream), ``test-handoff-reset``
   * - E11
     - When its end is dropped, the old stream's last row syndromes, done and column groups still come, because they are timed from the release at ``E`` and not from the line. Its blocks leave the window one per new block. The review could not tell whether the window uses ``i_eos`` for anything but the absent passes.
     - spec
     - No change. The window reads ``i_eos`` only for its end flag, which starts the absent passes (window note, Streams and absent blocks), and the handoff's end goes to the window alone.
     - ``test-handoff-relock`` (every output of the old stream's last block in its own cycle after each dropped end)
   * - E12
     - A normal stream end. ``o_eos`` at ``E+19`` comes after the last block's done at ``E+3`` and before any start, so no new assertion fires.
     - none
     - The case holds.
     - ``a_eos_outside_block``, ``a_eos_apart_from_start`` and ``a_eos_after_transfer`` in every handoff case
