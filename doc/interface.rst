Bradawl-FEC interface specification
===================================

Bradawl-FEC takes 1,152 five-bit LLRs a cycle from the equalizer, finds the frame, decodes the inner QC-LDPC, the staircase code and the outer BCH, and hands payload to the client on a 1,024-bit AXI4-Stream. The transmit path builds and encodes the same frame. Everything runs on one clock, ``i_clk``, with a synchronous active-low reset ``i_rst_n``. This document specifies what is seen at the ports, fully enough to build a reference model and tests from it. All numbers are fixed in ``rtl/common/bfec_pkg.sv``, ``bfec_gf_pkg.sv`` and ``bfec_ldpc_pkg.sv``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 480 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_llr_valid``
     - in
     - 1
     - an LLR word is present; there is no ready
   * - ``i_llr``
     - in
     - 1152 x 5
     - lane ``l`` in bits ``5l+4..5l``, two's complement (-16..15), positive means bit 0, scaled so that a noise-free bit is +-12
   * - ``o_rx_tvalid``, ``i_rx_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake of the payload output
   * - ``o_rx_tdata``
     - out
     - 1024
     - payload beat
   * - ``o_rx_tkeep``
     - out
     - 128
     - byte enables, all ones except on the last beat of a frame
   * - ``o_rx_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``o_rx_tuser``
     - out
     - 1
     - frame uncorrectable, meaningful on the tlast beat only
   * - ``i_tx_tvalid``, ``o_tx_tready``
     - in, out
     - 1, 1
     - AXI4-Stream handshake of the transmit payload
   * - ``i_tx_tdata``, ``i_tx_tkeep``, ``i_tx_tlast``
     - in
     - 1024, 128, 1
     - transmit payload beat
   * - ``o_line_valid``, ``i_line_ready``
     - out, in
     - 1, 1
     - handshake of the encoded line word
   * - ``o_line_bits``
     - out
     - 1152
     - encoded hard bits, lane ``l`` in bit ``l``
   * - ``i_psel``
     - in
     - 1
     - APB4 select
   * - ``i_penable``
     - in
     - 1
     - APB4 enable, high in the access phase
   * - ``i_pwrite``
     - in
     - 1
     - APB4 write, low for a read
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection type, accepted and ignored
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pslverr``
     - out
     - 1
     - APB4 transfer error
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

The transmit path takes one frame of payload per AXI4-Stream packet of 239 beats, in the payload bit order of `Payload output`_, and sends the encoded frame as 256 line words. A byte with ``i_tx_tkeep`` low is taken as zero. A packet that ends early is padded with zero payload bits and one that runs long is cut after beat 238, its later beats accepted and dropped, and both are counted as length errors. The status byte of the header is the ``TX_STATUS`` register in the cycle the packet's first beat is accepted. The multiframe counter starts at 0 and increments per frame. The line side stalls the path on ``i_line_ready`` low and the path waits for payload, so nothing is lost or repeated.

While ``i_rst_n`` is low or ``TX_EN`` is clear, the transmit path is held in reset and ``o_tx_tready`` and ``o_line_valid`` are low in every such cycle. Every frame not fully sent is abandoned, the counter restarts at 0, and the next frame opens a stream (start field set, previous block taken as zero). The first beat after the path leaves reset is taken as the start of a packet, so a source that was in mid-packet must restart at a packet boundary.

Frame format
------------

One frame is one staircase block ``B`` of 512 rows by 512 columns, bit ``B[r][c]``. Columns 0..478 carry information and columns 479..511 the staircase parity of the row. The information region (512 x 479 = 245,248 bits, row-major) holds 16 outer codewords. Outer codeword ``m`` (0..15) is rows ``32m..32m+31`` of the information region, 15,328 bits in row-major order, and its last 56 bits (row ``32m+31``, columns 423..478) are its parity.

The header is the first 256 information bits of codeword 0, row 0 columns 0..255.

.. list-table::
   :header-rows: 1

   * - Header bits (row 0 column)
     - Field
   * - 0..127
     - alignment word ``ALIGN_WORD``, bit ``i`` in column ``i``
   * - 128..143
     - multiframe counter, bit ``i`` in column ``128+i``
   * - 144..151
     - TX status byte, bit ``i`` in column ``144+i``
   * - 152..167
     - stream-start field: ``START_PATTERN`` (0, 1, 0, 1 ... from column 152) on a stream's first frame, zero otherwise
   * - 168..255
     - zero, checked by the receiver's hunt

The alignment word is ``128'h37bf42e81b7765571f0c8c438c296d52`` with bit ``i`` sent ``i``-th. It has weight 64 and a peak aperiodic autocorrelation sidelobe of 10 (as a +-1 sequence). A receiver reads the stream-start field as set when it differs from ``START_PATTERN`` in at most 3 bits. A contiguous run of inverted bits over a zero field differs from the pattern in about half of the run, so a burst cannot fake a start.

The payload is the 244,096 information bits that are neither header nor outer parity, in row-major order. Payload bit ``n`` is scrambled by XOR with bit ``n`` of an additive PRBS31 (x^31 + x^28 + 1) that restarts at every frame. The generator is a 31-bit register ``s`` whose output bit is ``s[30]`` and whose next state is ``{s[29:0], s[30] ^ s[27]}``. Its first state is ``{mfc[15:0], ~mfc[14:0]}``, where ``mfc`` is the frame's multiframe counter, so no seed is zero. Header and parity bits are not scrambled.

Inner code and line order
~~~~~~~~~~~~~~~~~~~~~~~~~

Inner codeword ``c`` (0..1023) carries the 256 information bits of row ``c/2``, columns ``256(c mod 2)`` to ``256(c mod 2)+255``, as information bits ``k`` = 0..255, followed by 32 parity bits. The codeword is sent as LLRs ``288c`` to ``288c+287`` of the frame, and input word ``t`` (0..255) carries LLRs ``1152t`` to ``1152t+1151`` in lanes 0..1151, so it holds codewords ``4t..4t+3`` and block rows ``2t`` and ``2t+1``.

Within a codeword, information bit ``k`` is sent at line position ``k`` for ``k < 128`` and ``k+32`` otherwise, and parity bit ``v`` at line position ``128+v``. The first 128 LLRs of every frame are therefore the alignment word.

The parity-check matrix is ``H = [C0 .. C7 | I32]`` with lifting 32. Circulant ``q`` is ``P^A(q) + P^(A(q)+D(q))`` with

.. list-table::
   :header-rows: 1

   * - q
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A(q)
     - 12
     - 31
     - 6
     - 24
     - 18
     - 31
     - 1
     - 20
   * - D(q)
     - 9
     - 11
     - 13
     - 15
     - 5
     - 3
     - 7
     - 1

Information bit ``k`` belongs to circulant ``q = (k mod 128) mod 8`` at offset ``o = 16 (k div 128) + (k mod 128) div 8``, so consecutive line positions walk across the eight circulants. Check ``i`` (0..31) contains, for every ``q``, the bits of circulant ``q`` at offsets ``(i + A(q)) mod 32`` and ``(i + A(q) + D(q)) mod 32``, and parity bit ``i``. These 17 bits are the check's slots 0..16, in the order circulant 0 first offset, circulant 0 second offset, circulant 1 first offset and so on, with the parity bit in slot 16. Parity bit ``i`` is the XOR of the 16 information bits of check ``i``.

Because every ``D(q)`` is odd, every information bit lies in one even and one odd check, so the even checks form layer 0 and the odd checks layer 1, and no bit appears twice in a layer. The ``D(q)`` are distinct and none is the negative of another modulo 32, so the girth is at least 6. The shifts were chosen so that inverting any run of 10 or more consecutive LLRs inside one codeword leaves at least 8 of its 32 checks unsatisfied. Inverting a whole codeword leaves all 32 unsatisfied because the row weight (17) is odd.

Staircase code
~~~~~~~~~~~~~~

Component code ``(i, r)`` of block index ``i`` and ``r`` in 0..511 is the 1,024 bits ``[B(i-1)[0..511][r], B(i)[r][0..511]]``, position ``p`` 0..511 from column ``r`` of the previous block and 512..1023 from row ``r`` of this block. It is BCH(2047,2014) over GF(2^11) with t = 3, shortened to 1,024 bits. Position ``p`` is the coefficient of ``x^(1023-p)``, so the parity (columns 479..511 of row ``r`` of ``B(i)``) holds the lowest degrees. The field polynomial is x^11 + x^2 + 1 and the generator is ``GEN_SC`` (the product of the minimal polynomials of alpha, alpha^3 and alpha^5). The syndrome of a code is 33 bits, ``{S5, S3, S1}`` with ``S1`` in bits 10..0, and a bit at position ``p`` contributes ``alpha^(j(1023-p))`` to ``Sj``. The set of the 512 codes with block index ``i`` is set ``i``. Before a stream's first block the transmitter takes the previous block as all zero.

Outer code
~~~~~~~~~~

Each outer codeword is BCH(16383,16327) over GF(2^14) with t = 4, shortened to 15,328 bits. Bit ``i`` of the codeword (row-major over its 32 rows of 479 information columns) is the coefficient of ``x^(15327-i)``. The field polynomial is x^14 + x^10 + x^6 + x + 1 and the generator ``GEN_OUTER`` is the product of the minimal polynomials of alpha, alpha^3, alpha^5 and alpha^7.

Receive path
------------

Framer
~~~~~~

The framer counts, on every valid word, the mismatches between the hard decisions (an LLR is a 1 when negative) at each of the 1,152 lane offsets and the alignment word. The 128-bit window at offset ``o`` is lanes ``o..1151`` of the word followed by lanes ``0..`` of the next valid word. A normal hit has at most ``T`` mismatches and an inverted hit at least ``128-T``. Gaps in ``i_llr_valid`` are not seen by the framer, which counts valid words only.

.. list-table::
   :header-rows: 1

   * - State
     - Behaviour
   * - HUNT
     - takes the lowest offset whose hit qualifies (below), records offset and polarity, and moves to LOCK at once when ``N_LOCK`` is 0 or 1, otherwise to PRESYNC with one hit counted. A word with no qualified hit gives no hit
   * - PRESYNC
     - checks only the recorded position, 256 valid words after the last one. A hit of the recorded polarity counts, and ``N_LOCK`` consecutive hits move to LOCK. Anything else returns to HUNT
   * - LOCK
     - checks only the locked position, on the hard decisions as received, as in HUNT. A hit of the current polarity clears the miss count. A hit of the other polarity is a slip when the other three codewords of the frame's first word fail more than 48 of their 96 checks in the current polarity: the polarity toggles from that frame on and a slip is counted. Any other result is a miss, and ``N_LOSS`` consecutive misses return to HUNT

A hit at offset ``o`` qualifies when it is the lowest hit among offsets ``32g..32g+31`` with ``g = o div 32``, and at most 22 of the 88 zero bits of the header (row 0 columns 168..255, lanes ``o+200..o+287`` of the same two words) read as 1 in the hit's polarity. A bit reads as 1 when its LLR is below zero for a normal hit and above zero for an inverted one, so a zero LLR reads as 0 either way.

The word whose check returns the machine to HUNT is not searched again, and the hunt resumes with the next valid word. A slip clears the miss count. An ``n_lock`` or ``n_loss`` of 0 acts as 1. Only the slip test takes the hard decisions of the LLRs as they would leave the framer in the current polarity, so an erased (zero) LLR reads as 0 in either polarity.

Frames are released only in LOCK, beginning with the frame whose alignment word completed the lock, and a frame that meets the ``N_LOSS``-th miss is not released. When lock is lost, the end of the stream is marked inside the receive path in the slot where that frame's first word would have left, so the last released frame is finished without a right neighbour. A released frame leaves the framer as 256 words, each the frame-aligned lanes ``o..1151`` of one valid word and ``0..o-1`` of the next. Under inverted polarity every LLR is negated, and -16 becomes +15. The slip test reads the parity checks of codewords 1, 2 and 3 because a burst over the alignment word does not invert them, while a real slip does.

Inner decoder
~~~~~~~~~~~~~

The inner decoder runs three iterations of layered normalized min-sum, layer 0 then layer 1 in each, on four codewords a cycle. Its arithmetic is exact, as follows.

- Posteriors ``P`` are 8-bit and saturate at -127 and +127. They start at the channel LLR.
- For a check in the current layer, every slot ``s`` gets ``Q(s) = sat(P - R_old(s))``, where ``R_old`` is the message the same check sent in the previous iteration (zero in the first).
- The magnitude ``m(s) = min(|Q(s)|, 31)``. ``min1`` is the smallest ``m`` of the 17 slots, ``idx`` the lowest slot holding it, and ``min2`` the smallest ``m`` of the other 16 slots.
- The sign of ``Q`` is 1 when ``Q < 0``. The check's parity ``S`` is the XOR of the 17 signs.
- The new message to slot ``s`` has magnitude ``n - (n >> 2)`` with ``n = min2`` for ``s = idx`` and ``min1`` otherwise (normalization by 0.75, rounded up), and sign ``S`` XOR the sign of ``Q(s)``.
- The slot's posterior becomes ``sat(Q(s) + R_new(s))``.

Per codeword the decoder reports the posteriors of the 256 information bits, the channel hard decision of each, and the number of checks (0..32) that the channel hard decisions of all 288 bits leave unsatisfied.

Soft-to-hard handoff
~~~~~~~~~~~~~~~~~~~~

The hard bit is 1 when the posterior is negative. The reliability bit is 1 when ``|P| >= REL_THRESH`` and the codeword is not part of a burst. A channel LLR entering the inner decoder is saturated when its magnitude is at least 15 (-16, -15 or 15). With ``R = N_BURST``, a codeword is part of a burst when

- it holds a run of at least ``R`` consecutive saturated LLRs in line order,
- the saturated run at its end and the one at the start of the next codeword in line order within the same stream (across word and frame boundaries) are both non-empty and together, each counted up to 15, at least ``R`` long, which marks both codewords, or
- its own unsatisfied count, or that of the codeword before or after it in line order within the same stream, is at least 20.

``R = 0`` marks every codeword and ``R`` of 16 or more turns the first two tests off. Before the first codeword of a stream and after the last, the missing neighbour counts as a saturated run of 15 and as an unsatisfied count below 20. An inner correction is an information bit whose hard bit differs from its channel hard decision. The stream-start flag of a block is read from the hard bits of its header field.

Receive configuration
---------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``rx_en``
     - 1
     - receive path enabled; clearing it holds the receive path in reset
   * - ``fr_thresh`` (``T``)
     - 24
     - accepted alignment-word mismatches, at most 63, because from 64 on a window of zero LLRs is a hit and a loss of signal never loses lock
   * - ``n_lock``
     - 2
     - consecutive hits to lock, counting the first
   * - ``n_loss``
     - 4
     - consecutive misses to lose lock
   * - ``rel_thresh``
     - 24
     - posterior magnitude at and above which a bit is reliable
   * - ``n_burst``
     - 10
     - saturated LLRs in a run that marks a codeword as part of a burst

With five-bit channel LLRs and three iterations a posterior stays within +-40, so thresholds above 40 would mark every bit unreliable and disable the veto.

Every codeword touched by a run of ``N_BURST`` or more saturated LLRs is part of a burst, wherever the run starts. The rule assumes the input scale of `Ports`_, at which about 30% of AWGN LLRs saturate near the operating point, so it also marks a few AWGN codewords. The share is reported by ``make test-model-burst``, which also shows how it grows at larger input scales.

.. include:: regs.rst

Payload output
--------------

Every frame that the framer releases leaves as one AXI4-Stream packet of 239 beats, in input order, once. Payload bit ``n`` (descrambled) is bit ``n mod 1024`` of beat ``n div 1024``. The last beat carries 384 bits, ``o_rx_tkeep`` is ``48`` ones from bit 0 on it and all ones on every other beat, and the unused bits of the last beat are zero. ``o_rx_tvalid`` and the beat are held until accepted. ``o_rx_tuser`` is meaningful on the tlast beat and is set when the frame is uncorrectable:

- an outer codeword of the frame could not be corrected,
- the row-code consistency check failed (below),
- the corrected alignment word differs from ``ALIGN_WORD``, or
- the frame is the first of a stream and an outer codeword of it needed more than two corrections.

A frame with ``o_rx_tuser`` clear matches the transmitted payload. The receiver descrambles with the multiframe counter of the corrected header, or with the previous frame's counter plus one when codeword 0 could not be corrected. For the first frame after reset, which has no previous frame, the counter is taken from the received header as it stands.

The consistency check requires that, after outer correction, every row code of the block has a zero syndrome. It is skipped for a block whose own set was never decoded (the first block of a stream, or a block whose header sets the stream-start flag), and then the last rule of the list above applies instead.

The output buffer holds 512 beats. A frame is accepted when, in the cycle its first row pair leaves the staircase window, at most 273 beats (512 less 239) of earlier frames have not yet been accepted on the AXI port, counting the beats in the read prefetch and the output register. Otherwise the whole frame is dropped and counted. A partial frame never leaves. With the client holding ``o_rx_tready`` low one cycle in eight, the port carries 224 beats per 256 cycles against 239 beats per frame, so at 100% input valid frames are dropped (about one in 16 once the buffer has filled). The sustainable input duty at that backpressure is 93.7%, above the 87.4% of a 400 Gb/s payload.

Reset
-----

``i_rst_n`` resets the whole block. Clearing ``rx_en`` holds the receive path in reset while the rest runs. A receive-path reset discards every frame in progress. An output packet that has begun is not cut: it ends with a tlast beat that has ``o_rx_tuser`` set. A beat already offered when ``rx_en`` falls stays until it is accepted. If it was not a tlast beat, a closing beat follows with tlast and tuser set, tkeep all ones and zero data. While the receive path is in reset, ``i_llr`` is ignored and ``o_rx_tvalid`` is low apart from a beat already offered and such a closing beat.

No port accepts a transfer while the logic behind it is in reset. A single cycle with ``i_rst_n`` low is a complete reset.

Nothing that the receive path holds before a reset is used after it. The first frame released after a receive-path reset starts a new stream, as after a relock. Its staircase predecessor is taken as absent, so its own set is not decoded, its consistency check is skipped and the last rule of the list in `Payload output`_ applies, whether or not its header sets the stream-start field. Every later frame of the stream is decoded as usual.

Reset timing
~~~~~~~~~~~~

The paths take registered copies of ``i_rst_n`` and of ``RX_EN``, so their registers enter and leave reset one cycle after the port that feeds them closes or opens. The output stage is the exception for ``RX_EN``, which it follows in the same cycle as the register. A unit is in reset in a cycle when its reset input is low in that cycle, and its registers hold their reset values from the next cycle on. Below, ``c`` is the first cycle with ``i_rst_n`` low, ``r`` the first cycle with ``i_rst_n`` high again, and ``a`` the cycle of the access phase of a write to ``CTRL``. ``RX_EN`` and ``TX_EN`` read the written value from cycle ``a+1``.

The LLR port accepts a word in exactly the cycles in which ``i_rst_n`` is high and ``RX_EN`` is 1. Every other word is dropped and counted nowhere. An accepted word waits one cycle in the input register, and the framer to the outer decoder run in reset in the cycle after every cycle in which the port is closed, so the first word after a reset meets them as they leave it.

.. list-table:: Receive path around a reset
   :header-rows: 1
   :widths: 22 20 20 38

   * - Event
     - Words on ``i_llr``
     - Framer to outer decoder
     - Output stage and ``o_rx_tvalid``
   * - ``i_rst_n`` falls in ``c``
     - ``c-1`` is the last accepted
     - in reset from ``c+1``
     - in reset from ``c+1``. A beat can still be accepted in ``c``, and ``o_rx_tvalid`` is low from ``c+1``
   * - ``i_rst_n`` rises in ``r``
     - ``r`` is the first accepted
     - in reset up to ``r``, running from ``r+1``
     - in reset up to ``r``, ``o_rx_tvalid`` low up to ``r``
   * - ``RX_EN`` cleared, access phase in ``a``
     - ``a`` is the last accepted
     - in reset from ``a+2``
     - held in reset from ``a+1``, apart from the output register and its closing beat
   * - ``RX_EN`` set, access phase in ``a``
     - ``a+1`` is the first accepted
     - in reset up to ``a+1``, running from ``a+2``
     - running from ``a+1``

For example, with ``i_rst_n`` low in cycles 100 to 107, the word of cycle 99 is the last one taken (its frame is discarded with the rest), the words of cycles 100 to 107 are dropped, and a stream whose alignment word starts at lane 0 in cycle 108 is found from that word. The receive units are in reset in cycles 101 to 108.

The transmit path accepts a payload beat and offers a line word in a cycle only when ``i_rst_n`` is high and ``TX_EN`` is 1 in that cycle and in the one before. Its registers are in reset in the cycle after every cycle in which ``i_rst_n`` is low or ``TX_EN`` is 0. After a write that sets ``TX_EN`` in ``a``, ``o_tx_tready`` and ``o_line_valid`` can rise in ``a+2`` at the earliest, and after a write that clears it they are low from ``a+1``. With ``i_rst_n`` they are low from ``c`` to ``r``, and ``TX_EN`` is 0 after every reset.

The register file takes ``i_rst_n`` directly, as `Registers`_ describes.
