Transmit path
-------------

``bfec_tx`` turns one AXI4-Stream packet of payload into one frame on the line. It builds the block row pair by row pair (header, scrambled payload, outer parity, staircase parity), encodes the four inner codewords of each pair and offers them as one line word of 1,152 hard bits, lane ``l`` in bit ``l``. Line word ``t`` of a frame carries block rows ``2t`` and ``2t+1``. When the payload keeps up and the line takes every word, a frame leaves as 256 consecutive line words with no idle cycle between frames. The path stalls end to end on ``i_line_ready`` low and on missing payload, and no data is lost or repeated.

The frame, the codes and the line order are those of the interface specification, sections "Frame format", "Inner code and line order", "Staircase code" and "Outer code". This note covers how the path is built and the behaviour at its ports that the specification leaves to the transmitter.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_tx_pkg.sv``
     - row-pair tag and header types, constant tables of x^e mod ``GEN_OUTER`` and ``GEN_SC``, scrambler matrices
   * - ``bfec_tx_feed.sv``
     - skid buffer, packet length repair, scrambler, header fields
   * - ``bfec_tx_gear.sv``
     - beat window, credits, two-stage shifter, header insertion
   * - ``bfec_tx_outer.sv``
     - outer BCH parity, one row pair a cycle
   * - ``bfec_tx_frame.sv``
     - the three blocks above in a row
   * - ``bfec_tx_sc_enc.sv``
     - staircase row parity and the two column accumulators
   * - ``bfec_ldpc_enc.sv``
     - inner parity and line order, four codewords a cycle
   * - ``bfec_tx_buf.sv``
     - line word buffer with a registered head
   * - ``bfec_tx.sv``
     - path reset, the blocks above, line handshake and events

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - clock and synchronous reset, active low
   * - ``i_tx_en``
     - in
     - 1
     - transmit enable, low holds the path in reset
   * - ``i_tx_status``
     - in
     - 8
     - status byte for the header
   * - ``i_tx_tvalid``, ``o_tx_tready``
     - in, out
     - 1, 1
     - payload handshake
   * - ``i_tx_tdata``, ``i_tx_tkeep``, ``i_tx_tlast``
     - in
     - 1024, 128, 1
     - payload beat
   * - ``o_line_valid``, ``i_line_ready``
     - out, in
     - 1, 1
     - line word handshake
   * - ``o_line_bits``
     - out
     - 1152
     - line word, lane ``l`` in bit ``l``
   * - ``o_ev_frame``
     - out
     - 1
     - the last line word of a frame was taken, one cycle after its handshake
   * - ``o_ev_len_short``, ``o_ev_len_long``
     - out
     - 1, 1
     - a packet was shorter or longer than 239 beats, one pulse per packet

Behaviour at the ports
~~~~~~~~~~~~~~~~~~~~~~

Every packet is one frame. Payload bit ``n`` of the frame is bit ``n mod 1024`` of beat ``n div 1024``, and a frame takes 239 beats. A byte whose ``tkeep`` bit is low is taken as zero on every beat, so on the last beat of a normal packet (48 bytes kept) only the 384 payload bits count. The rules below complete the specification for the transmitter.

- A packet whose ``tlast`` comes before beat 238 is padded with zero payload bits to a full frame, and ``o_ev_len_short`` pulses once. The padding is scrambled like any payload.
- A packet without ``tlast`` on beat 238 is cut there. Its later beats, up to and including the ``tlast`` beat, are accepted and dropped, and ``o_ev_len_long`` pulses once when beat 238 passes.
- The status byte of a frame is the value of ``i_tx_status`` in the cycle its first beat is accepted.
- The multiframe counter is 0 for the first frame after a reset and counts frames from there, wrapping at 16 bits.
- The stream-start field holds ``START_PATTERN`` on the first frame after a reset and zero on every other frame. The staircase encoder takes the block before that frame as all zero.

A reset of the path is ``i_rst_n`` low, or ``i_tx_en`` low, which holds the transmit path alone in reset. In every cycle in which either input is low, ``o_tx_tready`` and ``o_line_valid`` are low, so no transfer takes place. Every frame that has not fully left on the line is abandoned, including one whose packet was complete, and its remaining line words never appear. A word taken in the last cycle with both inputs high has left, so the abandoned frame continues from the word after it. After the reset the path accepts the first beat in the third cycle with both inputs high, and that beat opens a new packet and a new stream. A source that was in mid-packet must therefore restart at a packet boundary, because any beats it sends after the reset are taken as a new packet.

Datapath
~~~~~~~~

The path is a chain of register stages, listed below in order. The first three hold payload beats and the rest one row pair each. Datapath registers load only behind a valid bit or a handshake and have no reset. The control state, the valid bits and the credit counter are reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Block
     - Holds
   * - skid buffer
     - feed
     - two beats with their ``tlast`` and status
   * - feed output
     - feed
     - one scrambled beat, first-beat flag and header fields
   * - beat window
     - gear
     - two beats, bit offset, row pair index, frame header
   * - coarse shift
     - gear
     - 989 bits of the window shifted by a multiple of 32
   * - row pair
     - gear
     - 2 x 479 information bits with the header, outer parity columns zero
   * - chunk
     - outer
     - the row pair and one 56-bit partial remainder per row
   * - outer output
     - outer
     - the row pair with outer parity
   * - staircase stage 1
     - sc_enc
     - the row pair, two 33-bit partial row remainders per row and the column remainder of each row
   * - line word
     - ldpc_enc
     - 1,152 coded bits
   * - buffer head
     - buf
     - the word offered on the line

The first line word of a frame is offered 10 cycles after the frame's first beat is accepted, with the path empty. A frame's last line word follows its beat 238 by 10 cycles at full rate.

Payload and scrambler
^^^^^^^^^^^^^^^^^^^^^

The skid buffer takes a beat whenever it has room and raises ``o_tx_tready`` from a register. The feed stage counts beats and repairs the packet length with three states (pass, pad, drop). It scrambles a whole beat at once, because payload bit ``n`` is bit ``n`` of the frame's PRBS31 and beat ``b`` holds bits ``1024b`` to ``1024b+1023``. Each output bit is the parity of the 31-bit state under a constant mask, and the state moves on by 1,024 steps per beat through a constant 31 x 31 matrix. The state is loaded with ``prbs_seed(mfc)`` for beat 0 of every frame. Both matrices are built at elaboration by running the generator on masks.

Gearbox
^^^^^^^

A row pair takes 958 payload bits, except pair 0 (702, after the header) and pair ``16m+15`` (902, before the outer parity). No pair ends exactly on a beat boundary and no pair spans more than two beats, so the window holds two beats and a bit offset into the first. A pair is issued when the beats it needs are in the window and a credit is free. A beat leaves the window when a pair reaches its end, and the last pair of a frame retires both beats, since the frame's payload ends 384 bits into beat 238. The next frame's first beat can enter in the same cycle, so frames follow one another with no gap.

The shifter is split at 32 bits over two stages, five multiplexer levels each. A single ten-level shifter with its select fan-out of about 1,000 loads per bit had almost no slack in the trial synthesis. The second stage also inserts the header and splits the 958 bits into two rows.

Outer encoder
^^^^^^^^^^^^^

The 32 rows of an outer codeword are its 16 row pairs. The running remainder advances by whole pairs as ``rem = rem x^958 + chunk mod GEN_OUTER``, where ``chunk`` is the pair's 958 bits at degrees 957 down to 0. The outer parity columns of the last pair are still zero when it arrives, so the remainder after that pair is the parity and is written into columns 423 to 478 of row ``32m+31`` (column ``478-d`` holds the coefficient of ``x^d``). The chunk reduction is a constant XOR network of 958 inputs, computed one stage ahead as a partial remainder per row, so the loop itself is a 56 x 56 constant matrix and two XORs. Pair ``16m`` starts the remainder from zero, so no reset is needed.

Staircase encoder
^^^^^^^^^^^^^^^^^

The parity of row ``r`` is the remainder mod ``GEN_SC`` of the row's 479 information bits (position ``512+c`` is ``x^(511-c)``) plus the column part of code ``(i, r)``, which is column ``r`` of the previous block. Two banks of 512 x 33 accumulators keep the column parts. While block ``i`` passes, each of its bits ``B[p][c]`` adds ``x^(1023-p) mod GEN_SC`` into column ``c`` of its own bank, and row ``r`` reads column ``r`` of the other bank. The values for rows ``2t`` and ``2t+1`` are stepped from pair to pair by ``x^-2`` and reloaded at pair 0. Pair 0 also overwrites instead of adding, so the accumulators need neither reset nor clearing. For the first block of a stream the read is forced to zero.

Information columns are added when the pair enters the encoder and the 33 parity columns one cycle later, once they exist. This is safe at the block boundary because pair 0 of the next block reads only columns 0 and 1, which depend on information bits alone, and parity columns are first read at pair 239. The row part is held as two partial sums per row and added to the column part in the next cycle, which keeps the XOR trees of the first stage one level shorter.

Inner encoder and line buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each parity bit is the XOR of the 16 information bits that ``check_info`` names, and the bits go to their line positions through ``info_line`` and ``PARITY_LINE``, codeword ``w`` in lanes ``288w`` to ``288w+287``. The encoder is pure wiring and four levels of XOR in front of its output register.

No register inside the path waits for the line. The gearbox issues a pair only against a credit, and a credit comes back when a line word is taken. The round trip is eight cycles at full rate, so the buffer holds eight words (its head and a ring of seven) and every word issued has a place in it. ``i_line_ready`` drives only the buffer and the credit counter.

Assertions
~~~~~~~~~~

The path carries concurrent assertions for the following rules.

- The source holds ``tvalid`` and its beat until accepted, except across a reset of the path.
- No handshake is offered while ``i_rst_n`` or ``i_tx_en`` is low.
- A line word offered and not taken stays unchanged, and so does every internal beat that waits.
- The skid buffer, the beat window and the line buffer never overflow or underflow, and credits are never returned beyond the limit.
- A frame's first beat enters the window exactly when the previous frame has issued its last pair, and a frame's last pair ends 384 bits into beat 238.
- Row pairs reach the staircase encoder in order, the first block after a reset opens a stream, and the stream-start flag does not change inside a block.
- The outer parity columns are empty before the outer encoder fills them, and no information bit reaching the inner encoder is unknown.

Resources and timing
~~~~~~~~~~~~~~~~~~~~

A trial synthesis of ``bfec_tx`` alone with the slow-corner RVT cells gave about 306,000 cells and 54,843 flops, and met the 2,083 ps clock by 18 ps on the layout estimate, with 40% of the period taken by each port. The tightest paths are the gating of ``o_tx_tready`` and ``o_line_valid`` by ``i_rst_n``, which runs from port to port (18 ps), the scrambler (36 ps) and the coarse shifter (46 ps). No layout was run.

.. list-table::
   :header-rows: 1

   * - Part
     - Flops
   * - column accumulators
     - 33,792
   * - line buffer
     - 9,224
   * - row pair stages (gear, outer, staircase)
     - about 5,300
   * - beat window and coarse shift
     - 3,077
   * - skid buffer and feed output
     - 3,117
   * - line word
     - 1,154
   * - control, credits, scrambler state, stepped row values
     - about 200

Verification
~~~~~~~~~~~~

The bench ``dv/units/tx/tb_tx.sv`` drives random packets and compares every line word, bit for bit, with the reference model's transmitter ``bfec_tx_frame``. The expected frame is built when a packet's first beat is accepted, from the first 239 beats of the packet with ``tkeep`` applied and zero padding, with the status seen at that handshake and the counter and start flag that the rules above give. The model is reset by the start flag, as the path is. A small C layer (``tb_tx.c``) holds the model's frame and hands it over a beat or a line word at a time, because a frame-sized DPI array unrolls into very large C++ under Verilator.

The bench also checks ``o_ev_frame`` in every cycle, the length events per packet, that no handshake is offered in reset, that the first beat after a reset is taken in the third cycle, that no word is missing or extra, and, in the full-rate case, that the line carries a word in every cycle and the first word comes at most 10 cycles after the first beat. After a reset or a cut every word on the line is also compared with the unsent words of the abandoned frames until the first frame of the new stream has left, and after a cut the first word must be word 0 of a frame that opens a stream.

The cut case clears ``i_tx_en`` after a chosen line word of the frame on the line (23 points from word 0 to word 255) or after a chosen payload beat (10 points from beat 0 to beat 238). The first disabled cycle comes 1 to 10 cycles after that point, and ``i_tx_en`` stays low for 1 to 4 cycles. Around each fall ``i_line_ready`` follows one of six patterns: random, high in the last enabled cycle and low in the first disabled one, low from six cycles before the fall so that the head is held and words are in flight, low across the fall, high in the last enabled cycle after two low cycles, and low for four cycles from the fall.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
     - Frames
     - Checks
   * - ``test-tx-full``
     - continuous payload and line, 4 frames back to back
     - 4
     - 2,136
   * - ``test-tx-gaps``
     - 30% then 8% idle payload cycles
     - 6
     - 3,577
   * - ``test-tx-ready``
     - line ready low 40% then 90% of cycles, status changing every cycle
     - 5
     - 5,483
   * - ``test-tx-random``
     - 20% idle payload, 25% line stalls, status changing every cycle
     - 6
     - 3,685
   * - ``test-tx-length``
     - packets of 239, 100, 239, 250, 1, 238, 240 and 239 beats, partial ``tkeep`` on short last beats
     - 8
     - 4,473
   * - ``test-tx-txen``
     - ``i_tx_en`` low with the line idle, after a packet's last beat with its frame still in the path, and for one cycle in mid-packet
     - 6 of 8
     - 4,652
   * - ``test-tx-reset``
     - random start state, a 3-cycle and a 1-cycle reset in mid-frame, a beat offered in the first cycle after each
     - 5 of 7
     - 3,914
   * - ``test-tx-cut``
     - 129 cuts of ``i_tx_en`` at line words and payload beats, line ready forced around each, 10% idle payload, 20% line stalls
     - 10 of 195
     - 76,484

The first seven pass in the simulator in two to four seconds each and ``test-tx-cut`` in about ten. All eight also pass with seeds 11 to 20, and the bench builds and passes under Verilator with a random start state. Faults planted by hand were caught in the header fields, the scrambler advance, the codeword boundary of the outer encoder, the first-block rule, the accumulator overwrite, the bank swap, the row stepping, the parity column order, the inner check wiring, the length repair, the ``tkeep`` mask, the beat retirement, the line buffer order, the frame event, the credit count, the gating by ``i_tx_en`` and the line buffer left out of the path reset. Three planted faults had no effect, and each was shown equivalent: the fine shift ignoring bit 0 (every offset is even), a span test of ``>=`` for ``>`` (no pair ends on a beat boundary) and the header read from the window instead of the coarse stage (it cannot change within a frame).

Not covered here: the multiframe counter wrap (65,536 frames), the path at the top level and in loopback through the receiver, line and branch coverage, a gate-level run, and a placed and routed timing check.
