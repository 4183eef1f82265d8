Top-level verification
======================

The top-level testbench drives ``bfec_top`` the way the equalizer would and takes its payload the way the client mapper would. Frames come from the reference model's transmitter (``dv/model``, reached over DPI). They pass through the model's AWGN channel or a noise-free channel and then through a channel-impairment injector, and are driven into ``i_llr`` in line order. An AXI4-Stream sink takes the output with programmable backpressure and checks the handshake and the framing. A scoreboard compares every output frame with the payload that was sent and with the frame the model's receiver releases for the same input. The testbench is plain SystemVerilog (``dv/tb``), one module and two packages, and also compiles under Verilator for the coverage runs.

Testbench
---------

Stimulus
~~~~~~~~

Every test has a fixed seed. The payload of each frame is drawn from a splitmix64 generator inside the testbench, so that a seed gives the same frames in every simulator. The simulator's own seed only sets the random initial state of the design. The multiframe counter starts at a value chosen by the test and counts up by one a frame, the status byte is ``0x5a``, and frame 0 carries the stream-start flag. ``bfec_tx_frame`` builds each frame, and the testbench checks one staircase code per frame (code ``(i, 7)``) for a zero syndrome, which would catch a transmitter that lost its previous block between calls.

The channel is one of:

- noise-free: LLR +15 for a 0 and -15 for a 1, the saturation of the model's channel,
- AWGN: ``bfec_chan_awgn`` at the test's pre-FEC BER, seeded per frame.

The line driver sends LLR ``1152t`` to ``1152t+1151`` of the stream as input word ``t``. The stream begins part-way through frame 0 (at a lane and word drawn from the seed, unless the test sets it), so the first alignment word the framer sees in full is frame 1's. Valid gaps follow one of these patterns:

.. list-table::
   :header-rows: 1

   * - Pattern
     - Valid words
   * - none
     - every cycle
   * - random
     - each cycle with a set probability
   * - duty
     - a fixed fraction spread evenly (an accumulator), for example 93.7% and 87.4%
   * - bursty
     - runs of 1 to 40 valid words separated by runs of 1 to 6 idle cycles

Channel-impairment injector
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The injector is a stage between the channel and the line driver. It holds a list of impairments, each a run of consecutive LLRs given by its first stream position and its length, and corrupts every LLR of the run as the frames pass. A run can last many input words and cross codeword, word and frame boundaries.

.. list-table::
   :header-rows: 1

   * - Impairment
     - Effect on each LLR of the run
   * - wrong-sign burst
     - saturated LLR of the wrong sign (-16 for a 0, +15 for a 1)
   * - erasure run
     - 0
   * - polarity slip
     - negated (-16 becomes +15) from the slip to the slip-back
   * - loss of signal
     - 0, over whole words and frames
   * - position list
     - wrong-sign saturated LLR on listed line positions of one inner codeword (one information circulant, for example)
   * - weak codeword
     - the whole inner codeword at magnitude 1, with the signs of a valid codeword that differs from the sent one in listed information bits

The weak codeword is how we put isolated errors past the inner decoder. Flipping an information bit together with the two parity bits of its checks gives another codeword, so the inner decoder keeps the error, and magnitude 1 keeps every bit of the codeword unreliable whatever the threshold.

The method follows the fault-injection chapters of two reports on fault-tolerant networks-on-chip, where a dedicated injection stage is placed on the data path between the traffic source and the unit under test and forces a group of consecutive bits for a programmed number of cycles: "Méthode de reconfiguration dynamique pour un réseau-sur-puce tolérant aux fautes" (École Polytechnique de Montréal, 2011), section 4.1 "Injection de fautes" and section 4.3.1 "Scénarios d'injection des fautes", and "Provimento de tolerância a faltas em redes-em-chip" (Universidade do Vale do Itajaí, 2010), section 2.3.3 "Estratégias para prover tolerância a faltas em redes-em-chip". Only the method is taken from them.

Output sink
~~~~~~~~~~~

``i_rx_tready`` is high every cycle, high with a set probability, or low one cycle in eight (cycle number 7 modulo 8). The sink checks every cycle that a beat offered without ``tready`` is offered again unchanged, and checks the framing of every accepted beat:

- a frame is exactly 239 beats with ``tlast`` on the last one only,
- ``tkeep`` is all ones, except on the last beat where it is 48 ones from bit 0,
- bits 1023..384 of the last beat are zero,
- no accepted beat, and no ``tuser`` on a ``tlast`` beat, holds an unknown bit.

The same handshake rules are also written as concurrent assertions in the testbench module.

Scoreboard
~~~~~~~~~~

Before a run we work out which frames the framer will release, by walking its states over the alignment word of every frame. HUNT takes the first clean word from frame 1 on (frame 0 when the stream starts on a frame boundary), ``N_LOCK`` clean words in a row lock, and the frame whose word completed the lock is the first released. In LOCK every frame is released except the one that meets the ``N_LOSS``-th miss in a row, and any impairment over an alignment word counts as a miss. A relock after a loss follows the same rule, so a loss ending inside frame ``e`` must be followed by frame ``e+2`` at the output.

Each output frame is matched by content against the frames still pending, in order:

- An unflagged frame (``tuser`` clear) must equal a pending payload exactly. One that equals an earlier frame is a duplicate or out of order, and one that equals none is an error.
- A flagged frame is placed at the pending frame it is closest to, or at the next one when it is closer to none (loss-of-signal garbage, for example).
- Pending frames passed over are errors, unless the test allows output-buffer drops, in which case they are counted as drops. A drop within 12 frames of lock is an error, because the buffer cannot fill that early.
- A frame the framer cannot be locked on must not come out, and every frame the framer is locked on must come out by the end of the test.
- A flagged frame is an error unless the frame or a neighbour carries an impairment that the test does not require to be corrected, the channel is noisy enough that the test allows flags, or the frame is the first of a stream on a noisy channel.

So a noise-free test, and any impairment marked as recoverable, requires every frame to come out correct and unflagged.

The model's frame-level receiver (``bfec_rx_push_word``, ``bfec_rx_pop_frame``) is fed every valid word the design gets, with the default configuration. It has no output buffer, so its frames are paired with the design's in order, skipping one model frame for each drop the scoreboard counted. Every pair must agree on ``tuser`` and on every payload bit, and on the multiframe counter when neither is flagged. At the end of a run the model is flushed, and a design frame without a model frame is an error.

Watchdog, reset and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run fails when no beat is accepted for a set number of cycles (8,000 by default, more where the test stops the input for long). The design starts from a random state of every flop below ``bfec_top``, and reset is held for 8 cycles. Assertions are on. Latency is counted from the clock edge that samples a frame's last input word to the edge that accepts its ``tlast`` beat, and every run reports its minimum, mean and maximum.

A test prints ``TEST PASSED`` only when its checks all held, at least one check ran, and the watchdog did not fire.

Tests
-----

Each case is a make target ``test-top-<case>``. The long throughput runs use ``TOP_LONG_FRAMES`` frames, 40 in the suite. The 100+ frame runs of the requirements are ``make test-top-full-rate test-top-bp-full test-top-bp-937 TOP_LONG_FRAMES=110``. Unless a case says otherwise, input valid has no gaps, ``tready`` is always high and the channel is noise-free.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Case
     - Drives
     - Checks
   * - ``noise-free``
     - 12 frames
     - every frame from lock on out once, in order, correct and unflagged
   * - ``awgn-1e3``, ``awgn-5e3``
     - 10 frames, AWGN at pre-FEC BER 1e-3 and 5e-3
     - every frame correct and unflagged
   * - ``awgn-1e2``
     - 10 frames, AWGN at 1e-2
     - no unflagged frame differs from its payload, none lost or repeated, flags counted
   * - ``gaps-random``
     - 10 frames, AWGN 1e-3, valid 70% at random, ``tready`` 80% at random
     - as ``awgn-1e3``
   * - ``full-rate``
     - long run, AWGN 5e-3
     - no frame lost, every frame correct, latency at most 1,800 cycles for every frame
   * - ``bp-full``
     - long run, ``tready`` low one cycle in eight
     - drops are whole frames, none within 12 frames of lock, every other frame correct; reports the first dropped frame and the count
   * - ``bp-937``
     - long run, valid 93.7% (duty), ``tready`` low one cycle in eight
     - no frame lost
   * - ``duty-874``
     - 12 frames, AWGN 5e-3, valid 87.4% (duty), ``tready`` low one cycle in eight
     - no frame lost, every frame correct
   * - ``pass-budget``
     - 16 frames, AWGN 1e-2
     - no frame lost, no unflagged frame wrong, latency at most 1,800 cycles
   * - ``gap-invariance``
     - 10 frames at AWGN 1e-2, run twice from reset, without gaps and with bursty gaps
     - both runs give the same output frames and flags
   * - ``slip``
     - a slip and slip-back two codewords apart inside frame 5, a slip late in frame 8 with its slip-back late in frame 9 (across an alignment word), an 80-word slip inside frame 12
     - the first two frames recovered, no unflagged frame wrong
   * - ``burst-rows``
     - wrong-sign bursts covering a whole codeword and crossing a block row, once inside an input word and once across one
     - every frame recovered
   * - ``los-relock``
     - six frames of loss of signal from word 100 of frame 5
     - frames up to the loss out, then none until relock exactly three frames after the loss ends, no unflagged frame wrong
   * - ``crossing-decodes``
     - weak codewords leaving four errors in row 0 (columns 511, 260, 270, 280) and row 5 (columns 300, 290, 310, 320) of frames 5 and 8, so that a row code and a column code both correct the shared bit in one pass, at the half boundary (column 511) and inside a half (payload column 300), for both parities of the set index
     - every frame recovered
   * - ``align-like``
     - the same payload every frame but for a frame number, with copies of the alignment word and its scrambled image for frame 0 at codeword 200; the stream starts ahead of the image
     - the framer hunts the image, misses it a frame later and locks on the true word at frame 3; every frame from there on correct
   * - ``los-midframe``
     - loss of signal from word 200 of frame 4 to word 72 of frame 6, loss over rows 508 to 511 of frame 10
     - lock held, no unflagged frame wrong, frames away from the loss correct
   * - ``outer-burst``
     - four wrong-sign or erasure bursts of 4 to 28 rows, each inside one outer codeword
     - no unflagged frame wrong
   * - ``circulant-bursts``
     - wrong-sign bursts ending on LLR ``288c+32m-1`` for ``m`` = 1 to 8, with ``c`` the first and the last codeword of an input word, one across the boundary of frames 20 and 21, and a slip-back at ``288c+96``
     - every frame recovered
   * - ``first-codeword-burst``
     - wrong-sign burst over exactly codeword 0 of frame 6 in LOCK
     - no slip taken, every frame recovered
   * - ``circulant-burst``
     - saturated wrong sign on the 32 LLRs of information circulant 3 of codeword 501
     - every frame recovered
   * - ``start-field-burst``
     - wrong sign on the 16 LLRs of the stream-start field of frame 6, and a whole inverted row in frame 5, which only set 6 can correct
     - every frame recovered, so set 6 was decoded and no stream start was read
   * - ``row-burst``
     - both codewords of row 250 of frame 6 inverted
     - every frame recovered
   * - ``counters``
     - 8 frames
     - frame, drop, flip and lock counters over APB

The design-review findings are covered as follows: 1 by ``full-rate``, ``bp-full`` and ``bp-937``, 2 by ``los-midframe`` and ``outer-burst``, 3 by ``circulant-bursts``, 4 by ``align-like``, 5 by ``pass-budget``, 6 by ``los-relock``, 7 by the latency check of ``full-rate``, 11 by ``crossing-decodes`` and 12 by ``gap-invariance``.

Cover points
------------

The covergroups of the testbench module are sampled as follows.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_run``
     - once a run
     - gap pattern (4), ``tready`` pattern (3), lane of the frame boundary (lane 0, 1..127, 128..1024, 1025..1151 where the alignment word is split over two words)
   * - ``cg_impairment``
     - once per impairment
     - kind (6) crossed with placement (inside a codeword, across codewords, across words, across frames, over an alignment word), and the circulant boundary a wrong-sign burst or slip ends on (none, 1 to 8)
   * - ``cg_beat``
     - every accepted beat
     - beat waited for ``tready`` crossed with ``tlast``
   * - ``cg_frame``
     - every output frame
     - ``tuser``, first frame after a drop

Running
-------

``make test-top-<case>`` builds the reference model library and runs one case, with its log in ``build/logs/top-<case>.log``. ``make test`` runs them with every other test. A run ends with a summary: frames built, words and gap cycles driven, frames out, flagged and dropped (with the first dropped frame), beats and stalled cycles, frames compared with the model, the latency figures, and the impairments applied. For a debug run, the plusargs ``+frames=N`` and ``+watchdog=N`` override a case's frame count and watchdog limit.

Results
-------

We ran the 24 cases on the integrated design with four runs in parallel on a shared eight-core machine. The design was still changing during the run, so the table is a snapshot. On a quiet machine the simulator runs the full design at about 700 cycles a second (``row-burst``, about 4,700 cycles, took 10 s with compilation), and at about a fifth of that with the machine fully loaded, which is when the times below were taken.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 58

   * - Case
     - Result
     - Time (s)
     - Note
   * - ``noise-free``
     - pass
     - 128
     - latency 1,638 cycles
   * - ``awgn-1e3``, ``awgn-5e3``, ``awgn-1e2``
     - pass
     - 51 to 60
     - no frame flagged
   * - ``gaps-random``
     - pass
     - 125
     -
   * - ``full-rate``
     - pass
     - 178
     - 38 frames, latency 1,638 cycles for every frame
   * - ``bp-full``
     - pass
     - 103
     - first drop at frame 16, 14 frames after lock
   * - ``bp-937``
     - pass
     - 151
     - 38 frames, no loss
   * - ``duty-874``, ``pass-budget``, ``gap-invariance``
     - pass
     - 95 to 163
     -
   * - ``slip``, ``burst-rows``, ``crossing-decodes``, ``align-like``
     - pass
     - 51 to 93
     -
   * - ``los-relock``
     - fail
     - 139
     - frame 4, just before the loss, is flagged by the design and not by the model, and flagged frame 5 differs from the model in 1 payload bit
   * - ``los-midframe``
     - fail
     - 133
     - flagged frames 4 and 6 each differ from the model in 2 payload bits
   * - ``outer-burst``, ``circulant-bursts``
     - pass
     - 93 to 149
     -
   * - ``first-codeword-burst``, ``circulant-burst``, ``start-field-burst``, ``row-burst``
     - pass
     - 65 to 81
     -
   * - ``counters``
     - fail
     - 63
     - the register map is not in the interface specification

With ``TOP_LONG_FRAMES=110`` (three runs in parallel), ``full-rate`` released 108 frames, all correct, each with a latency of 1,638 cycles, ``bp-937`` released 108 frames with no loss, and ``bp-full`` released 101 frames and dropped 7 whole frames, the first at frame 16. Each took 80 to 88 s.

Not checked yet
---------------

- The counters are read over APB, and the register map is not in the interface specification yet. ``counters`` therefore fails, and the checks that need a counter (flips on noise-free input, drops counted, counters identical with and without gaps) wait for it.
