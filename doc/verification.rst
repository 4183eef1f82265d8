Top-level verification
======================

The top-level testbench drives ``bfec_top`` the way the equalizer would, takes its payload the way the client mapper would and programs it over APB the way software would. Frames come from the reference model's transmitter (``dv/model``, reached over DPI), or in the loopback cases from the design's own transmit path. They pass through the model's AWGN channel or a noise-free channel and then through a channel-impairment injector, and are driven into ``i_llr`` in line order. An AXI4-Stream sink takes the output with programmable backpressure and checks the handshake and the framing. A scoreboard compares every output frame with the payload that was sent and with the frame the model's receiver releases for the same input. The testbench is plain SystemVerilog (``dv/tb``), one module and two packages, and also compiles under Verilator for the coverage runs. A small C wrapper of the model (``dv/tb/bfec_tb.c``) holds each frame and passes it over DPI one payload word, line word or output beat per call. Verilator expands an array argument element by element, and whole-frame arguments had made the testbench too large to compile.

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
   * - edges
     - 100 to 400 idle cycles before each of five words of every frame: the last two words before the word that holds the frame's first LLR, that word, and the two after it

In an idle cycle the bus keeps the last word driven, unless the test asks for garbage. Then every idle cycle carries a new word, half of them random LLRs and half decoys that hold the alignment word and clean header zero bits after it, in either polarity, at the lane of the stream's own frame boundary or at a random lane. A design that took such a word, or that paired a valid word with the bus contents of the cycle before it instead of the last valid word, would lose lock or corrupt data, while a bus that keeps the last word hides the second fault.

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

Before a run we work out which frames the framer will release, by walking its states over the alignment word of every frame. HUNT takes the first clean word from frame 1 on (frame 0 when the stream starts on a frame boundary), ``N_LOCK`` clean words in a row lock, and the frame whose word completed the lock is the first released. In LOCK every frame is released except the one that meets the ``N_LOSS``-th miss in a row, and any impairment over an alignment word counts as a miss. The walk does not model the hunt's check of the zero bits of the header, so no test places an impairment over them in a frame that the hunt meets. A relock after a loss follows the same rule, so a loss ending inside frame ``e`` must be followed by frame ``e+2`` at the output.

Each output frame is matched by content against the frames still pending, in order:

- An unflagged frame (``tuser`` clear) must equal a pending payload exactly. One that equals an earlier frame is a duplicate or out of order, and one that equals none is an error.
- A flagged frame is placed at the pending frame it is closest to, or at the next one when it is closer to none (loss-of-signal garbage, for example).
- Pending frames passed over are errors, unless the test allows output-buffer drops, in which case they are counted as drops. A drop within 12 frames of lock is an error, because the buffer cannot fill that early.
- A frame the framer cannot be locked on must not come out, and every frame the framer is locked on must come out by the end of the test.
- A flagged frame is an error unless the frame or a neighbour carries an impairment that the test does not require to be corrected, the channel is noisy enough that the test allows flags, or the frame is the first of a stream on a noisy channel.

So a noise-free test, and any impairment marked as recoverable, requires every frame to come out correct and unflagged.

The model's frame-level receiver (``bfec_rx_push_word``, ``bfec_rx_pop_frame``) is fed every valid word the design gets, with the default configuration. Where a case needs it, the testbench also notes after every word the model's corrections frame by frame: the inner corrections of each frame as it enters the handoff, the staircase flips of the pass run at that step, and the outer corrections of each frame as it leaves. It has no output buffer, so its frames are paired with the design's in order, skipping one model frame for each drop the scoreboard counted. Every pair must agree on ``tuser`` and on every payload bit, and on the multiframe counter when neither is flagged. At the end of a run the model is flushed, and a design frame without a model frame is an error.

A frame that the framer walk expects but the design never releases is an error, and the model's frame for it is skipped in the pairing, so that one missing frame does not shift every later pair. A frame lost in a reset of the receive path (below) must not come out at all.

Register port
~~~~~~~~~~~~~

An APB4 master in the testbench module runs transfers from a queue, back to back when several are queued. Tests reach it through tasks that read, write, expect a value or expect a refusal. It drives the bus on the falling clock edge, so that a transfer lands in a known cycle relative to the stimulus. It holds the access phase until ``PREADY`` is high and returns ``PRDATA`` and ``PSLVERR``, and more than 16 wait states out of reset is an error. A transfer can also be queued to start in the first cycle after reset, or with its setup phase in the last reset cycle. Register offsets, reset values and writable bits are typed into ``bfec_tb_pkg`` from the register tables of the interface specification.

Counters are compared once the input has ended and the output has been idle for 1,500 cycles, so every event has reached its counter. A counter read under traffic is placed in the middle of an output packet, at least 60 beats away from any ``tlast``, where the count of frames seen at the port is unambiguous.

Transmit side and loopback
~~~~~~~~~~~~~~~~~~~~~~~~~~

In the loopback cases an AXI4-Stream master offers each frame's payload to the transmit port as 239 beats, holds every beat until it is taken, and leaves out a beat at a set rate. A test can send a frame's packet short, and then the frame's payload past its last beat is zero, or long, with filler beats after beat 238 that the transmit path must drop. The first packet is already offered before ``TX_EN`` is set, so a beat taken too early would show. Line words are taken with ``i_line_ready`` high at a set rate. Every 256 line words form a frame, which must equal bit for bit the line that ``bfec_tx_frame`` gives for the same payload, status byte, multiframe counter (0 at each stream start) and stream-start flag. The line frame then goes through the channel and the injector into ``i_llr`` like any other, one frame behind the line.

In every cycle with ``i_rst_n`` low or ``TX_EN`` clear, ``o_tx_tready`` and ``o_line_valid`` must be low, and in the cases without the transmit path they must stay low throughout. When ``TX_EN`` is cleared in the middle of a packet, the source drops that packet and starts the next frame's packet once ``TX_EN`` is set again. The frames not fully sent on the line are then expected never to come out, and the receiver is given only whole line frames, because a frame cut short on the line is a loss of signal to it, which the loss cases cover.

Resets and enables
~~~~~~~~~~~~~~~~~~

Reset is driven by the per-cycle process, and every case drives its first LLR word in the first cycle after reset. When a case resets the design in mid-traffic, the old stream's scoreboard is closed with the frames not yet out counted as lost. A new stream, model instance and sink then take over before reset ends.

Clearing ``RX_EN`` is a ``CTRL`` write whose completion the master passes to the stimulus in its access phase. From the cycle in which the new value applies, the sink accepts only the beat that was already offered and one closing beat (``tlast`` and ``tuser`` set, ``tkeep`` all ones, zero data), words are no longer given to the model, and frames still in the receive path are marked lost. Setting ``RX_EN`` again is timed so that the word in the first cycle it applies carries the start of a frame. A new model instance takes the words from there on, and the framer walk restarts the hunt at that frame.

The reset cases (``rx-disable``, ``reset-midtraffic`` and ``reset-one-cycle``) drive decoy words in the cycles whose word the port must drop: every cycle with ``i_rst_n`` low, and the cycles before ``RX_EN`` applies again, the access phase of its write included. A decoy is valid and holds the alignment word at lane 0 on a noise-free zero background. A decoy that the design took would start a hunt ahead of the real stream, miss 256 words later and delay the lock by one frame. The case therefore checks the lock frame against the word of the first cycle after the reset, which must be taken, and checks that the last decoy went in the cycle before. A case can also leave the first cycle after a reset, or the first cycle in which ``RX_EN`` applies again, idle, with ``i_llr_valid`` low and a decoy on the bus (``reset-gap``, ``rx-enable-gap``). The alignment word then goes in one cycle later, and the lock frame is checked against that cycle.

In the transmit cases ``o_tx_tready`` and ``o_line_valid`` must be low in every cycle unless ``TX_EN`` was set in that cycle and in the one before, so they can rise two cycles after the access phase of the write that sets it at the earliest.

Watchdog, reset and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run fails when no beat is accepted for a set number of cycles (8,000 by default, more where the test stops the input for long). The design starts from a random state of every flop below ``bfec_top``, except in ``x-start``, which runs in four states with every flop and RAM word unknown. Reset is held for 8 cycles. Assertions are on. Besides the handshake assertions of the sink, four concurrent assertions watch the register port and reset:

- ``PREADY`` is high exactly in the cycle after a setup phase, with ``i_rst_n`` high in both cycles,
- ``PRDATA`` and ``PSLVERR`` are known whenever ``PREADY`` is high,
- ``o_irq`` is never unknown once reset has reached every flop,
- in a cycle after one with ``i_rst_n`` low, ``o_rx_tvalid``, ``o_tx_tready``, ``o_line_valid``, ``PREADY`` and ``o_irq`` are low.

Latency is counted from the clock edge that samples a frame's last input word to the edge that accepts its ``tlast`` beat, and every run reports its minimum, mean and maximum.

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
   * - ``awgn-1e3``
     - 10 frames, AWGN at pre-FEC BER 1e-3
     - every frame correct and unflagged
   * - ``awgn-5e3``
     - 10 frames, AWGN at pre-FEC BER 5e-3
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
   * - ``gaps-one-cycle``
     - 10 frames, AWGN 5e-3, valid every second cycle (duty 50%), garbage in every idle cycle
     - every frame correct, and every correction, lock, loss and slip counter equal to the model's
   * - ``gaps-edges``
     - 10 frames, AWGN 5e-3, edge gaps with garbage, frame boundary at lane 652
     - as ``gaps-one-cycle``
   * - ``gaps-edges-split``
     - as ``gaps-edges`` with the frame boundary at lane 1100, so that a gap separates the two words of the alignment word
     - as ``gaps-one-cycle``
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
     - the framer refuses the image, which the zero bits of the header do not follow, and locks on the true word at frame 2; every frame from there on correct
   * - ``erasure-places``
     - 10 frames with recoverable impairments: zero runs inside codeword 100 of frame 3, over codewords 401 and 402 of frame 4, from bit 40 of frame 5's alignment word and from codeword 1022 of frame 7 into frame 8's alignment word, a loss of signal over exactly word 180 of frame 4, and a slip with its slip-back 120 LLRs later inside codeword 300 of frame 6
     - every frame recovered, each impairment injected, and after 1,500 idle cycles every receive counter equal to the model's or to the AXI port, no counter discontinuity or transmit length error, some inner correction or staircase flip, ``RX_STATE`` locked and ``RX_HEADER`` holding the last frame's counter
   * - ``listed-errors``
     - 10 frames: wrong sign on line positions 5, 77 and 230 of codeword 333 of frame 3 and on alignment-word bits 3, 60 and 100 of frame 5, and codeword 0 of frame 7 received as a weak codeword with information bits 20, 90 and 200 flipped
     - as ``erasure-places``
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
     - 10 frames with a slip over exactly frames 4 and 5 and the client stalled for 700 cycles after the second frame out, with a BER window of 4 frames. Then 6 frames at AWGN 1e-2, twice from reset, without and with bursty gaps
     - noise-free run: no inner, staircase or outer correction, veto, refusal, stale or unreplayed decode or check failure, frames out, flagged and dropped as seen at the AXI port, one lock, no loss, two slips, no counter discontinuity, and ``RX_STATE``, ``RX_HEADER``, ``BER_STATUS``, ``BER_COUNT`` and ``IRQ_STATUS`` as the run implies. AWGN runs: every counter equal to the model's receiver or to the AXI port, and identical without and with gaps
   * - ``apb-access``
     - 10 frames. Every register read back to back from the first cycle after reset, accesses under traffic, then a read whose access phase is the first cycle after a second reset
     - reset values with no wait state, a read right after a write sees it, byte strobes, refused accesses (unmapped, misaligned, read-only) with ``PSLVERR``, zero data and no effect, write-one-to-clear, ``CNT_FRAME_OUT`` in mid-packet before and after a clear, one wait state over the end of reset
   * - ``rx-disable``
     - 18 frames, ``tready`` low one cycle in eight. ``RX_EN`` cleared in frame 10 in the middle of an output packet with a beat waiting, and set again so that the word holding the start of frame 12 goes in the first cycle it applies
     - the waiting beat and one closing beat, then nothing until relock, ``RX_STATE`` clear meanwhile, lock on frame 13, every frame after relock correct
   * - ``rx-abort``
     - as ``rx-disable`` with ``tready`` high, except 16 cycles low from the cycle before the ``CTRL`` write is set up, so that ``RX_EN`` falls while the output stage holds a beat of a packet and stays stalled after it
     - as ``rx-disable``, and the stall covers the cycle ``RX_EN`` falls with a beat waiting in it
   * - ``reset-midtraffic``
     - 12 frames, ``i_rst_n`` low for 8 cycles in the middle of an output packet with decoys in every reset cycle, then a new stream with frame 0 at lane 0 of the word in the first cycle after reset
     - frames out before the reset correct, ``o_rx_tvalid`` low from the cycle after the first reset cycle up to the first cycle after reset, every register at its reset value in reads back to back from the first cycle after it, lock on frame 1 of the new stream, every frame from there on correct
   * - ``reset-one-cycle``
     - as ``reset-midtraffic`` with ``i_rst_n`` low for a single cycle
     - as ``reset-midtraffic``
   * - ``reset-gap``
     - as ``reset-one-cycle``, with the first cycle after the power-up reset and after the reset in mid-traffic idle and a decoy on the bus
     - as ``reset-midtraffic``, with the alignment word of frame 0 in the second cycle after reset
   * - ``rx-enable-gap``
     - as ``rx-disable``, with the first cycle of ``RX_EN`` set again idle and a decoy on the bus, frame boundary at lane 452
     - as ``rx-disable``, with the alignment word of frame 12 in the second cycle of ``RX_EN`` set
   * - ``irq-loss``
     - 14 frames, loss of signal over exactly frames 5 to 8, ``IRQ_ENABLE.LOSS`` set
     - ``o_irq`` low until the missed alignment word of frame 8 and high within 64 cycles of it, then cleared in the cycle after a write of 1 with the byte strobe and not by other writes. Relock on frame 10 sets ``LOCK``, which raises ``o_irq`` only once enabled. At every ``IRQ_STATUS`` read ``o_irq`` equals the enabled status bits
   * - ``loopback``
     - 12 frames through the transmit path, payload beats offered 90% of cycles, ``i_line_ready`` high 95%
     - every line frame bit-exact with the model's transmitter, ``o_tx_tready`` low until ``TX_EN`` applies, every received frame correct, ``RX_HEADER`` holding the last frame's counter
   * - ``loopback-awgn``
     - 10 frames through the transmit path, AWGN 5e-3
     - as ``loopback``
   * - ``tx-restart``
     - 14 frames through the transmit path, ``TX_EN`` cleared once frame 5 has left on the line, and set again
     - frame 6 opens a new stream (start field set, counter 0), the receiver stays locked, every frame correct
   * - ``tx-cut``
     - 14 frames through the transmit path, ``TX_EN`` cleared at beat 100 or later of frame 6's packet with a line frame part-way out, and set again
     - the frames not fully sent are abandoned, frame 7 opens a new stream (start field set, counter 0) from its first beat, the receiver stays locked, every frame it gets is correct
   * - ``tx-counters``
     - 12 frames through the transmit path, payload beats offered 90% of cycles, ``i_line_ready`` high 95%. The packets of frames 3, 4 and 7 are short (1, 238 and 120 beats) and those of frames 6 and 9 long (240 and 300 beats), ``IRQ_ENABLE.TX_LEN`` set
     - every line frame bit-exact with the model's transmitter for the padded or cut payload, every received frame correct, ``o_irq`` low until the first short packet is offered and high by the end, ``CNT_TX_FRAME`` equal to the line frames taken, ``CNT_TX_SHORT`` and ``CNT_TX_LONG`` equal to the packets sent short and long and ``CNT_TX_LEN_ERR`` to their sum, ``IRQ_STATUS.TX_LEN`` set and cleared by a write of 1, and a clear of ``CNT_TX_SHORT`` leaving the other two
   * - ``tx-reset``
     - 10 frames through the transmit path, ``i_rst_n`` low for 8 cycles at beat 100 or later of frame 5's packet with a line frame part-way out, then ``TX_STATUS`` and ``CTRL`` written from the first cycle after reset and a new stream
     - ``o_tx_tready`` and ``o_line_valid`` low from the first reset cycle until two cycles after ``TX_EN`` applies, every line frame of the new stream bit-exact with the model's transmitter, every received frame correct
   * - ``tx-align-like``
     - ``align-like`` through the transmit path, the receiver starting at word 10 of frame 0
     - lock on frame 3 after the false hunt, every frame correct
   * - ``ber-step``
     - 18 frames, AWGN at 1e-3, and at 1e-2 from the eighth frame after the lock frame on, a BER window of 4 frames, ``BER_STATUS``, ``BER_COUNT`` and ``BER_STATUS`` read as each window completes
     - every window's ``BER_COUNT`` at least the inner corrections the model made in its own four frames and at most that plus the model's staircase flips and outer corrections of those frames and the eight before, so the third window, which starts with the step, reads more than four times the second. ``BER_STATUS`` advancing by one window at a time with K = 2
   * - ``x-start``
     - 6 frames, every flop and RAM word of the design starting unknown
     - a control output unknown before the first clock edge, which shows the four-state start, and ``o_rx_tvalid``, ``o_rx_tlast``, ``o_rx_tuser``, ``o_tx_tready``, ``o_line_valid``, ``PREADY``, ``PSLVERR`` and ``o_irq`` known in every cycle after reset, every frame from lock on correct

The gap cases that came before ``gaps-one-cycle`` keep the last word on the bus during a gap, so an input register that loads every cycle reloads that word there and a fault in what reads it stays hidden. We checked the new cases against two such faults on copies of the testbench and model, never on the design:

- the framer pairs each valid word with the bus contents of the cycle before it instead of the last valid word (the model's framer changed so): ``gaps-one-cycle``, ``gaps-edges`` and ``gaps-edges-split`` fail, while ``gaps-random``, ``gap-invariance`` and ``duty-874`` pass,
- ``i_llr_valid`` is taken as set in the first cycle after a receive reset (forced at the port): ``reset-gap`` and ``rx-enable-gap`` fail with the lock one frame late, while ``reset-one-cycle`` and ``rx-disable`` pass.

``erasure-places`` and ``listed-errors`` were each run once against a copy of the model with one planted fault, and both failed on the counter comparison:

- a zero LLR taken as a 1 by the channel hard decision of the inner decoder: ``erasure-places`` fails with ``CNT_INNER_CORR`` at 4 against 2,078 from the model,
- a codeword that meets every check of the inner code marked reliable whatever its magnitudes: ``listed-errors`` fails with ``CNT_SC_FLIPS``, ``CNT_OUTER_CORR`` and ``CNT_VETO`` at 10, 0 and 0 against 7, 3 and 16. The outer code still corrects what the veto left in place, so the frames alone would not show this fault.

The design-review findings are covered as follows: 1 by ``full-rate``, ``bp-full`` and ``bp-937``, 2 by ``los-midframe`` and ``outer-burst``, 3 by ``circulant-bursts``, 4 by ``align-like`` and ``tx-align-like``, 5 by ``pass-budget``, 6 by ``los-relock``, 7 by the latency check of ``full-rate``, 8 by ``tx-restart`` and ``tx-cut``, 11 by ``crossing-decodes`` and 12 by ``gap-invariance`` and the AWGN runs of ``counters``.

Window cases
------------

The window bench (``dv/units/window``, described in the staircase window note) also runs the cases below, which reset the window alone and cover the review of its queue input stage. Each is a make target ``test-window-<case>``. Their expected drains and event counts come from the model's window (``bfec_window_push`` with the exact pass schedule), reached over DPI through ``dv/units/window/tb_window.c``. Every drained block is compared with the model's bit for bit, with its row-code syndromes and ``chk_skip``, and the event totals are compared at the end. Where a case also names outcomes per decode, those follow from the rules of the window note and are checked against the design through the commit stage's candidate bits.

A reset case cuts the stream with ``i_rst_n`` low for exactly one cycle, in place of a row pair of the block that is arriving. In that cycle every input port carries a transfer (a block start, a done, an end of stream, two row syndromes, a tile row and a column group, all with random contents), and none of them may be taken. The cycle after it must show ``o_drain_valid`` low and every event port at zero. The blocks that left the window before the reset, and the rows of a block cut in mid-drain, are compared with a model run over the blocks before the cut. The event totals up to the start of the pass that the reset cuts are compared with the same run. Everything after the reset is compared with a second model run started fresh on the new stream. A case fails when the reset cycle does not hold the state it is meant to hit, which the bench reads from the assertion module bound into the window. These cases start from a random state of every flop of the window.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Case
     - Drives
     - Checks
   * - ``reset-midpass``
     - seven blocks with 200 random errors each, reset at τ = 60 of pass 6 while lane 1 decodes set 6, then a new stream of six blocks 40 cycles later
     - at least one delta entry pending in a queue or its input stage during the reset cycle, all drains and events as the model
   * - ``reset-commit``
     - six blocks with 150 random errors each and two more errors in each of rows 0 to 2 of block 5, reset at τ = 123 of pass 5, the decision of codes ``(5, 0)`` to ``(5, 2)``, then a new stream whose first block has the header start flag, two cycles after the reset
     - a committing decision in the reset cycle, all drains and events as the model
   * - ``reset-newblock``
     - seven blocks with 200 random errors each, reset at τ = 5 of pass 6, inside the column transfer of block 6 into the slot that block 7's row syndromes share, then the next block of the same transmitted stream, without a start mark, in the first cycle after the reset
     - the new block is taken in that cycle and drained with ``chk_skip`` set, all drains and events as the model
   * - ``stale-edges``
     - the five pairs ``(4, k)`` and ``(3, x)`` that share ``B(3)[x][k]`` at each edge of the tracker's checks: ``(4, 432)`` decided at 107 against ``(3, 40)`` read at 110, ``(4, 420)`` at 105 against ``(3, 25)`` at 107, ``(4, 428)`` at 106 against ``(3, 26)`` at 107, ``(4, 507)`` at 122 and ``(4, 510)`` at 123 against ``(3, 5)`` and ``(3, 6)`` decided at 124. Three more errors in each row ``x`` of ``B(3)`` make ``(3, x)`` fail in pass 3, and codes of set 4 fix them early in pass 4
     - every ``(3, x)`` stale in pass 4, every shared bit flipped once (20 flips), drains equal to the transmitted blocks and to the model
   * - ``refuse-empty``
     - errors at ``B(4)[0][1]``, ``[0][33]``, ``[0][65]`` and ``B(4)[1][97]``, four crossing targets in bank 1 in one decision with every queue empty
     - ``(4, 0)`` commits and ``(4, 1)`` is refused at decision 21 of pass 4 and commits in pass 5, one refusal, drains equal to the transmitted blocks and to the model
   * - ``refuse-leader``
     - decision 23 of pass 4: ``(4, 10)`` with three targets in bank 3, ``(4, 11)`` with a fourth there and the first delta for ``(5, 40)``, ``(4, 12)`` with a second delta for ``(5, 40)``. Decision 25: the mirror, with ``(4, 21)`` leading ``(5, 41)`` and ``(4, 22)`` refused
     - the refused decodes ``(4, 11)`` and ``(4, 22)`` leave no trace and commit in pass 5, the committing member's delta reaches ``(5, 40)`` and ``(5, 41)`` alone, 12 flips and two refusals, drains equal to the transmitted blocks and to the model
   * - ``refuse-five``
     - decision 41 of pass 4 with every queue empty gives bank 4 five inputs: the own deltas of ``(2, 100)`` on lane 0 and ``(4, 100)`` on lane 1 and three crossing targets of ``(4, 100)``. Blockers keep ``(2, 100)`` from correcting its row of ``B(2)`` before pass 4
     - ``(2, 100)`` commits and ``(4, 100)`` is refused, then commits in pass 5, no queue holds more than four entries, 10 flips and one refusal, drains equal to the transmitted blocks and to the model
   * - ``pressure-random``
     - ten blocks whose errors lie in random rows of two windows of 60 rows, in the columns of bank 7 for one and bank 20 for the other
     - the cover point ``c_full_queue_in_flight`` hit, refusals (465 with seed 22), flips and drains as the model

Some effects of a reset are not checked by these cases:

- The event ports in the reset cycle itself, which still show the decisions of the cycle before. The bench samples nothing in that cycle.
- A row syndrome held in a bank's one-entry register at the reset. In ``reset-newblock`` a leaked row would land in the slot of the new stream's first block, whose set is never decoded. The drained row-code syndromes of that block are compared with the model, but they show the leak only if the store adds a later row write to the entry rather than replacing it.

Every window case also runs the bench assertion ``a_room_left``. With ``n`` entries in a bank's queue, ``a2`` inputs in its input stage and ``a1`` inputs being formed in a cycle, it requires ``dec(dec(dec(n) + a2) + a1) < 4``, so every decision has room for at least one input.

Unit benches
------------

Every unit has its own bench under ``dv/units``, and each case is a make target ``test-<unit>-<case>`` in ``make test``. The unit notes describe how each bench builds its stimulus and its expected values. The tables below give what each case drives and what it requires.

.. list-table:: Framer (``dv/units/framer``, against its own reference framer in C)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-framer-lock``
     - 12 runs at offsets 0, 1, 127, 600, 1024, 1025, 1100, 1151 and four random ones, clean or at 1e-2, with and without gaps, reset between runs, random initial state. Lock at the pair the rules give and every released word equal to the reference
   * - ``test-framer-hold``
     - 1,004 frames at pre-FEC BER 5e-2 with short gaps. One lock held to the end with no miss
   * - ``test-framer-inverted``
     - a whole stream inverted. Lock in the inverted polarity, every word negated back, no slip
   * - ``test-framer-slip``
     - slips held, undone, inside a frame and on a frame boundary, and 48 against 49 failing checks. Slip counts as the rules give, 48 a miss and 49 a slip
   * - ``test-framer-burst``
     - wrong-sign bursts over alignment words and over codeword 0. No slip, lock held or lost at the miss the rules give
   * - ``test-framer-los``
     - four, six and three frames of zero LLRs. Loss at the fourth missing word and relock, lock held through the short loss
   * - ``test-framer-fake``
     - copies of the alignment word and its inverse in the payload. Lock on the true word within three frames, held with no miss
   * - ``test-framer-limits``
     - every boundary of ``fr_thresh``, ``n_lock``, ``n_loss`` and of the zero bits of the header (22 taken, 23 refused)
   * - ``test-framer-random``
     - 16 runs of random settings, error rates, gaps and impairments, random initial state. The design equal to the reference in every slot

.. list-table:: Inner decoder (``dv/units/ldpc``, bit-exact against ``bfec_ldpc_decode``, with gap segments and a reset in mid-traffic)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-ldpc-pkg``
     - the check matrix built from ``bfec_ldpc_pkg`` alone: layers, girth 8, rank 32, 2,000 encodings, and at least 8 unsatisfied checks for every run of 10 or more inverted positions
   * - ``test-ldpc-random``
     - 4,000 words of uniform LLRs from a random initial state
   * - ``test-ldpc-awgn``
     - 4,000 words of encoded data with Gaussian noise
   * - ``test-ldpc-sat``
     - 4,000 words of saturated LLRs: codewords, wrong-sign runs, inverted codewords and random signs
   * - ``test-ldpc-zero``
     - 500 all-zero words
   * - ``test-ldpc-reduced``
     - the AWGN case on the build of one codeword a cycle that layout takes, 2,000 words

.. list-table:: Handoff (``dv/units/handoff``, every output in its exact cycle against values computed from the interface specification)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-handoff-full``
     - full input rate, two streams with different thresholds
   * - ``test-handoff-gaps``
     - idle cycles, the shortest decoder latency, random thresholds and burst lengths
   * - ``test-handoff-burst``
     - saturated runs that meet at word, frame and stream edges around ``n_burst``, count tests at word edges, and the extreme settings of ``rel_thresh`` and ``n_burst``
   * - ``test-handoff-start``
     - stream-start fields with 0 to 4 mismatches and inverted runs over a zero field
   * - ``test-handoff-reset``
     - a reset in mid-frame with words in flight, a new stream in the first cycle after it, random initial state

.. list-table:: Staircase window (``dv/units/window``), cases not listed under `Window cases`_
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-window-clean``
     - eight noise-free blocks. No flip
   * - ``test-window-correct``
     - 300 random errors per block. Every drained block equal to the transmitted one
   * - ``test-window-fullrate``
     - twelve blocks back to back. No idle cycle between drained blocks
   * - ``test-window-stall``
     - a 4 x 4 square of errors among reliable bits. The square stays and nothing else is flipped
   * - ``test-window-veto``
     - 40 reliable errors. Never corrected, and at least one veto counted
   * - ``test-window-burst``
     - one wrong row of ``B(4)``. 512 flips and no refusal
   * - ``test-window-shared``
     - ``(4, 511)`` and ``(3, 0)`` decided in one cycle, and an in-flight pair. Eight flips and at least two stale decodes
   * - ``test-window-staged``
     - ``(3, 25)`` read while the crossing delta of ``(4, 420)`` waits in the queue's input stage. Four flips and at least one stale decode
   * - ``test-window-queuefull``
     - row code ``(4, 167)`` meeting a queue of four entries. Refused in pass 4 and committed in pass 5, as worked out by hand
   * - ``test-window-tiles``
     - tile ``(0, 31)`` of ``B(3)`` written by stripe 31 of set 4 and stripe 0 of set 3. Two tile writes and 11 flips
   * - ``test-window-storm``
     - every decision of pass 6 from τ = 120 to 160 forced stale. At least 410 stale decodes, and the unreplayed count equal to the forced codes of the retiring set in the stripes after the six replayed ones
   * - ``test-window-streams``
     - two streams with absent passes between them and a start flag in the third block of the second. Every block drained once, in order
   * - ``test-window-gaps``
     - the same stream without and with 30% input gaps. Identical event totals
   * - ``test-window-reset``
     - a reset right after the last done of six blocks, then a new stream of six, random initial state
   * - ``test-window-pressure``
     - row codes of set 4 whose crossing deltas all go to bank 7 of set 5. Every decode commits or is refused as worked out by hand
   * - ``test-window-dqprops``
     - the proof harness of the delta queue in the simulator, 20,000 cycles of random deltas

Every window case also requires every pass to end within 250 cycles and runs the concurrent assertions of the commit stages and queues.

.. list-table:: Component and outer decoders (``dv/units/bch``, ``dv/units/outer``, against the model's decoders, every output in the cycle it is due)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-bch-correctable``
     - no error, every single error, parity pairs and triples and random patterns of 1 to 3 errors, back to back
   * - ``test-bch-beyond``
     - 6,000 patterns of 4 to 6 errors. Both failures and miscorrections occur
   * - ``test-bch-random``
     - random syndromes and syndromes built to reach each failure branch
   * - ``test-bch-flow``
     - 0 to 5 errors with valid gaps, resets in mid-traffic and a random initial state
   * - ``test-outer-correctable``
     - 12 blocks with 0 to 4 errors per codeword, in the parity, the header and the first row pair among others
   * - ``test-outer-beyond``
     - 40 blocks with 5 to 8 errors per codeword. Both failures and miscorrections occur
   * - ``test-outer-dense``
     - 16 blocks, most codewords with about half their bits flipped
   * - ``test-outer-flow``
     - 12 blocks with valid gaps, resets in mid-block and a random initial state
   * - ``test-outer-long-locator``
     - every other codeword with a pattern of more than four errors that leaves the register length at 5 to 7, ``S1 = S3 = 0`` with ``S5 != 0`` among them. Each must fail

.. list-table:: Output stage (``dv/units/out``, every beat and drop decision against its own scoreboard and the model)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-out-basic``
     - 11 frames at full rate. No flag
   * - ``test-out-errors``
     - left-over errors, failed codewords, wrong corrections, a damaged counter, a counter jump, a wrong alignment word. Flags as the rules give
   * - ``test-out-first``
     - stream starts with two, three and four corrections in one codeword. The first-frame flag rule
   * - ``test-out-drop``
     - ``tready`` high 35% of cycles. Drops are whole frames
   * - ``test-out-boundary``
     - frames that start with exactly 273 or 274 beats held. The first kind accepted and the second dropped
   * - ``test-out-backpressure``
     - 100% input, ``tready`` low one cycle in eight. Drops whole and counted
   * - ``test-out-sustain``
     - 93% input, ``tready`` low one cycle in eight. No drop
   * - ``test-out-fullrate``
     - 120 frames at full rate. No drop
   * - ``test-out-random``
     - random latency, ``tready``, gaps, errors, failures, jumps and stream starts
   * - ``test-out-rxen``
     - receive path disabled in mid-packet, between packets and with a tlast beat held. One closing beat where one is due
   * - ``test-out-reset``
     - a reset in mid-packet, a row pair in the first cycle after it, random initial state

.. list-table:: Register file (``dv/units/regs``, against a cycle reference model in the bench)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-regs-reset``
     - every reset value from the first cycle after reset, resets in mid-traffic and in a setup phase, one wait state for a master held in its access phase through reset
   * - ``test-regs-access``
     - every field bit written to one and to zero, back-to-back writes and reads
   * - ``test-regs-errors``
     - every word address and some unaligned ones. ``PSLVERR``, zero data and no effect where the map says so
   * - ``test-regs-counters``
     - multi-bit counts, clears around the setup and access phases, saturation held under events, every counter at its full per-cycle count
   * - ``test-regs-irq``
     - sources while disabled and enabled, write-one-to-clear with byte strobes, a clear in the cycle its source fires again, random sources and enables
   * - ``test-regs-ber``
     - a window of K = 2 worked by hand, windows under random traffic, a restart in the cycle a frame lands, a window of 2^15 frames, the window count wrap and the saturating total
   * - ``test-regs-random``
     - 50,000 random transfers with random events, counter preloads and resets
   * - ``test-regs-header``
     - no simulation. The header, the RTL package and the register tables of the register notes equal what the generator makes from the table, and the header agrees with the tables

.. list-table:: Transmit path (``dv/units/tx``, every line word bit for bit against ``bfec_tx_frame``)
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Drives and checks
   * - ``test-tx-full``
     - continuous payload and line. A line word every cycle, the first within 10 cycles of the first beat
   * - ``test-tx-gaps``
     - idle payload cycles
   * - ``test-tx-ready``
     - line ready low 40% then 90% of cycles, the status changing every cycle
   * - ``test-tx-random``
     - idle payload cycles, line stalls and a changing status
   * - ``test-tx-length``
     - short and long packets, partial ``tkeep``. Padding, cutting and the length events
   * - ``test-tx-txen``
     - ``i_tx_en`` low with the line idle, with a frame in the path and for one cycle in mid-packet
   * - ``test-tx-reset``
     - resets of 3 cycles and 1 cycle in mid-frame, random initial state. No handshake in reset and the first beat taken in the third cycle after it
   * - ``test-tx-cut``
     - 129 cuts of ``i_tx_en`` at line words and payload beats with the line ready forced around each. Abandoned frames never resumed and a new stream opened after each

Model tests
-----------

The reference model has its own tests, described in the model notes (section "Checks"). They run no simulator.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Checks
   * - ``test-model-selftest``
     - polynomials, round trips of all three codes, the inner code's structure and runs, the alignment word, whole frames and the channel
   * - ``test-model-rx``
     - the frame-level receiver on clean and AWGN streams, slips, bursts over whole codewords and a loss of signal with relock
   * - ``test-model-window``
     - the window alone in both schedules: store consistency, the shared bit, the veto and the ordered refusal case
   * - ``test-model-burst``
     - the burst rule: the AWGN share marked, and every burst of 1 to 600 saturated LLRs at every start in a codeword
   * - ``test-model-galois-staircase``
     - the staircase code rebuilt by an independent package from the field polynomial, and random patterns decoded alike
   * - ``test-model-galois-outer``
     - the same for the outer code
   * - ``test-model-perf-short``
     - 24 frames at pre-FEC BER 1e-2 through both chains with no output error
   * - ``test-model-perf-burst``
     - 24 frames at 5e-3 with a burst and an erasure run in every frame, no silent failure

``make test-model-galois`` runs both halves.

Proofs
------

``make formal`` runs the proofs below. They are not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Proves
   * - ``formal-framer-small``
     - the lock state machine's properties (release only in LOCK, lock and loss hysteresis, the miss count, offset, polarity and slip event) unbounded by PDR, at a frame of four words
   * - ``formal-framer-full``
     - the same at full size (256 words, 11-bit offset)
   * - ``formal-window``
     - the lost-update freedom of a delta queue, unbounded by k-induction of depth 12, and the commit stages with the tracker and the queues at a small size, bounded at 8 cycles from reset

``make formal-framer`` runs both framer proofs. The framer note and the staircase window note give the properties.

Other runs
----------

- ``make mutants`` applies the one-line faults of ``dv/mutants/mutants.tsv`` to a copy of the design for the enabled units and requires the test named in each row to fail.
- ``make coverage`` and ``make coverage-<unit>`` run the unit and top-level cases under Verilator for line and branch coverage, as the coverage notes describe.
- ``make perf`` and ``make perf-refusals`` run the performance sweeps of the model notes.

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
   * - ``cg_apb``
     - every APB transfer
     - read or write crossed with the access type (RO, RW, W1C, CLR, unmapped) and ``PSLVERR``, and wait states (0, 1)

An impairment's placement comes from its first and last LLR, and the first rule that applies gives it: over an alignment word when the run starts in the first 128 LLRs of a frame, then across frames, across input words, across codewords, and otherwise inside a codeword. The kind bins are numbered in the order of the injector table above, ``kind[0]`` for the wrong-sign burst to ``kind[5]`` for the weak codeword. A position list and a weak codeword always span exactly one inner codeword, from its first LLR to its last.

The window bench has one cover property, ``c_full_queue_in_flight``: a cycle in which a bank's queue holds four entries while the inputs of both earlier decisions for that bank are still in flight. ``pressure-random`` fails unless it is hit.

Running
-------

``make test-top-<case>`` builds the reference model library and runs one case, with its log in ``build/logs/top-<case>.log``. ``make test`` runs them with every other test. A run ends with a summary: frames built, words and gap cycles driven, frames out, flagged and dropped (with the first dropped frame), beats and stalled cycles, frames compared with the model, the latency figures, the impairments applied, and in loopback the beats, line words and line frames of the transmit path. For a debug run, the plusargs ``+frames=N`` and ``+watchdog=N`` override a case's frame count and watchdog limit. Debug plusargs go in ``TOP_ARGS``. ``+rel_thresh=N`` sets the reliability threshold of the design, written to ``REL_CFG`` in the first cycle after reset, and of the model. With ``make test-top-counters TOP_ARGS=+trace_window``, the AWGN runs of ``counters`` pause the input after the first codeword of every frame and print the staircase flip, stale and refused counts of the design and the model once the pass of the previous block has ended on both sides. A payload difference from the model of 8 bits or fewer is listed bit by bit, with block row, column and outer codeword.

Results
-------

The last full run is the test step of ``.ci/run`` (``make -j8 test``) on an eight-core machine that was also running ``make coverage``, against the design with the registered resets, the reworked burst rule, the qualified hunt, the four-stage check-node pipeline and the restructured commit stages of the window. It took 468 s of wall time for every unit and top-level test. Times include compilation. All 79 unit and model tests passed.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 54

   * - Case
     - Result
     - Time (s)
     - Note
   * - ``awgn-1e3``
     - pass
     - 40
     -
   * - ``noise-free``
     - pass
     - 44
     - 10 frames out, latency 1,647 cycles
   * - ``awgn-5e3``
     - pass
     - 42
     -
   * - ``awgn-1e2``
     - pass
     - 43
     -
   * - ``gaps-random``
     - pass
     - 45
     - latency 2,067 to 2,201 cycles with 70% input valid
   * - ``duty-874``
     - pass
     - 50
     - latency 1,812 to 1,814 cycles
   * - ``pass-budget``
     - pass
     - 57
     -
   * - ``full-rate``
     - pass
     - 73
     - 38 frames, latency 1,647 cycles for every frame
   * - ``bp-937``
     - pass
     - 71
     - 38 frames, no loss, latency 1,733 to 1,735 cycles
   * - ``bp-full``
     - pass
     - 73
     - 2 whole frames dropped, the first at frame 16
   * - ``slip``
     - pass
     - 66
     -
   * - ``burst-rows``
     - pass
     - 59
     -
   * - ``align-like``
     - pass
     - 57
     -
   * - ``crossing-decodes``
     - pass
     - 61
     -
   * - ``gap-invariance``
     - pass
     - 81
     -
   * - ``los-relock``
     - pass
     - 66
     -
   * - ``los-midframe``
     - pass
     - 66
     -
   * - ``outer-burst``
     - pass
     - 72
     -
   * - ``circulant-burst``
     - fail
     - 54
     - known failure: frames 6 and 7 flagged, by the design and the model alike (below)
   * - ``first-codeword-burst``
     - pass
     - 56
     -
   * - ``start-field-burst``
     - pass
     - 55
     -
   * - ``row-burst``
     - pass
     - 54
     -
   * - ``circulant-bursts``
     - pass
     - 68
     -
   * - ``apb-access``
     - pass
     - 56
     -
   * - ``rx-disable``
     - pass
     - 52
     -
   * - ``irq-loss``
     - pass
     - 42
     -
   * - ``counters``
     - pass
     - 98
     -
   * - ``rx-abort``
     - pass
     - 51
     -
   * - ``reset-midtraffic``
     - pass
     - 57
     -
   * - ``loopback``
     - pass
     - 53
     -
   * - ``loopback-awgn``
     - pass
     - 54
     -
   * - ``tx-restart``
     - pass
     - 57
     -
   * - ``tx-align-like``
     - pass
     - 50
     -
   * - ``tx-cut``
     - pass
     - 56
     -
   * - ``x-start``
     - pass
     - 51
     -
   * - ``tx-counters``
     - pass
     - 50
     -
   * - ``reset-one-cycle``
     - pass
     - 59
     -
   * - ``tx-reset``
     - pass
     - 43
     -
   * - ``ber-step``
     - fail
     - 56
     - failed in this run, one word of the next frame counted in the closing window (below); passes since the fix

The five gap cases added after that run (``gaps-one-cycle``, ``gaps-edges``, ``gaps-edges-split``, ``reset-gap``, ``rx-enable-gap``) passed on the design of commit ``48fc047`` in 48 to 119 s each, and ``counters``, ``gap-invariance``, ``gaps-random``, ``duty-874``, ``reset-one-cycle``, ``reset-midtraffic``, ``rx-disable`` and ``noise-free`` passed again with the changed testbench.

``erasure-places`` and ``listed-errors`` were added later and passed in the simulator on the design of commit ``fc6e1c9`` in 155 and 162 s, run two at once beside other jobs. Each released 11 frames, none flagged, with the latency of 1,647 cycles of ``noise-free``.

With ``make -k -j3 test-top-full-rate test-top-bp-full test-top-bp-937 TOP_LONG_FRAMES=110`` on the same design with the correction-count fix, ``full-rate`` released 108 frames, all correct, each with a latency of 1,647 cycles, ``bp-937`` released 108 frames with no loss, and ``bp-full`` released 101 frames and dropped 7 whole frames, the first at frame 16. Each took about 65 s.

Failures
~~~~~~~~

- ``circulant-burst``. Inverting all 32 information bits of one circulant gives another inner codeword with every check satisfied. No LLR run is saturated long enough and no codeword fails 20 checks, so the burst rule does not fire and the 32 wrong bits leave the inner decoder saturated and reliable. The column codes that would correct them are vetoed, and frames 6 and 7 come out flagged, in the design and in the model alike. No frame passes wrong. The case stays in ``dv/known_failures.txt``.
- ``ber-step``. In this run ``BER_COUNT`` of the two windows before the step read 1,071 and 1,096 against 1,070 and 1,081 inner corrections of their frames. The handoff's new release stage had moved its frame event one cycle later while the correction count kept its timing, so the first word of the next frame was counted in the closing window. The count now passes through one more register, and ``ber-step``, ``counters`` and the five handoff cases pass with it. The whole of ``.ci/run`` was run again after that fix and after the power-up change of the testbench (assertions start after two reset cycles): 117 tests passed and ``circulant-burst`` failed as listed, in 923 s on eight cores (lint 100 s, elab 10 s, formal 287 s, mutants 59 s, test 467 s). The whole of ``.ci/run`` with the coverage step was later run on commit ``c15f690``, in a fresh clone with an empty home folder: 125 tests passed and ``circulant-burst`` failed as listed, mutants killed 29 of 30 with M30 waived, every proof passed, and coverage met its targets, in 2,802 s on eight cores that a layout shared (lint 162 s, elab 14 s, formal 338 s, mutants 81 s, coverage 2,063 s beside them, test 739 s). A second whole run at ``4fe09ee`` with the machine to itself gave the same results in 2,317 s (lint 127 s, elab 9 s, formal 244 s, mutants 76 s, coverage 1,723 s beside them, test 594 s).

Gate-level checks
-----------------

Netlists run in the simulator on the platform's cell models, without timing and from unknown flops and RAM words. There are three checks, and their results are in the implementation notes (section "Gate-level simulation"):

- The reset check requires every control output to be known in each of 16 cycles after a reset of four cycles from unknown state, and again after a one-cycle reset that follows unknown inputs.
- The check-node unit and the layer stage of the inner decoder have no reset. Their check requires every output to be known once the first word from unknown state has passed every stage.
- The noise-free case of this testbench runs with ``+known_check`` over 6 frames, on the whole linked netlist or with one block's netlist in place of its RTL.

A ``gls-reset-<block>`` target takes the synthesized netlist, and ``gls-reset-routed-<block>`` the routed one.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Netlist
     - Targets
     - Checks
   * - whole linked top
     - ``gls-top-noise-free``
     - noise-free case
   * - ``bfec_top``
     - ``gls-reset-bfec_top`` (linked top), ``gls-unit-noise-free-bfec_top`` (the top's own netlist, units in RTL)
     - reset check, noise-free case
   * - ``bfec_framer``
     - ``gls-reset-bfec_framer``, ``gls-reset-routed-bfec_framer``, ``gls-unit-noise-free-bfec_framer``
     - reset check, noise-free case
   * - ``bfec_ldpc_dec``
     - ``gls-reset-bfec_ldpc_dec``, ``gls-reset-routed-bfec_ldpc_dec``, ``gls-unit-noise-free-bfec_ldpc_dec``
     - reset check, noise-free case
   * - ``bfec_handoff``
     - ``gls-reset-bfec_handoff``, ``gls-reset-routed-bfec_handoff``, ``gls-unit-noise-free-bfec_handoff``
     - reset check, noise-free case
   * - ``bfec_sc_window``
     - ``gls-reset-bfec_sc_window``, ``gls-reset-routed-bfec_sc_window``, ``gls-unit-noise-free-bfec_sc_window``
     - reset check, noise-free case
   * - ``bfec_outer_dec``
     - ``gls-reset-bfec_outer_dec``, ``gls-reset-routed-bfec_outer_dec``, ``gls-unit-noise-free-bfec_outer_dec``
     - reset check, noise-free case
   * - ``bfec_rx_out``
     - ``gls-reset-bfec_rx_out``, ``gls-reset-routed-bfec_rx_out``, ``gls-unit-noise-free-bfec_rx_out``
     - reset check, noise-free case
   * - ``bfec_regs``
     - ``gls-reset-bfec_regs``, ``gls-reset-routed-bfec_regs``, ``gls-unit-noise-free-bfec_regs``
     - reset check, noise-free case
   * - ``bfec_tx``
     - ``gls-reset-bfec_tx``, ``gls-reset-routed-bfec_tx``, ``gls-unit-noise-free-bfec_tx``
     - reset check, noise-free case
   * - ``bfec_bch_dec``
     - ``gls-reset-bfec_bch_dec``, ``gls-reset-routed-bfec_bch_dec``, ``gls-unit-noise-free-bfec_bch_dec``
     - reset check, noise-free case
   * - ``bfec_sc_win_sched``
     - ``gls-reset-bfec_sc_win_sched``, ``gls-reset-routed-bfec_sc_win_sched``, ``gls-unit-noise-free-bfec_sc_win_sched``
     - reset check, noise-free case
   * - ``bfec_sc_win_syn``
     - ``gls-reset-bfec_sc_win_syn``, ``gls-reset-routed-bfec_sc_win_syn``, ``gls-unit-noise-free-bfec_sc_win_syn``
     - reset check, noise-free case
   * - ``bfec_sc_win_rec``
     - ``gls-reset-bfec_sc_win_rec``, ``gls-reset-routed-bfec_sc_win_rec``, ``gls-unit-noise-free-bfec_sc_win_rec``
     - reset check, noise-free case
   * - ``bfec_sc_win_commit``
     - ``gls-reset-bfec_sc_win_commit``, ``gls-reset-routed-bfec_sc_win_commit``, ``gls-unit-noise-free-bfec_sc_win_commit``
     - reset check, noise-free case
   * - ``bfec_sc_win_track``
     - ``gls-reset-bfec_sc_win_track``, ``gls-reset-routed-bfec_sc_win_track``, ``gls-unit-noise-free-bfec_sc_win_track``
     - reset check, noise-free case
   * - ``bfec_sc_win_dq``
     - ``gls-reset-bfec_sc_win_dq``, ``gls-reset-routed-bfec_sc_win_dq``, ``gls-unit-noise-free-bfec_sc_win_dq``
     - reset check, noise-free case
   * - ``bfec_sc_win_drain``
     - ``gls-reset-bfec_sc_win_drain``, ``gls-reset-routed-bfec_sc_win_drain``, ``gls-unit-noise-free-bfec_sc_win_drain``
     - reset check, noise-free case
   * - ``bfec_sc_win_mem``
     - ``gls-unit-noise-free-bfec_sc_win_mem``
     - noise-free case (no control output, so no reset check)
   * - ``bfec_ldpc_cnu``
     - ``gls-reset-bfec_ldpc_cnu``, ``gls-reset-routed-bfec_ldpc_cnu``
     - known outputs after the first word (no reset)
   * - ``bfec_ldpc_layer``
     - ``gls-reset-bfec_ldpc_layer``, ``gls-reset-routed-bfec_ldpc_layer``
     - known outputs after the first word (no reset)

They need the netlists of a synthesis run or a layout, so ``make test`` does not run them.

Not checked yet
---------------

- A counter reaching 0xFFFFFFFF, ``IRQ_STATUS.SATURATED``, and the simultaneous requests of the register specification that need an event in an exact cycle (a counter cleared in the cycle it counts, a ``BER_CFG`` write at the end of a window), at the top level. The testbench does not see the internal event timing that these need. The register bench drives saturation, clears next to an event and ``BER_CFG`` restarts on the register file alone (``test-regs-counters``, ``test-regs-irq``, ``test-regs-ber``).
- ``OVERLOAD``, ``MFC_JUMP`` and ``CHK_FAIL`` as interrupts, and transmit packets with ``i_tx_tkeep`` bytes low or whose status byte changes between packets.
- The receiver's view of a line frame cut short by ``TX_EN`` or by a reset.
- ``RX_EN`` cleared between output packets, where no closing beat is due.
- The last word the LLR port takes before a receive reset (the word of the cycle before ``i_rst_n`` falls, or of the access phase of the write that clears ``RX_EN``). The frame it belongs to is discarded, so the word cannot be seen at the ports. Only the words that must be dropped after it are checked, by the decoys.
