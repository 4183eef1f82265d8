Inner LDPC decoder
------------------

``bfec_ldpc_dec`` decodes four (288,256) inner codewords every cycle. Its three iterations of layered normalized min-sum are unrolled into six layer stages (layer 0, layer 1, three times), each of three clock stages, with one check-node unit per check and codeword. A word enters and leaves every cycle, nothing stalls, and the latency is fixed: a word presented with ``i_valid`` in cycle ``t`` leaves with ``o_valid`` in cycle ``t + 19``.

The arithmetic is bit-exact with the interface specification, section "Inner decoder", and the code and line order are those of section "Inner code and line order".

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_ldpc_dec_pkg.sv``
     - pipeline shape, the sign-magnitude and message types, code-order index functions
   * - ``bfec_ldpc_dec.sv``
     - control pipeline, input register, lane reordering, the 24 layer stages, message and sign delays
   * - ``bfec_ldpc_layer.sv``
     - one layer stage of one codeword: 16 check-node units and the other layer's parity bits
   * - ``bfec_ldpc_cnu.sv``
     - one check of one layer, three clock stages
   * - ``bfec_ldpc_syndrome.sv``
     - checks left unsatisfied by the channel hard decisions, three clock stages
   * - ``bfec_ldpc_delay.sv``
     - data delay line whose stages load only behind a valid word

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_valid``, ``i_tag``
     - in
     - 1, ``word_tag_t``
     - one frame-aligned word from the framer
   * - ``i_eos``
     - in
     - 1
     - end of stream, passed through whether or not ``i_valid`` is set
   * - ``i_llr``
     - in
     - 1152 x ``llr_t``
     - lanes ``288w`` to ``288w + 287`` are codeword ``w`` in line order
   * - ``o_valid``, ``o_tag``, ``o_eos``
     - out
     - 1, ``word_tag_t``, 1
     - ``i_valid``, ``i_tag`` and ``i_eos`` after the latency
   * - ``o_cw``
     - out
     - 4 x ``ldpc_cw_t``
     - codeword ``w``: posteriors and channel hard decisions of information bits 0..255, unsatisfied count

Code order
~~~~~~~~~~

Inside the decoder the posteriors of a codeword are kept in code order: information bit ``k`` at index ``k`` and parity bit ``i`` at index ``256 + i``. The input lanes are put into this order by wiring, so the information posteriors leave already indexed by ``k``. Slot ``s`` of check ``i`` is ``check_info(i, s)`` for ``s < 16`` and ``256 + i`` for slot 16. Both are constants at elaboration, and every layer stage is a fixed permutation of wires around its check-node units.

Pipeline
~~~~~~~~

Register stage 0 holds the input word. Layer stage ``k`` (0..5) works on layer ``k mod 2`` of iteration ``k div 2`` and occupies register stages ``3k + 1`` to ``3k + 3``. Stage 18, the update register of layer stage 5, drives ``o_cw``.

.. list-table::
   :header-rows: 1

   * - Register stage
     - Contents
   * - 0
     - LLRs and tag
   * - ``3k + 1``
     - Q of the 17 slots of every check, sign-magnitude
   * - ``3k + 2``
     - Q again, with ``min1``, ``min2``, ``idx`` and the check parity ``S``
   * - ``3k + 3``
     - new posteriors, and the new message of every check
   * - 1 to 3
     - channel check parities, group counts of 8 checks, unsatisfied count
   * - 1 to 18
     - channel hard decisions of the 256 information bits, and later the unsatisfied count

The parity bits of the other layer do not pass through the check-node units. Each layer stage carries them through a three-stage delay so that they stay aligned with the rest of the codeword.

Every datapath register of stage ``t`` loads only when stage ``t - 1`` holds a valid word. A gap in ``i_valid`` therefore moves down the pipe as a bubble and leaves the data registers as they were, which saves their clock power at the 87% input duty of a 400 Gb/s payload. The message and sign delay lines load on the same enables, so they stay aligned with their codeword across any gap pattern.

Check-node unit
~~~~~~~~~~~~~~~

The first stage forms ``Q = sat(P - R_old)`` for the 17 slots, where ``R_old`` has magnitude ``mag2`` in slot ``idx`` and ``mag1`` elsewhere and the stored sign. Both ``P - R_old`` and ``R_old - P`` are formed, and the sign of the first picks the magnitude, so the stage has one carry chain. Q is registered in sign-magnitude form (1 + 7 bits). It is never negative zero, because its sign is taken from ``P - R_old < 0``.

The second stage takes ``m = min(|Q|, 31)``, which in sign-magnitude is two gates (bits 6 and 5 of ``|Q|`` force 31). A pairwise tree of five levels finds ``min1``, ``min2`` and ``idx``. Each node keeps ``(min1, min2, idx)``, lower slots sit on the left, and a tie goes to the left, so ``idx`` is the lowest slot holding ``min1``. The parity slot has no partner at the first level and moves up until the last merge. The check parity ``S`` is the XOR of the 17 signs. This is the critical stage.

The third stage normalizes both minima once (``n - (n >> 2)``), picks the magnitude for each slot, and forms ``Q + R_new`` for both signs of Q in parallel. With ``r`` the message as seen from a positive Q, the result is ``sat(|Q| + r)`` for a positive Q and ``sat(-|Q| - r)`` for a negative one. The same stage registers the message for the next iteration.

Message storage
~~~~~~~~~~~~~~~

A check message is kept compressed in 32 bits.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``mag1``
     - 5
     - normalized ``min1``, 0..24
   * - ``mag2``
     - 5
     - normalized ``min2``, 0..24, sent to slot ``idx``
   * - ``idx``
     - 5
     - slot of ``min1``
   * - ``sign``
     - 17
     - sign of the message to each slot, ``S`` XOR the sign of ``Q``

The message of layer stage ``k`` is written in stage ``3k + 3`` and delayed three cycles, so it is presented to the first stage of layer stage ``k + 2``, the same layer one iteration later, in the same cycle as its codeword. The magnitudes are stored normalized, so the Q stage needs no normalization. Layer stages 0 and 1 read an all-zero message, which decodes to ``R_old = 0``. One check-node module then serves every stage, and synthesis removes the logic that the constant makes dead. The messages of the last iteration feed nothing and are removed as well. Full 17-slot messages of 6 bits would need 102 bits per check instead of 32.

Value ranges
~~~~~~~~~~~~

The widths are those of the specification. With 5-bit channel LLRs, neither the ``+-127`` clamp nor the magnitude limit of 31 can act, because every check holds its own parity bit, which lies in no other check.

- The Q of a parity bit is its channel LLR, so ``|Q| <= 16`` in slot 16 and ``min1 <= 16`` in every check.
- An information bit receives at most 12 from each of its two checks, and a parity bit at most 24.
- So ``|Q| <= 28`` for every slot, and ``|P| <= 40`` for every bit.

The saturated-input test reaches ``|P| = 40``. We keep the clamps as specified, since they cost little, but their branches are never taken and need a coverage exclusion with this reason. A 7-bit posterior pipeline would stay bit-exact under this bound and save about 20,000 flops, at the price of tying the widths to the LLR width.

The tie rule cannot be seen at the outputs either. When two slots tie for ``min1``, ``min2`` equals ``min1`` and every slot receives the same magnitude, whichever slot ``idx`` names. A mutant of either clamp or of the tie comparison is therefore equivalent.

Channel outputs
~~~~~~~~~~~~~~~

The channel hard decision of a bit is the sign bit of its LLR. ``bfec_ldpc_syndrome`` forms the 32 check parities from the 288 hard decisions in stage 1, counts them in four groups of 8 in stage 2 and adds the groups in stage 3. The count and the 256 information hard decisions are then delayed to stage 18 beside the posteriors.

Control and reset
~~~~~~~~~~~~~~~~~

``valid`` and ``eos`` run down shift registers, one stage per register stage, with the synchronous reset. ``eos`` is shifted every cycle, so it leaves after the latency with or without a valid word. The tag loads with the data. A reset clears every valid and eos stage, so the words in flight are dropped and the outputs are idle from the cycle after reset is sampled. A word presented in the first cycle after reset is taken. No datapath register is reset.

Size and timing
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
   * - input register
     - 5,760
   * - layer stages, 24 x (16 check-node units of 456 flops, and 384 parity delay)
     - 184,320
   * - message delays, 16 x 1,536
     - 24,576
   * - channel hard decisions, 4 x 18 x 256
     - 18,432
   * - unsatisfied counts and control
     - 804
   * - written in the RTL
     - 233,892

We synthesized the whole decoder at the ASAP7 slow corner with RVT cells and the 2.083 ns clock. It came to 220,084 registers and 1.51 million cells (0.195 square millimetres). That is fewer registers than written, because synthesis removes the last iteration's messages and parity posteriors and the constant high bits of the first layer stages. The clock was met on the synthesis layout estimate, with the worst path in the min tree of the second stage, and a build for speed was estimated at about 1 ns to spare. No layout has been run. Each stage enable fans out to about 12,000 flops and will need a buffer tree or clock gates.

Verification
~~~~~~~~~~~~

The bench in ``dv/units/ldpc`` compares every valid word bit-exactly with the reference model (``bfec_ldpc_decode``, over DPI). It drives segments of back-to-back words and segments with 20% to 70% gaps, unknown data in the gaps, random ``eos`` pulses, and one reset in mid-traffic followed by a word in the first cycle after it. Every cycle ``o_valid`` and ``o_eos`` are compared with the inputs one latency earlier, and every valid word's tag, posteriors, hard decisions and unsatisfied counts with the expected values. The package test works from ``bfec_ldpc_pkg`` alone.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``test-ldpc-pkg``
     - H built from the shifts and the line order, checked against ``check_info``, layers, girth, rank, 2,000 encodings, all 39,060 runs of 10 or more inverted positions
     - girth 8, rank 32, every syndrome zero, at least 8 checks unsatisfied (run 0..29), whole codeword 32
   * - ``test-ldpc-random``
     - 4,000 words of uniform LLRs, a quarter of the codewords within -2..2, decoder started from a random flop state
     - pass
   * - ``test-ldpc-awgn``
     - 4,000 words of encoded random information, mean 6, noise sigma 2.0 to 3.0
     - pass, 1.06% of the information bits wrong on the channel and 0.21% after decoding
   * - ``test-ldpc-sat``
     - 4,000 words at -16 and +15: codewords, codewords with a wrong-sign run, inverted codewords, random signs, runs of -1..1
     - pass
   * - ``test-ldpc-zero``
     - 500 all-zero words
     - pass

The simulator runs the bench at about 1,600 cycles a second with the model and the checks, after about 3 s of compilation. Verilator takes about 45 s to lint the decoder on an idle machine, because it treats each of the 384 check-node units on its own.
