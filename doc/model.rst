Reference model
===============

The reference model is a C library, ``libbfec_model.so``, built from ``dv/model`` into ``build/model``. It is written from the interface specification and the design notes ("Staircase window" for the pass schedule, "Framer" and "Output stage" for points the specification leaves open), never from the RTL, and gives the testbenches their expected values over DPI. It contains:

- the three codes: inner LDPC encoder and fixed-point layered min-sum decoder, staircase component syndromes and a bounded-distance t = 3 decoder, outer syndromes and a bounded-distance t = 4 decoder,
- the transmitter of one frame: header, scrambler, outer parity, staircase parity against the previous block, inner parity and line order,
- the channel: AWGN with 5-bit LLRs on fixed seeds, and the impairments (wrong-sign bursts, erasure runs, polarity slips, loss of signal),
- a frame-level receiver: framer, inner decoder, handoff, staircase window, drain, outer decoder, consistency check, descrambler and the ``tuser`` rules,
- a floating-point inner decoder with the same algorithm, which drives the same receiver as the accuracy reference.

The component decoders solve the key equation by Berlekamp-Massey and find the roots by a search over the kept positions. A result is accepted only when its pattern reproduces the syndrome, so a decode fails exactly when no pattern of weight at most t inside the kept positions matches. The design solves both in closed form, so the two implementations share no method.

Interface
---------

The functions are declared in ``dv/model/bfec_model.h``. Bit arrays hold one bit per byte and LLRs are signed bytes, positive for a 0.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``bfec_ldpc_encode``, ``bfec_ldpc_decode``
     - one inner codeword in line order; posteriors, channel hard decisions and unsatisfied count, bit-exact with the specified arithmetic
   * - ``bfec_sc_syndrome``, ``bfec_sc_decode``, ``bfec_sc_encode``
     - component code syndrome ``{S5, S3, S1}``, error positions ascending or -1, row parity of a whole block
   * - ``bfec_outer_syndromes``, ``bfec_outer_decode``, ``bfec_outer_length``
     - ``S1``, ``S3``, ``S5``, ``S7`` of one outer codeword, error positions ascending or -1, and the register length (0 to 7) that Berlekamp-Massey reaches on the syndromes
   * - ``bfec_tx_reset``, ``bfec_tx_frame``
     - one transmitted frame as block and line bits; the previous block is kept between calls
   * - ``bfec_chan_awgn``
     - AWGN LLRs of one frame for a pre-FEC BER and a seed
   * - ``bfec_imp_apply``
     - impairments over stream positions
   * - ``bfec_rx_reset``, ``bfec_rx_config``, ``bfec_rx_exact_window``
     - receiver reset, configuration, window schedule (cycle-exact by default)
   * - ``bfec_rx_push_word``, ``bfec_rx_end_input``
     - one valid input word, end of input
   * - ``bfec_rx_frames``, ``bfec_rx_pop_frame``, ``bfec_rx_pop_beat``
     - expected output frames in order, whole or beat by beat
   * - ``bfec_rx_counter``, ``bfec_rx_state``
     - event counters (numbers fixed in the header), framer state

Channel
-------

A 0 is sent as +1 and a 1 as -1. The noise is Gaussian, from a xoshiro256** generator seeded through splitmix64 and the polar method, and the LLR is ``clamp(round(12 y), -15, 15)``. The quantizer therefore has 12 steps per unit amplitude, and a sample without noise gives +12 or -12. The noise is set so that the hard decisions of the quantized LLRs, with zero read as a 0, have the requested pre-FEC BER. A sample that rounds to zero reads as a 0, which moves the decision threshold half a step below zero, and the noise level takes that into account.

We chose the scale by running the receiver at scales 4 to 30, with 64 frames a point. Up to 16 steps the waterfall sits at the same hard-decision BER (about 1.6e-2), and at a given Es/N0 a larger scale is better, because the zero bin shrinks. At 30 steps almost every LLR saturates and the decoder fails at any BER near the waterfall. Twelve is inside the flat region with a margin to saturation.

The floating-point chain takes the same noise samples, ``12 y`` without rounding or clamping, so both chains see the same channel. Min-sum is scale-invariant, so the factor only matters for the reliability threshold, which is then in the same units in both chains.

Receiver
--------

The receiver is frame-level. It takes valid words only, because nothing in the receive path depends on gaps. The framer runs the specified state machine on each valid word once the next word has arrived. Released frames go through the inner decoder and wait in the handoff for the first codeword of the next frame, which decides the burst rule of their last codeword. The window keeps the five newest blocks and their syndromes and runs one pass per arriving block.

The window has two schedules:

- cycle-exact (the default): the issue order, decoder latency, commit decisions, stale rule, delta queues with their merge and refusal rules, replays of the retiring set and absent passes of the "Staircase window" note, cycle by cycle within each pass,
- idealized: the valid sets of the pass in parity halves, every decode committed at once.

The model applies bit flips at the commit decision, and reads syndromes through the store and its queues exactly as that note describes them. Overflowing a queue past four entries would break the refusal rule, and it is counted (``BFEC_CNT_QUEUE_OVERFLOW``), never hidden. For measurement only, ``bfec_rx_set_refusal`` can turn the refusal rule off (it is on by default, as in the design). Every candidate then commits, queues may grow to 20 entries, and the window counts the candidates that the rule would have refused, the entries past four and any delta that found no room. Nothing else in the pass changes, although longer queues write their deltas later, which can change later stale decisions.

The refusal rule is modelled as the note gives it:

- the candidates of a decision are taken in decoder order (0 to 9), also at the half boundary, where the commit order used by the stale rule differs,
- the running counts ``x`` and ``u`` include stale and refused candidates, and a bank takes at most three crossing targets per decision,
- the room of bank ``b`` is what its queue has left when the decision's inputs merge two cycles later, counting the ``n`` entries held now, less one head at the end of each cycle, with the inputs of the two decisions still in flight (``a2`` from decision ``c-2``, then ``a1`` from ``c-1``) merged as new entries,
- those inputs come from the committing decodes only, one per own delta and one per distinct crossing target,
- the crossing targets of a bank enter its queue in the order of their first delta among all candidates of the decision, committing or not.

The replay list is taken at cycle 190 of the pass, so it holds the stale codes decided before that cycle.

When the framer loses lock, or at ``bfec_rx_end_input``, the last frame is finished without a right neighbour and the window runs passes with an absent newest block until every held block has been drained.

The framer follows the rules of the specification and its settled points (the hunt resumes after the word that returned to HUNT, a slip clears the miss count, the slip test reads a zero LLR as 0 in either polarity). The model also takes these readings, which agree with the framer and output-stage notes:

- Hits are judged on the mismatch count ``c`` of the received hard decisions. A hit in polarity 0 is ``c <= T`` and in polarity 1 ``c >= 128 - T``, and PRESYNC and LOCK test the recorded or current polarity first. A window that passes both tests is therefore a hit of that polarity, and in HUNT it is a normal hit.
- When codeword 0 of the first frame after reset cannot be corrected, the counter is taken from the received header. Later frames use the previous counter plus one, across streams.

Checks
------

.. list-table::
   :header-rows: 1

   * - Target
     - Checks
   * - ``test-model-selftest``
     - field and generator polynomials (minimal polynomials, division of x^n - 1), staircase and outer round trips with 0 to t errors, beyond-t patterns either fail or give a weight-t pattern, errors in shortened-away positions refused, inner code structure and girth, inner round trips, every run of 10 or more inverted LLRs in a codeword leaves at least 8 checks unsatisfied, alignment word weight 64 and peak sidelobe 10, three transmitted frames through all three codes and the descrambler, channel BER and seeds
   * - ``test-model-rx``
     - receiver on clean streams at lane offsets 0 and 517, AWGN at 5e-3 and 1e-2, a slip inside a frame, a slip across an alignment word, bursts over whole codewords across rows, six frames of loss of signal and the relock
   * - ``test-model-window``
     - the window alone on blocks with random errors near its threshold, both schedules: after every pass each stored syndrome equals the syndrome of the stored bits, and no delta queue overflows; the shared bit of two decodes committed in one cycle at the half boundary is flipped once (even and odd passes, one and two stale decodes); a reliable bit vetoes its decodes; the ordered refusal case below, and the same errors with the refusal rule off, where pass 6 commits every decode, bank 7 holds more than four entries and no delta is lost
   * - ``test-model-galois`` (``-staircase`` and ``-outer``)
     - the galois package rebuilds both codes from the field polynomials in ``bfec_gf_pkg.sv`` and confirms both generators, then decodes random correctable and uncorrectable patterns that the model must decode identically, and checks the row codes and outer codewords of transmitted frames
   * - ``test-model-burst``
     - the burst rule: the share of codewords marked by AWGN alone at pre-FEC BER 5e-3 and 1e-2 after the receiver's inner decoding (64 frames each, at most 1%), and at 1e-2 with input scales of 14 and 16 steps (reported only); every burst of 1 to 600 saturated wrong-sign LLRs at every start position within a codeword, noise-free and at 1e-2, marks every codeword it touches when it is 10 or longer, and on the noise-free channel nothing else except beside a codeword that fails 20 checks; runs of 1 to 9 at both stream edges; ``n_burst`` 0 and 16
   * - ``test-model-perf-short``
     - 24 frames at pre-FEC BER 1e-2 through both chains, no output error
   * - ``test-model-perf-burst``
     - 24 frames at 5e-3 with a wrong-sign burst (32 to 631 LLRs) and an erasure run (100 to 999 LLRs) in every frame, no silent failure

The ordered refusal case puts single errors into rows of ``B(6)`` so that the lane-1 decodes of set 6 in the first half of pass 6 send every crossing delta to bank 7 of set 7, which no decode reads before pass 7. The own deltas go to other banks. The bits still wrong after pass 6 are therefore exactly those of the refused decodes. The expected outcome was worked out by hand from the room rule:

.. list-table::
   :header-rows: 1

   * - Decision (``τ``)
     - Rows (column of the error)
     - ``n``
     - ``a2``
     - ``a1``
     - Room
     - Refused
   * - 61
     - 200 (7), 201 (39), 202 (71), 203 (103), 204 (135)
     - 0
     - 0
     - 0
     - 4
     - 203 and 204 (``x`` 4 and 5)
   * - 62
     - 205 (167), 206 (199), 207 (295)
     - 0
     - 0
     - 3
     - 2
     - 207 (``u`` 3)
   * - 63
     - 210 (231), 211 (327)
     - 0
     - 3
     - 2
     - 1
     - 211 (``u`` 2)
   * - 64
     - 215 (263), 216 (359)
     - 3
     - 2
     - 1
     - 1
     - 216 (``u`` 2)

Pass 6 must therefore make 7 flips and 5 refusals, with no stale decode and no queue overflow, and exactly the five refused rows must still be wrong after it. Two of the refusals (rows 203 and 204) come with the queues of the banks they touch empty, and none is of the retiring set. Pass 7 decodes the refused rows again in its first half, where rooms of 4, 3, 3 and 3 take them all, so the run must end with all twelve errors corrected and no further refusal. With the refusal rule off, all twelve commit in pass 6, nine of them would have been refused, bank 7 holds more than four entries and no delta is lost.

An earlier form of this case, with nine errors, was checked to fail with the window model before it (unordered rule, two crossing targets, room reserved for every candidate of the previous decision), and with the model of that time changed to allow two crossing targets or to count the crossing targets of every candidate in the room. The current form has not been run against those variants.

``test-model-galois`` installs the Python packages pinned in ``dv/model/requirements.txt`` into a virtual environment under ``build/model``. Each half took 29 to 36 s here on a shared 8-core machine, most of it in the package's own compilation and its decoders, which take about 0.1 s per staircase pattern and 0.7 s per outer pattern. That cost sets the number of patterns (100 correctable and 60 beyond t for the staircase code, 10 and 3 for the outer code), while the self-test covers the decoders more widely.

Performance
-----------

``make perf`` runs the performance sweeps with ``build/model/bfec_perf``, using every core (``MODEL_JOBS``) in separate processes, and writes each table to ``build/model`` as well. Each point decodes 820 frames (2.0 x 10^8 payload bits) of random payload. Each process sends its own stream, with four lead-in and six run-out frames that are not counted, so that every counted frame has been decoded by all its sets. The fixed-point chain goes through the framer and the cycle-exact window. The floating-point chain is framed ideally and uses the same window. A silent failure is an output frame with ``tuser`` clear that differs from its payload.

The runs below were made with ``make perf MODEL_JOBS=2`` and the default configuration (``rel_thresh`` 24, ``n_burst`` 10) on an 8-core machine shared with other jobs. The job count sets how the frames are split into streams and seeds, so another count gives other figures from the same model. The three sweeps took 48 minutes of wall time on the loaded machine. Post-FEC BER counts every wrong payload bit of the counted frames, flagged or not. Flagged frames are those with ``tuser`` set, and a false flag is a flagged frame without a wrong bit.

.. list-table:: Waterfall, AWGN, 820 frames a point (``perf-waterfall.txt``)
   :header-rows: 1

   * - Es/N0 (dB)
     - Pre-FEC BER
     - Fixed post-FEC BER
     - Fixed flagged
     - Float post-FEC BER
     - Float flagged
   * - 3.56
     - 1.69e-2
     - 9.4e-3
     - 820
     - 2.2e-3
     - 820
   * - 3.59
     - 1.66e-2
     - 5.1e-4
     - 820
     - 7.0e-4
     - 766
   * - 3.62
     - 1.63e-2
     - 1.2e-4
     - 770
     - 9.0e-6
     - 447
   * - 3.65
     - 1.60e-2
     - 1.4e-5
     - 508
     - 2.6e-7
     - 141
   * - 3.68
     - 1.57e-2
     - 5.7e-7
     - 179
     - 0
     - 38
   * - 3.71
     - 1.54e-2
     - 5.0e-8
     - 45
     - 0
     - 18
   * - 3.74
     - 1.51e-2
     - 0
     - 14
     - 0
     - 4
   * - 3.77
     - 1.49e-2
     - 0
     - 4
     - 0
     - 0

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Result
     - Run
   * - fixed-point loss at most 0.1 dB at post-FEC BER 1e-5
     - 0.034 dB (fixed 3.653 dB, float 3.619 dB Es/N0), met
     - ``perf-waterfall.txt``
   * - post-FEC BER below 1e-6 at pre-FEC BER 1.0e-2
     - no wrong bit in 820 frames in either chain (measured pre-FEC BER 1.000e-2), met
     - ``perf-1e2.txt``
   * - no silent failure
     - none in the 11 points of the three sweeps, both chains, about 18,000 frames
     - all three

The crossings are log-linear interpolations between points 0.03 dB apart. In the failure region the BER does not fall monotonically, because most wrong bits there come from frames descrambled with a wrong multiframe counter: once codeword 0 fails, the counter is the previous one plus one, so a miscorrected counter carries on to the next frames. Those frames are all flagged. Near the waterfall many good frames are flagged as well (14 of 820 at 3.74 dB, none with a wrong bit). In a sample of 120 frames near that point, taken under the earlier burst rule, every such flag came from the consistency check, which also sees residual errors that the outer code does not cover, in the staircase parity columns.

.. list-table:: Bursts and erasures, one wrong-sign burst of 32 to 631 LLRs and one erasure run of 100 to 999 LLRs in every frame (``perf-impaired.txt``)
   :header-rows: 1

   * - Pre-FEC BER (AWGN)
     - Chain
     - Post-FEC BER
     - Flagged
     - False flags
     - Silent
   * - 5e-3
     - fixed
     - 2.3e-6
     - 50
     - 27
     - 0
   * - 5e-3
     - float
     - 1.9e-6
     - 40
     - 23
     - 0
   * - 1e-2
     - fixed
     - 3.4e-5
     - 466
     - 158
     - 0
   * - 1e-2
     - float
     - 2.8e-5
     - 438
     - 164
     - 0

No delta queue went past four entries and no stale decode fell outside a second half in any of these runs. An information bit's posterior cannot exceed 40 in magnitude, because the parity bit of every check lies in that check only and no message can exceed 12. Thresholds above 40 therefore disable the veto. Under the earlier count rule, which marked 38% of codewords at 1e-2, a run of 400 frames a point at 3.62 to 3.68 dB gave the same BER for thresholds of 64 and 40, 3 to 10% fewer wrong bits at 24 and 14 to 26% fewer at 16, with one to three vetoes per frame. With the run rule the veto acts on almost every bit, and the waterfall above has about three vetoes per frame at 3.68 dB.

``make perf-refusals`` runs ``build/model/bfec_refusals``, which sends the same AWGN frames through two receivers, one with the refusal rule and one without, and compares their outputs frame by frame. Its figures are in the staircase window note, section "Refusal".

``bfec_perf`` takes the points as pre-FEC BERs, or as Es/N0 in dB with ``-e``. Other options set the frame count (``-n``), processes (``-j``), seed (``-s``), quantizer scale (``-q``), ``rel_thresh`` (``-r``), the idealized window (``-I``), the impairments (``-i``), fixed-point only (``-F``), the limits that make it exit non-zero (``-c`` silent failures, ``-t`` post-FEC BER), and a closing ``TEST PASSED`` or ``TEST FAILED`` line for the test runner (``-P``).

What is not modelled
--------------------

- Cycle timing outside the window passes: pipeline latencies, valid gaps, the output buffer and its drops, backpressure, and latency. The testbench pairs design frames with model frames in order and skips one model frame for each drop it counts.
- The register file, interrupts and the transmit path's AXI4-Stream side (the model transmitter takes a whole payload).
- Resets in mid-traffic. ``bfec_rx_reset`` starts the receiver empty.
- A new stream whose passes overlap those of the old stream's last blocks. The model slides the old blocks out at once when lock is lost, while the design runs one absent pass every 256 cycles. If the new stream's first block arrives before the second absent pass (a relock within about a frame of the loss, possible with ``n_lock`` of 1), the design decodes sets of both streams in the same passes. They never share a code, but they share the delta queues, so stale and refused decodes can then differ from the model.
