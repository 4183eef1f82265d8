Output stage
------------

``bfec_rx_out`` turns the blocks that the staircase window drains into AXI4-Stream packets. Every cycle it may take one row pair of a final block, and some cycles later the outer decoder's result for each codeword. It extracts the payload bits of each row pair, packs them into two-beat words and writes them into an output buffer of eight one-port macros. The outer corrections and the descrambler are applied to each beat as it leaves the buffer. A frame cuts through the buffer: a beat leaves as soon as the results of the codewords it touches are known. At full rate the last beat of a frame is accepted 28 or 29 cycles after the cycle that presents the result of its codeword 15, which with the outer decoder's 47 cycles is 75 or 76 cycles after the block's last row pair. Beside the data path the stage reads the corrected header and checks every row code of the block after outer correction.

The rules are those of the interface specification, sections "Frame format", "Outer code", "Payload output" and "Reset". This note covers how the stage is built, the choices the specification leaves open, and how it was verified.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_rx_out_pkg.sv``
     - sizes, internal types, and the constant tables built at elaboration (codeword of each beat, last beat of each codeword, scrambler maps, syndrome column factors)
   * - ``bfec_rx_out.sv``
     - input register, frame acceptance, frame table, and the wiring of the blocks below
   * - ``bfec_rx_out_gather.sv``
     - payload of a row pair and packing into two-beat words
   * - ``bfec_rx_out_buf.sv``
     - the eight macros, port arbitration, read issue and the prefetch queue
   * - ``bfec_rx_out_res.sv``
     - result queue, correction placement, header and frame flags
   * - ``bfec_rx_out_chk.sv``
     - syndrome store, lists of previous-block corrections and the check sweep
   * - ``bfec_rx_out_axi.sv``
     - correction queue, correction mask, descrambler, output register and the close-out beat

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - clock and global synchronous reset, active low
   * - ``i_ram_en``
     - in
     - 1
     - macro accesses allowed. It must be known from the first clock edge, because the registered reset is not (``bfec_top`` drives it from ``i_rst_n``)
   * - ``i_rx_en``
     - in
     - 1
     - low holds everything but the output register in reset
   * - ``i_drain_valid``, ``i_drain``
     - in
     - 1, ``drain_t``
     - one row pair of a final block, with the final syndromes of its two row codes
   * - ``i_res_valid``, ``i_res``
     - in
     - 1, ``outer_res_t``
     - result of one outer codeword, in codeword order
   * - ``o_tvalid`` .. ``o_tuser``
     - out, in
     - AXI4-Stream
     - payload packets, 239 beats of 1,024 bits
   * - ``o_ev_outer_corr``
     - out
     - 7
     - corrections in the result taken this cycle, zero for a failed codeword
   * - ``o_ev_frame_out``, ``o_ev_frame_uncorr``
     - out
     - 1, 1
     - a tlast beat was accepted, and it had ``tuser`` set
   * - ``o_ev_frame_drop``
     - out
     - 1
     - a frame was dropped at its first row pair
   * - ``o_ev_chk_fail``
     - out
     - 1
     - a block failed the consistency check
   * - ``o_ev_mfc_jump``
     - out
     - 1
     - a corrected header's counter is not the previous counter plus one
   * - ``o_hdr_mfc``, ``o_hdr_status``
     - out
     - 16, 8
     - counter and status of the last header whose codeword 0 decoded

Every event is a one-cycle pulse. ``o_ev_outer_corr``, ``o_ev_chk_fail``, ``o_ev_mfc_jump`` and the header outputs cover every drained block, dropped ones included, because they describe the received stream. ``drain_t.row[0]`` is block row ``2p`` and ``syn[0]`` its row code, and column ``c`` is bit ``c`` of a row.

Payload and buffer words
~~~~~~~~~~~~~~~~~~~~~~~~

The input register keeps the 479 information columns of both rows. Pair 0 gives 702 payload bits (row 0 from column 256 on, then row 1), a pair whose second row is the last of a codeword gives 902 (row ``32m+31`` stops at column 422), and every other pair gives 958. The gather shifts these bits into a 2,048-bit word at its fill position. When the word fills, it goes to the buffer in the next cycle and the remainder starts the next word. At a frame's last pair the fill is rounded up to a beat boundary, and the 384 bits of the last beat are padded with zeros.

Frames are packed back to back in beats, and 239 is odd, so every other frame starts in the upper half of a word. When a frame ends in a lower half, the gather flushes that half word to the buffer at once, so that the frame's last beat can leave without waiting for the next frame. It keeps the word, and rewrites it whole when the next frame's first beat fills the upper half. The rewrite repeats a beat that may already have left, which is harmless because the macros have no write mask and the beat is unchanged.

Buffer and read side
~~~~~~~~~~~~~~~~~~~~

The buffer is 256 words of two beats in eight ``bfec_ram_sp`` of 256 x 256 bits (fakeram7_256x256) side by side, with one address and one access a cycle. A completed word is written in the cycle after it completes, a pending flush goes in the next free cycle, and reads take what is left. At full rate writes use 120 or 121 cycles of a frame's 256, and reads need the same again. A read takes both beats of a word. It takes one beat only when that beat sits in an upper half or ends its frame, so a codeword boundary inside a word never costs a second read.

A beat is read only when it is in the macros and the results of every codeword it touches have been taken. The last beat also waits for the check. The table ``BEAT_LAST_CW`` gives, for each beat, the codeword of its last payload bit. The read side compares it with the progress of its frame in the frame table, a count of results taken. Read beats enter a prefetch queue of six beats, which keeps the output register supplied at one beat a cycle while writes take about half the port. With four beats the full-rate test dropped frames with ``tready`` always high.

Corrections and descrambling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We apply the outer corrections where the beats leave the buffer. A result arrives about 50 cycles after its codeword's last row pair, so a delay line in front of the buffer would hold some 66 cycles of 958 bits, about 63,000 flops. A beat cannot leave the buffer before its codewords' results are in anyway. The cost at the read side is a queue of 40 entries of four placed corrections and eight comparators on the beat index.

The result side turns codeword bit ``i`` into its row within the codeword, ``q = (i x 17513) >> 23`` (exact for ``i < 15328``), its column ``i - 479 q``, and its payload index ``15272 m + i - 256``. A correction in the header or in the outer parity has no payload index. The AXI side takes the two oldest entries of the correction queue, since a beat touches at most two codewords, and flips every bit whose beat index matches. It drops the oldest entry after that codeword's last beat.

The descrambler runs at the same place. Its 31-bit state at the start of a beat gives the beat's 1,024 bits through a constant map, and a second constant map gives the state 1,024 bits later. Beat 0 starts from the seed ``{mfc, ~mfc[14:0]}`` of its frame. The mask is cut to 384 bits on the last beat, so its padding stays zero.

Results, header and flags
~~~~~~~~~~~~~~~~~~~~~~~~~

Results queue in a four-entry FIFO and are unpacked one correction a cycle through three stages, seven cycles a result. Row 0 columns 0 to 151 of each frame are kept from its first pair, and the corrections of codeword 0 that fall there are applied to that copy. When codeword 0 is done:

- if it decoded, the counter and status come from the corrected copy, the alignment word is compared with ``ALIGN_WORD``, and ``o_ev_mfc_jump`` pulses when the counter is not the expected one and the frame is not a stream's first,
- if it failed, the seed comes from the expected counter, or from the received copy when no frame has come since reset,
- the expected counter becomes the counter used plus one.

A frame's ``tuser`` is set when a codeword failed, when the alignment word is wrong after correction, when the check failed, or, for a frame with ``chk_skip`` set, when a codeword needed more than two corrections. The flag is written into the frame table once the check is done, and the last beat is not read before that.

Consistency check
~~~~~~~~~~~~~~~~~

For block ``b`` the check starts from the drained syndromes of set ``b``. A correction at row ``r``, column ``c`` of block ``b`` adds ``sc_h(512 + c)`` to code ``r``, and a correction at row ``r``, column ``c`` of block ``b-1`` adds ``sc_h(r)`` to code ``c``. After the last codeword every one of the 512 codes must be zero. The result of codeword ``m`` is needed for codes ``32m`` to ``32m+31`` only, and it arrives after them, while the corrections of block ``b-1`` may touch any code.

- The 32 syndromes of each codeword wait in a store of eight groups in flops until its result arrives. Eight groups cover outer latencies up to 90 cycles, and an assertion fires when a group is overwritten while still waiting.
- The corrections of each block go into one of two lists of 64 entries (column, and ``sc_h`` of the row). The list filled by block ``b-1`` is read by the check of block ``b`` and cleared after it, and block ``b`` fills the other one.
- For each codeword the sweep tests four codes a cycle for eight cycles. A code's value is its syndrome, plus the columns of the list entries that name it, plus the columns of its own codeword's corrections in its row. Any nonzero value fails the block.
- The first result of a block waits until the check of the block before has finished, because that frees the list it fills. The wait is a few cycles once a block.

The syndrome column of a position ``p`` is ``{alpha^(5e), alpha^(3e), alpha^e}`` with ``e = 1023 - p``. It is built from 32-entry tables of ``alpha^(j e_lo)`` and ``alpha^(32 j e_hi)`` with ``e = 32 e_hi + e_lo``, and one GF(2^11) multiply for each of ``j = 1, 3, 5``. The check is skipped when ``chk_skip`` is set, but that block's corrections still fill a list for the block after it.

Frame acceptance
~~~~~~~~~~~~~~~~

A frame is accepted when, in the cycle its first row pair is presented, the beats of earlier accepted frames that have not been accepted on the AXI port number at most 273 (512 - 239). A handshake in that same cycle is not counted. The count includes beats in the prefetch queue and the output register, so the 512 beats of the specification are the whole stage and the macros can never overflow. A dropped frame writes nothing, takes no frame table slot and adds no corrections to the correction queue. Its header, results and check are processed like any other, so the stream state stays whole.

At most three accepted frames are ever in the stage, and the frame table has four slots. When a third frame is accepted the oldest has at most 34 beats left, so at most 35 codewords wait in the correction queue, which has 40 entries.

Receive enable and reset
~~~~~~~~~~~~~~~~~~~~~~~~

``i_rst_n`` resets everything. While ``i_rx_en`` is low, everything but the output register and its packet state is held in reset, which discards every frame in progress and the buffer. The AXI side then acts as follows:

- a beat already offered stays until accepted, because AXI4-Stream does not allow it to be withdrawn,
- if the last beat offered was not a tlast beat, one more beat follows with ``tlast`` and ``tuser`` set, ``tkeep`` all ones and zero data,
- after that ``o_tvalid`` stays low until ``i_rx_en`` returns,
- a beat that was held across the disable and is accepted afterwards does not count against the buffer.

The closing beat is sent even if ``i_rx_en`` returns before it is accepted.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - output buffer
     - 512 beats, 8 macros of 256 x 256 bits
   * - prefetch queue
     - 6 beats
   * - syndrome store
     - 8 codewords of 32 x 33 bits
   * - previous-block lists
     - 2 x 64 entries
   * - frame table
     - 4 frames
   * - correction queue
     - 40 codewords
   * - result queue
     - 4 results

Assertions
~~~~~~~~~~

Each module ends with concurrent assertions: ``tvalid`` held and the beat stable until accepted, no beat offered while the receive path is off except the ones above, no read of a beat not yet in the macros, no write over a beat not yet read, no overflow of the prefetch queue, the correction queue, the result queue, the syndrome store, the lists or the frame table, results in codeword order, corrections of a beat present when it leaves, drained pairs in order, and no flush outliving its word.

Verification
~~~~~~~~~~~~

The bench ``dv/units/out/tb_rx_out.sv`` drives drain and result streams and checks every beat. For each frame, a C helper over the reference model (``dv/units/out/tb_rx_out.c``) builds the block with ``bfec_tx_frame`` from a random payload. It flips the chosen bits in the drained copy and computes the drained syndromes of set ``b`` with ``bfec_sc_syndrome`` from the drained blocks ``b-1`` and ``b``. The bench reports the chosen corrections in the results, in random order, with random positions in unused slots and in failed results. The expected output comes from the same helper, which applies the reported corrections to the drained block, runs the check as the syndromes of every row code of the corrected blocks, and descrambles with the counter that the seed rule selects. The expected flag follows the rules above. An unflagged expectation must equal the sent payload, which checks the bench against the model.

The scoreboard compares every accepted beat (data, ``tkeep``, ``tlast``) and ``tuser`` on every tlast beat, and checks that an offered beat stays unchanged until accepted. It decides acceptance itself from the rule above and the handshakes it sees, so every drop decision is checked exactly. At the end it compares the event counts and the header outputs. Results arrive a fixed number of cycles after each codeword's last pair.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Result
   * - ``basic``
     - 11 frames at full rate, ``tready`` high, outer latency 40, corrections in header and parity bits
     - pass, no flag, tlast 29 cycles after the last result
   * - ``errors``
     - 18 frames: a left-over error, a failed codeword, a wrong correction, codeword 0 failed with a damaged counter, a counter jump, a wrong alignment word, an all-zero block
     - pass, 13 frames flagged as the rules predict
   * - ``first``
     - four stream starts with three and four corrections in one codeword, and with two
     - pass
   * - ``drop``
     - 24 frames, ``tready`` high 35% of cycles
     - pass, 14 frames dropped, all whole
   * - ``boundary``
     - ``tready`` steered so that frames start with exactly 273 or 274 beats held
     - pass, 7 of each
   * - ``backpressure``
     - 36 frames at 100% input, ``tready`` low one cycle in eight
     - pass, first drop at frame 14, 2 dropped
   * - ``sustain``
     - 100 frames at 93% input, ``tready`` low one cycle in eight
     - pass, none dropped
   * - ``fullrate``
     - 120 frames at full rate, ``tready`` high, outer latency 58
     - pass, none dropped, at most 81 beats held at a frame start
   * - ``random``
     - 28 frames, random latency (16 to 70), ``tready``, gaps between and inside frames, errors, failures, jumps and stream starts
     - pass
   * - ``rxen``
     - receive path off mid-packet with a new stream in the first cycle after it returns, off between packets, and off with a tlast beat held past its return
     - pass, one closing beat
   * - ``reset``
     - global reset mid-packet, a first pair in the first cycle after it, random initial state
     - pass

The ``backpressure`` case drops from frame 14, not frame 19 as the plan estimated, because the count includes the roughly 75 beats of the current frame that wait for their results. ``random`` and ``drop`` also passed on 25 further seeds, ``basic``, ``errors``, ``first``, ``boundary``, ``backpressure``, ``rxen`` and ``reset`` on 11, and ``fullrate`` with outer latencies of 47, 80 and 90. Of 21 one-line faults planted in a copy of the RTL, these cases caught 20. The survivor sends the closing beat one cycle later, which the specification does not time. The bench also builds and passes under Verilator with assertions on.

A trial synthesis at the slow corner (RVT, SS) met the 2.083 ns clock by the synthesis estimate, with about 150,000 cells and 31,400 flops. The area was about 41,600 um^2, of which 22,000 um^2 is the eight macros. The latest path runs from the correction queue's read pointer through the correction mask to the output register.

Open points
~~~~~~~~~~~

- A block whose header sets the stream-start flag, or the first block of a stream, is not checked, and a wrong correction in it shows up only in the next block's check, as the specification accepts.
- Results must arrive in codeword order, every codeword of a block must get one, and the outer latency must stay at or below 90 cycles. All three are asserted, not handled.
