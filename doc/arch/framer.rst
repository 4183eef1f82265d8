Framer
------

``bfec_framer`` finds the alignment word in the 1,152-lane LLR stream, runs the hunt, presync and lock state machine, and hands the inner decoder frame-aligned words with the polarity restored. It works on pairs of valid words. When a valid word arrives, the previous valid word and the new one form a pair, and every test and every output word of the framer belongs to one pair. Nothing in the framer waits for the units behind it. A pair formed by the word presented with ``i_valid`` in cycle ``t`` leaves in cycle ``t + 8``, whether or not its word is released.

The rules it implements are those of the interface specification, sections "Frame format", "Inner code and line order" and "Framer". This note covers how it is built, the choices the specification leaves open, and how it was verified.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_framer.sv``
     - input pair, configuration copy, word delay, output stage and polarity restore
   * - ``bfec_framer_corr.sv``
     - mismatch count and both threshold tests at the 1,152 offsets, two stages
   * - ``bfec_framer_pick.sv``
     - first hit of each group of 32 offsets, its qualification on the zero bits of the header, the lowest qualified hit for the hunt, and the test results at the recorded offset, three stages
   * - ``bfec_framer_slip.sv``
     - alignment of the hard decisions and the parity checks of codewords 1 to 3, four stages
   * - ``bfec_framer_shift.sv``
     - two-stage lane selector, used for the LLRs and for the hard decisions
   * - ``bfec_framer_lock.sv``
     - the state machine, one step per pair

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
     - ``fr_thresh``, ``n_lock`` and ``n_loss`` are used, registered once
   * - ``i_valid``, ``i_llr``
     - in
     - 1, 1152 x ``llr_t``
     - one input word, no ready
   * - ``o_valid``, ``o_tag``, ``o_llr``
     - out
     - 1, ``word_tag_t``, 1152 x ``llr_t``
     - one released frame-aligned word, lanes ``o..1151`` of one valid word then ``0..o-1`` of the next, negated under inverted polarity
   * - ``o_eos``
     - out
     - 1
     - one-cycle pulse after the last word of a stream, never with ``o_valid``
   * - ``o_locked``, ``o_inverted``
     - out
     - 1, 1
     - the LOCK state, and the polarity that applies to ``o_llr``
   * - ``o_ev_lock``, ``o_ev_loss``, ``o_ev_slip``
     - out
     - 1 each
     - one-cycle events for the counters (LOCK entered, LOCK left, polarity toggled by a slip)

``o_tag.sof`` marks word 0 of a frame, ``o_tag.word`` is the word index and ``o_tag.sos`` is set on every word of the first frame of a stream. A stream is the run of frames released between a lock and the next loss. ``o_eos``, the events, ``o_locked`` and ``o_inverted`` change only in the output slot of a pair, so they line up with the word they concern. ``o_ev_lock`` and ``o_ev_slip`` come with word 0 of the frame that locked or slipped. ``o_eos`` and ``o_ev_loss`` come in the slot of word 0 of the frame that met the last miss, which is not released.

Pipeline
~~~~~~~~

Register stage 1 holds the newest valid word and the hard decisions of the word before it, which is the pair. The input word register loads in every cycle, so ``i_valid`` reaches only the valid bits. Its word is good in the cycle after a valid input, and the previous hard decisions and the delay line load from it on the registered valid bit of that cycle. In a layout of the framer alone the input arrives behind the hold buffers of its ports, and an ``i_valid`` that drove the 5,760 enables of the word register missed setup in the first layout of the framer. The correlation, pick and slip paths run in parallel to stage 6, where the state machine takes its step. The LLRs wait in a delay line and are aligned after the step, so a frame that locks at its very first hit (``n_lock`` of 1) is aligned with the offset found in its own word.

.. list-table::
   :header-rows: 1

   * - Stage
     - Correlation and pick
     - Slip test
     - LLRs
   * - 1
     - newest word, hard decisions of the previous word
     - 
     - newest word
   * - 2
     - four 32-bit mismatch counts per offset
     - hard decisions, coarse step of the alignment
     - delay
   * - 3
     - normal and inverted hit per offset
     - codewords 1 to 3, aligned
     - delay
   * - 4
     - per group of 32 offsets: first hit, its polarity, the hits at the recorded offset
     - check parities counted per codeword, in each polarity
     - delay
   * - 5
     - per group: first hit qualified or not; hits at the recorded offset
     - more than 48 of 96 checks failing, in each polarity
     - delay
   * - 6
     - hunt result (lowest qualified hit), hits at the recorded offset
     - the same result, one stage later
     - the pair, for the coarse step of the alignment
   * - 7
     - state machine and pair result
     - 
     - coarse step by the offset of the step
   * - 8
     - outputs
     - 
     - fine step, polarity restore

Every datapath register loads only behind a valid pair (or a valid word, in the delay line), so a gap in ``i_valid`` moves down as a bubble and the data registers keep their contents. The input word register and the segment counts of stage 2 are the exceptions. Both load every cycle, the word register to keep ``i_valid`` off its enables and the counts to keep the enable multiplexer off the longest path of the framer. The counts of a gap are never used, because stage 2 holds a pair's window only in the cycle after its valid word and stage 3 reads the counts only in the cycle after that. The valid bits run down a shift register every cycle.

Correlation
~~~~~~~~~~~

The window of offset ``o`` is the hard decisions of lanes ``o..o+127`` of the pair, 1,279 bits in all. The alignment word is a constant, so the XOR with it is only a choice of inverted inputs. Stage 2 counts the mismatches of each offset in four segments of 32 bits, one compressor tree each, which makes 4,608 trees of 32 inputs. Stage 3 adds the four 6-bit counts and makes both tests on the same sum, ``sum <= T`` and ``sum >= 128 - T``. Both thresholds are registered once from ``fr_thresh``, so the stage holds an adder of four small operands and two 8-bit comparisons. The same count serves the hunt and the check at the recorded offset.

The pick works on groups of 32 offsets. In stage 4 each group gives the index of its first hit (a halving search), whether that hit is normal, and the two test results at the low five bits of the recorded offset. Stage 5 qualifies the first hit of every group and selects the group of the recorded offset. Stage 6 finds the first group whose hit qualified. At ``T >= 64`` an offset can hit both ways, and the normal hit is taken.

Hunt qualification
~~~~~~~~~~~~~~~~~~

A hunt hit is taken only when the 88 zero bits of the header (row 0 columns 168 to 255, at line positions 200 to 287 of the frame) follow it. For a candidate at offset ``o`` they are lanes ``o+200`` to ``o+287`` of the same pair, so the test needs no further word and costs no frame. A candidate qualifies when at most 22 of the 88 bits read as 1 in its polarity, that is LLR below zero for a normal hit and above zero for an inverted one. A zero LLR reads as 0 in either polarity, as in the slip test.

The candidates are the first hit of each group of 32 offsets (``32g`` to ``32g+31``), and the hunt takes the lowest one that qualifies. When none does, the pair gives no hit, and the hunt goes on with the next pair exactly as after a pair without a hit. One candidate per group loses nothing at ``T = 24``: the alignment word has an aperiodic sidelobe of 10, so two windows less than 32 offsets apart overlap by at least 97 bits and cannot both be within 24 of the word when one of them holds it.

Without the qualification, a pattern in the payload is taken, missed in PRESYNC one frame later, and the true word of the frame in between is passed over. A qualified hunt takes the first true alignment word it sees in full, so with ``n_lock`` of 2 the lock comes at most one frame and a word after that word, as on a payload without patterns.

In hardware the qualification rides on the pick. The hard decisions of the pair for both polarities come from the LLR delay line, which holds the pair at stage 4, and cover lanes 200 to 1438. Group ``g`` reads its own fixed window of 119 lanes (``32g+200`` to ``32g+318``) in the polarity of its first hit, so no selector is needed. In stage 5 each group masks the window to the 88 lanes from its first hit on, with a decode of the five-bit index, counts the ones and compares the count with 22. The 36 counters of 119 masked bits are the main new cost, and the pick alone synthesizes to about 27,000 cells. Stage 6 takes the lowest qualified group through a one-hot AND-OR tree. The state machine moves from stage 5 to stage 6, so the LLR delay line grows by one word (5,760 flops), the results at the recorded offset and of the slip test wait one more stage, and the latency grows by one cycle. The state machine itself is unchanged: its hunt input is the qualified hit. Every pair's candidates are qualified whatever the state, so the hunt that resumes after a loss sees qualified results from its first pair on.

We looked at the parity test of the slip path for this and did not take it. Its limit cannot serve both ends of the error range, and a pattern that starts a codeword is followed by three true codewords and passes at any limit (the top-level align-like tests plant exactly that). The zero bits separate the two cases at every error rate we specify. With the checks and the bits taken as independent:

.. list-table::
   :header-rows: 1

   * - Hard-decision error rate
     - Zero bits read as 1, true word (mean of 88)
     - True word refused (above 22)
     - Failing checks of codewords 1 to 3, true word (mean of 96)
     - True word refused by a parity limit of 32
   * - 1e-2
     - 0.9
     - 5e-26
     - 14.0
     - 1e-6
   * - 2e-2
     - 1.8
     - 2e-19
     - 24.0
     - 2.6%
   * - 5e-2
     - 4.4
     - 4e-11
     - 40.0
     - 94%

Over scrambled payload a wrong offset reads 44 of the 88 bits as 1 on average and passes with probability 1.4e-6, while a parity limit of 32 passes 0.07% and the slip test's 48 passes 54%.

Lock state machine
~~~~~~~~~~~~~~~~~~

``bfec_framer_lock`` takes one step per valid pair at stage 6. In PRESYNC and LOCK it counts pairs in an 8-bit word counter, and the pair after word 255 is the one that carries the expected alignment word. The hit count (PRESYNC) and the miss count (LOCK) share one 3-bit register.

.. list-table::
   :header-rows: 1

   * - State
     - Test on the pair
     - Result
   * - HUNT
     - the lowest-offset hit, qualified
     - offset and polarity recorded at word 0, then LOCK at once if ``n_lock`` is 0 or 1, else PRESYNC with one hit
   * - PRESYNC
     - expected word, hit of the recorded polarity
     - count it, LOCK when the count reaches ``n_lock``
   * - PRESYNC
     - expected word, anything else
     - HUNT
   * - LOCK
     - expected word, hit of the current polarity
     - miss count cleared
   * - LOCK
     - expected word, hit of the other polarity and more than 48 of 96 checks failing
     - a slip, so the polarity toggles from this frame on and the miss count is cleared
   * - LOCK
     - expected word, anything else
     - miss counted, HUNT when the count reaches ``n_loss``

A pair is released exactly when the state after its step is LOCK, which gives the release rule of the specification without a per-frame flag. The frame whose word completed the lock is released from its word 0, and the frame that meets the last miss is not, because its word 0 already finds HUNT.

The specification leaves a few points open, and we settled them as follows.

- The pair whose test sends the machine back to HUNT is not hunted again, and the hunt starts with the next pair. Hunting the same pair after a loss with ``n_lock`` of 1 could release a new frame in the slot that ``o_eos`` needs.
- A slip clears the miss count like a hit, because the alignment word was found at its place.
- ``n_lock`` and ``n_loss`` of 0 act as 1. The counts are compared with ``>=``, so a change of either while a count runs takes effect at the next test.
- The slip test takes the hard decisions of the LLRs as they would leave in the current polarity, so a zero LLR is a 0 in both polarities. Erased codewords then count as passing in either polarity and never make a slip. Without zeros the inverted count is ``96 - u``, because every check has odd weight.

Slip test
~~~~~~~~~

The slip path aligns two bits of each of lanes 288 to 1151 of the pair, the LLR below zero and the LLR above zero, with the recorded offset. The first bit is the hard decision as received and the second the hard decision of the negated LLR. In LOCK the offset does not change, so the path can start at stage 1, before the state machine's step, and needs no delay line. Stage 4 forms the 96 check parities of each polarity (each an XOR of the 17 lanes given by ``check_info``, ``info_line`` and ``PARITY_LINE``, a constant mask per check) and counts them per codeword, and stage 5 adds the three counts of each polarity and compares them with 48. The state machine takes the result of its current polarity.

A burst over the alignment word leaves codewords 1 to 3 as they were, so the test keeps such a burst a miss. Its margin shrinks with the channel error rate, since a check fails with probability ``(1 - (1 - 2p)^17) / 2`` at hard-decision error rate ``p``. Taking the 96 checks as independent:

.. list-table::
   :header-rows: 1

   * - Hard-decision error rate
     - Mean failing checks, no slip
     - Burst over the alignment word taken for a slip
     - Real slip taken for a miss
   * - 1e-2
     - 14.0
     - 4e-17
     - 3e-16
   * - 2e-2
     - 24.0
     - 4e-8
     - 1e-7
   * - 5e-2
     - 40.0
     - 4.0%
     - 6.1%

A missed slip costs one miss, and the next frame tests again. At 5e-2 the rule of 48 is close to its limit, and a sharper test would need more than three codewords.

Realignment and polarity
~~~~~~~~~~~~~~~~~~~~~~~~

Both aligners select ``OUT_LANES`` lanes from a pair laid out as one vector, in two register stages: a coarse step by multiples of 32 lanes (a 36-way choice) and a fine step of 0 to 31 lanes. The input is padded with zero lanes to the reach of the full 11-bit offset, so no select leaves its source. For the LLRs the coarse step takes the offset of the state machine's step combinationally, which is the hunt offset when the hunt records one, and the fine step runs together with the polarity restore. Negation saturates, so -16 becomes +15 (its bitwise complement) and every other value is negated exactly.

Control and reset
~~~~~~~~~~~~~~~~~

The synchronous reset clears the valid shift registers, the state machine, the event and output flags and the two thresholds of the correlator. Words presented during reset are ignored, the first word after reset starts a new pair sequence, and a word presented in the first cycle after reset is taken. Datapath registers are not reset, and each is qualified by a valid bit.

The copies of ``fr_thresh``, ``n_lock`` and ``n_loss`` (``thresh_r``, ``n_lock_r``, ``n_loss_r``) load ``i_cfg`` in every cycle and have no reset. In a layout of the framer alone ``i_rst_n`` arrives behind the hold buffers of its port, and its paths into the reset multiplexers of these copies missed setup. Their reset values were never read. A valid pair first reaches the thresholds three cycles after reset ends and the state machine seven cycles after it, and by then the copies hold ``i_cfg``. The assertion ``a_cfg_loaded`` checks that every pair finds the copies loaded after reset and known, and the unit bench drives an unknown ``i_cfg`` during every reset.

Size and timing
~~~~~~~~~~~~~~~

We synthesize at the ASAP7 slow corner with RVT cells and the 2.083 ns clock, with 40% of the period given to each port, and read the synthesis layout estimate. Synthesis trades spare time for area, so the slack it reports is what is left after that trade, not the margin of the logic. A build of the whole framer needs about 4.4 GB, and while larger jobs held the machine we timed it in parts, each with its inputs taken from registers as in the framer:

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Worst path
     - Slack (ps)
   * - correlator, segment counts with an enable
     - 343,323
     - window register to ``seg_count_r``
     - 8
   * - correlator, segment counts loading every cycle
     - 293,813
     - window register to ``seg_count_r``
     - 204
   * - pick with the qualification
     - about 27,000
     - ``first_inv_r`` through a group's count to ``qualified_r``
     - 252
   * - framer with the correlator replaced by a register stub
     - 297,603
     - ``pair_valid_r[6]`` through the state machine's offset to ``u_shift.mid_r``
     - 41
   * - the same
     - 
     - ``u_lock.offset_r`` to ``u_slip.u_shift.mid_r``
     - 46

The correlator's path was the worst of the framer (66 ps in the last whole build). The segment counts now load every cycle, which removes the enable multiplexer from 27,648 flops and a level from the path, and synthesis keeps about 50,000 fewer cells. The qualification adds no path under 100 ps.

The two coarse selectors remain under 100 ps. Their select lines fan out to about 5,900 and 1,800 flops, and the buffer trees take most of the period. We tried a one-hot coarse select kept in a register (43 ps, and 30% more area in the framer without its correlator) and an LLR select taken from the state register alone (2 ps, because synthesis spent the time it freed on area), and kept neither. Registered copies of the select for slices of the lanes would cut the fan-out, if synthesis keeps them apart. The whole framer has since been synthesized and laid out (see ``doc/implementation.rst``).

.. list-table::
   :header-rows: 1

   * - Group
     - Flops, as written
   * - input word and the previous hard decisions
     - 7,776
   * - segment counts (1,152 x 4 x 6), hit vectors, thresholds
     - 29,968
   * - pick, with the qualification
     - 593
   * - slip test
     - 3,563
   * - LLR delay line and the pair
     - 34,560
   * - LLR alignment, coarse stage
     - 5,920
   * - output
     - 5,777
   * - state machine, configuration, valid bits
     - 63
   * - total
     - 88,220

Verification
~~~~~~~~~~~~

The bench in ``dv/units/framer`` has its own frame generator and reference framer in C (``framer_tb.c``, over DPI). The generator builds every frame from random information bits, the header of the specification (zero bits included) and inner parity computed from the definition of the check matrix, maps bits to LLRs with random magnitudes (1 to 15 for a 0, 1 to 16 for a 1) and a set hard-decision error rate, and applies impairments by line position: polarity slips, wrong-sign bursts, negated runs, erasures (all-zero LLRs), an exact number of errors in one alignment word, an exact number of failing checks in codewords 1 to 3, and an exact number of ones among the zero bits of the header. It also places alignment words and their inverses in the payload of every frame where a test asks for them, inside a codeword or at its start. The reference framer computes the mismatches at every offset by brute force, qualifies the lowest-offset hit on the zero bits, and steps the rules of the specification on every pair.

In every idle cycle of a stream the bench drives unknown LLRs on ``i_llr``. An unknown value that a stage takes from a gap then reaches an output check or the assertion that a pair comes from a valid, known word. A copy in which the previous hard decisions load in every cycle failed ``test-framer-random`` on that assertion and on 4,196 output checks.

Every cycle the bench compares the design with the reference. In the slot of each pair, eight cycles after its second word, it checks ``o_valid``, the tag, all 1,152 LLRs of a released word, ``o_eos``, the three events, ``o_locked`` and ``o_inverted``. Outside the slots it checks that nothing is asserted and that the two levels hold. At the end of each run the reference itself is checked against the channel it was given. Every released frame must start on the true frame grid with the true polarity, except where the rules allow otherwise (thresholds of 64 and 127, the runs at 48 and 49 failing checks, the random runs), and the counts of locks, losses, slips and misses, the lock and loss positions and the lock and relock times must match what the rules give for the scenario. The lock state machine also carries the properties of the proof below, bound into it in simulation.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``test-framer-lock``
     - 12 runs: offsets 0, 1, 127, 600, 1024, 1025, 1100, 1151 and 4 random, stream starting 0 to 255 words ahead of a frame, clean or 1e-2, with and without valid gaps (up to 40 cycles), reset in mid-traffic between runs, random initial flop state
     - lock after 1.01 to 1.89 frames counted from the first word, every word from the locking frame on equal to the reference
   * - ``test-framer-hold``
     - 1,004 frames of words at pre-FEC BER 5e-2, random start, 1% of cycles start a gap of 1 to 4
     - lock after 1.79 frames, then 1,003 frames released in one lock at a measured hard-decision error rate of 5.03e-2: no loss, no miss in 1,002 checks, worst alignment word 13 mismatches against ``T = 24``
   * - ``test-framer-inverted``
     - whole stream inverted, offsets 0, 1030, 1151 and one random, 1e-2, gaps
     - lock in the inverted polarity, every word negated back, no slip
   * - ``test-framer-slip``
     - a slip held to the end, a slip with a slip-back three frames later, a slip and slip-back inside one frame (anywhere and at multiples of 32 lanes), a slip on a frame boundary, a slip back from an inverted lock, 48 against 49 failing checks under a negated alignment word, and a negated alignment word over erased codewords 1 to 3, the last two in both polarities
     - 1, 2, 0, 0, 1, 1 and 2 slips as the rules give, 48 is a miss and 49 a slip, erased codewords make a miss
   * - ``test-framer-burst``
     - wrong-sign bursts over one alignment word and over all of codeword 0, a negated alignment word in three frames running, bursts over four alignment words running, a burst over codeword 0 of the first frame that the hunt meets
     - no slip; lock held with one, one and three misses; loss at the fourth and relock; lock at the pair the rules give, three frames after the burst
   * - ``test-framer-los``
     - four and six frames of all-zero LLRs, and three frames (fewer than ``n_loss``)
     - loss at the fourth missing alignment word, no word released while unlocked, relock; lock held through the short loss
   * - ``test-framer-fake``
     - one to three alignment words or inverses per frame in the payload, 6 runs, 2 runs with the patterns at the start of a codeword, and one with a pattern ahead of the true word in the same input word of every frame, the stream starting just after an alignment word
     - lock on the true word within three frames every time, held with no miss
   * - ``test-framer-limits``
     - ``fr_thresh`` 0, 24 (errors 24, 25, and 104 normal and slipped), 64 on all-zero LLRs, 127 with the true word at offset 0; ``n_lock`` 0, 1, 3, 7; ``n_loss`` 0, 1, 2, 7 with ``n_loss - 1`` misses held, a hit, then ``n_loss`` misses; 22 and 23 zero bits read as 1, in both polarities; a pattern ahead of the true word in the same pair
     - every boundary at its place: lock at the exact pair, loss at the exact pair, 22 taken and 23 refused, the true word taken past the refused pattern
   * - ``test-framer-random``
     - 16 runs with random threshold (12 to 32), ``n_lock``, ``n_loss``, error rate up to 5e-2, gaps, polarity, payload patterns and 1 to 6 impairments, random initial flop state
     - the design equals the reference on every slot

Each test takes 2 to 20 s including compilation, the 1,000-frame test the longest. The bench also compiles and runs under Verilator, where the DPI file is built as C++.

The proof in ``dv/formal/framer`` (``make formal-framer``) takes the state machine with free inputs and configuration and a property module with its own observer. The observer follows the word grid from each hunt hit and applies the hit, slip and miss rules itself, taking only the phase (HUNT or not, LOCK or not) from the machine. Each property is written as a clocked assertion of one expression, which the prover reads, and again as a sequence for the simulator.

- A word is released only in LOCK, and the state encoding is legal.
- LOCK is entered exactly when ``n_lock`` consecutive hits of the recorded polarity have been seen, the hunt hit counting as the first.
- LOCK is left exactly when ``n_loss`` consecutive misses have been seen.
- A hit or a slip in LOCK clears the miss count.
- The word counter, the recorded offset and the polarity equal the observer's, and ``o_ev_slip`` comes exactly when the slip rule holds.

PDR proves all of them unbounded, at a frame of four words with a 3-bit offset and at full size (256 words, 11-bit offset). The small proof takes about 2 s and the full-size one about 3 minutes (172 s in the last run).

Limits
~~~~~~

- A wrong-sign burst over all of codeword 0 of the frame that the hunt meets inverts the zero bits with the word, so the hunt takes an inverted candidate. PRESYNC misses it a frame later, that word is not hunted again, and the lock comes three frames after the burst instead of one. A test of codewords 1 to 3 at the hunt offset would refuse the candidate, but it needs a second slip aligner and four stages, or a PRESYNC rule that restarts on the other polarity, and we have not built either. ``test-framer-burst`` holds the case.
- A payload pattern that copies the alignment word and the 88 zero bits at their distance (216 bits) passes the qualification, and one that repeats at one place every frame is taken for the alignment word. Scrambled payload makes both negligible, which is why the payload is scrambled with a counter-derived seed.
- The zero bits of the header are part of the synchronization pattern. A later use of those columns needs a new qualification.
- The correlator runs on every pair, although only HUNT needs more than the recorded offset. Holding its input register outside HUNT would save most of its switching power, but the hunt would then need the check at the recorded offset from a separate count and a few pairs of warning before it resumes. This is not done.
- The slip test has little margin at 5e-2 (see above).
