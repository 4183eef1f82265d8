Inner LDPC decoder
------------------

``bfec_ldpc_dec`` decodes four (288,256) inner codewords every cycle. Its three iterations of layered normalized min-sum are unrolled into six layer stages (layer 0, layer 1, three times), each of four clock stages, with one check-node unit per check and codeword. A word enters and leaves every cycle, nothing stalls, and the latency is fixed: a word presented with ``i_valid`` in cycle ``t`` leaves with ``o_valid`` in cycle ``t + 25``.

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
     - control pipeline, tag delay, input register, lane reordering, one ``bfec_ldpc_codeword`` per codeword
   * - ``bfec_ldpc_codeword.sv``
     - one codeword: the six layer stages, their message delays, the channel hard decisions and the unsatisfied count
   * - ``bfec_ldpc_layer.sv``
     - one layer stage of one codeword: its message register, 16 check-node units and the other layer's parity bits
   * - ``bfec_ldpc_cnu.sv``
     - one check of one layer, four clock stages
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
     - ``288 * CODEWORDS`` x ``llr_t``
     - lanes ``288w`` to ``288w + 287`` are codeword ``w`` in line order
   * - ``o_valid``, ``o_tag``, ``o_eos``
     - out
     - 1, ``word_tag_t``, 1
     - ``i_valid``, ``i_tag`` and ``i_eos`` after the latency
   * - ``o_cw``
     - out
     - ``CODEWORDS`` x ``ldpc_cw_t``
     - codeword ``w``: posteriors and channel hard decisions of information bits 0..255, unsatisfied count

The parameter ``CODEWORDS`` (default ``CW_PER_CYCLE``, 4) sets the number of codewords decoded per cycle. The product uses the default. Smaller values exist to lay the decoder out at a reduced size (see Sub-module builds), and ``test-ldpc-reduced`` runs the bench on one codeword a cycle.

Code order
~~~~~~~~~~

Inside the decoder the posteriors of a codeword are kept in code order: information bit ``k`` at index ``k`` and parity bit ``i`` at index ``256 + i``. The input lanes are put into this order by wiring, so the information posteriors leave already indexed by ``k``. Slot ``s`` of check ``i`` is ``check_info(i, s)`` for ``s < 16`` and ``256 + i`` for slot 16. Both are constants at elaboration, and every layer stage is a fixed permutation of wires around its check-node units.

Pipeline
~~~~~~~~

Register stage 0 holds the input word. Layer stage ``k`` (0..5) works on layer ``k mod 2`` of iteration ``k div 2`` and occupies register stages ``4k + 1`` to ``4k + 4``. Stage 24, the update register of layer stage 5, drives ``o_cw``.

.. list-table::
   :header-rows: 1

   * - Register stage
     - Contents
   * - 0
     - LLRs and tag
   * - ``4k + 1``
     - Q of the 17 slots of every check, sign-magnitude
   * - ``4k + 2``
     - Q again, the five nodes left after two tree levels with the comparisons of the third, and the check parity ``S``
   * - ``4k + 3``
     - Q again, ``min1``, ``min2``, ``idx`` and ``S``
   * - ``4k + 4``
     - new posteriors, and the new message of every check
   * - 1 to 3
     - channel check parities, group counts of 8 checks, unsatisfied count
   * - 1 to 24
     - channel hard decisions of the 256 information bits, and from stage 4 the unsatisfied count

A layer stage takes 4 cycles, an iteration 8, and the decoder 25 (the input register and six layer stages). The fourth stage added 6 cycles to the decoder, and so to the receive path's latency from a frame's last input to its last output. With three more cycles from the registered input, the handoff's release stage and the framer's qualification stage, that latency is 1,647 cycles at full rate in ``make test-top-full-rate``, against 1,638 before these changes and the limit of 1,800.

Every datapath register of stage ``t`` loads only when stage ``t - 1`` holds a valid word. A gap in ``i_valid`` therefore moves down the pipe as a bubble and leaves the data registers as they were, which saves their clock power at the 87% input duty of a 400 Gb/s payload. The delay lines below load on the same enables, so they stay aligned with their codeword across any gap pattern.

Delay lines
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Delay
     - Carries
     - Stages
     - Depth
   * - ``valid``, ``eos``
     - input valid and end of stream, shifted every cycle, with reset
     - 0 to 24
     - 25
   * - tag
     - ``word_tag_t`` of the word
     - 0 to 24
     - 25
   * - channel hard decisions
     - sign of the LLR of the 256 information bits
     - 1 to 24
     - 24
   * - unsatisfied count
     - output of ``bfec_ldpc_syndrome``
     - 4 to 24
     - 21
   * - message of layer stage ``k`` (``k`` = 0..3)
     - 16 messages of 32 bits, to layer stage ``k + 2``, whose input register is the last stage
     - ``4k + 5`` to ``4k + 8``
     - 4
   * - other layer's parity, in each layer stage
     - posteriors of the 16 parity bits that the stage does not update
     - ``4k + 1`` to ``4k + 4``
     - 4

The message of layer stage ``k`` is written in stage ``4k + 4``. After four more stages it sits in stage ``4k + 8``, beside the posteriors that enter layer stage ``k + 2``, so the Q stage of the same layer one iteration later reads it in the same cycle as its codeword. Layer stages 4 and 5 write messages that feed nothing, and synthesis removes them.

Check-node unit
~~~~~~~~~~~~~~~

The first stage forms ``Q = sat(P - R_old)`` for the 17 slots, where ``R_old`` has magnitude ``mag2`` in slot ``idx`` and ``mag1`` elsewhere and the stored sign. Both ``P - R_old`` and ``R_old - P`` are formed, and the sign of the first picks the magnitude, so the stage has one carry chain. Q is registered in sign-magnitude form (1 + 7 bits). It is never negative zero, because its sign is taken from ``P - R_old < 0``.

The minimum tree is split over the second and third stages. The tree takes ``m = min(|Q|, 31)``, which in sign-magnitude is two gates (bits 6 and 5 of ``|Q|`` force 31). A pairwise tree of five levels finds ``min1``, ``min2`` and ``idx``. Each node keeps ``(min1, min2, idx)``, lower slots sit on the left, and a tie goes to the left, so ``idx`` is the lowest slot holding ``min1``. The parity slot has no partner at the first level and moves up until the last merge.

A merge is three comparisons (left ``min1`` against right ``min1``, and each side's ``min2`` against the other side's ``min1``) followed by multiplexers. The register cuts the third level between the two.

- The second stage runs the first two levels, which take the 17 leaves to 9 nodes and then 5, and the comparisons of the third. It registers the five nodes, which cover slots 0 to 3, 4 to 7, 8 to 11, 12 to 15 and 16, with the three comparison bits of each of the two merges. It also registers the check parity ``S``, the XOR of the 17 signs.
- The third stage finishes the third level with the registered comparisons, runs the last two levels (3 nodes to 2, then 1) and registers ``min1``, ``min2`` and ``idx`` with ``S``.

The fourth stage normalizes both minima once (``n - (n >> 2)``), picks the magnitude for each slot and forms ``Q + R_new`` for both signs of Q in parallel. With ``r`` the message as seen from a positive Q, the result is ``sat(|Q| + r)`` for a positive Q and ``sat(-|Q| - r)`` for a negative one. The same stage registers the message for the next iteration.

The cut inside the third level and the normalization in the fourth stage balance the three stages. A cut after three whole levels with the normalization in the third stage left the second stage with 482 ps and the third with 806 ps in a check-node unit alone, and the second stage lost most of that in a larger build (see Size and timing).

Q is carried through stages 2 and 3 unchanged, because the fourth stage needs its sign and magnitude. The split adds 218 flops to each check-node unit as written, 136 of them for the extra copy of Q, or about 84,000 in the decoder. Synthesis removes 22 of them, the constant ``min2`` and ``idx`` of the parity slot's node and the upper ``idx`` bits of the other four.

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

The magnitudes are stored normalized, so the Q stage needs no normalization. Layer stages 0 and 1 read an all-zero message, which decodes to ``R_old = 0``. One check-node module then serves every stage, and synthesis removes the logic that the constant makes dead. Full 17-slot messages of 6 bits would need 102 bits per check instead of 32.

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

The channel hard decision of a bit is the sign bit of its LLR. ``bfec_ldpc_syndrome`` forms the 32 check parities from the 288 hard decisions in stage 1, counts them in four groups of 8 in stage 2 and adds the groups in stage 3. The count and the 256 information hard decisions are then delayed to stage 24 beside the posteriors.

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
   * - layer stages, 24 x (16 check-node units of 674 flops, and 512 parity delay)
     - 271,104
   * - message delays, 16 x 2,048
     - 32,768
   * - channel hard decisions, 4 x 24 x 256
     - 24,576
   * - unsatisfied counts and control
     - 1,020
   * - written in the RTL
     - 335,228

Synthesis removes the last iteration's messages and parity posteriors and the constant high bits of the first layer stages, so it keeps fewer registers than written.

The three-stage unit, synthesized whole, came to 220,084 registers and 1.51 million cells. Its worst path ran from ``u_cnu.q_r`` to ``u_cnu.root_r`` through 36 levels of the minimum tree, with 8 ps of slack by the synthesis estimate and -278 ps with an ideal clock. The tree was split over two stages for that reason.

We then synthesized ``bfec_ldpc_cnu``, ``bfec_ldpc_layer`` and ``bfec_ldpc_codeword`` alone, each as the top of the unit's file lists with the common constraints and the slow-corner RVT libraries of ``make synth-bfec_ldpc_dec``. The whole decoder was not synthesized again. Slacks are with an ideal clock unless marked as the synthesis estimate.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Path
     - Levels
     - Slack (ps)
   * - ``bfec_ldpc_cnu``, three stages
     - 3,944
     - 456
     - ``q_r`` to ``root_r``, the whole tree
     - 36
     - 76
   * - ``bfec_ldpc_cnu``
     - 4,522
     - 652
     - ``q_r`` to ``decision_r``, two tree levels and the third level's comparisons
     - 23
     - 698
   * -
     -
     -
     - ``decision_r`` to ``min2_r``, the rest of the tree
     - 17
     - 753
   * -
     -
     -
     - ``min1_r`` to ``o_post``, the update
     - 21
     - 725
   * -
     -
     -
     - ``i_msg`` to ``q_r``, from the port
     - 18
     - 173
   * - ``bfec_ldpc_layer``
     - 75,154
     - 11,456
     - ``i_post`` to ``q_r``, from the port
     -
     - 402
   * -
     -
     -
     - ``i_enable`` to ``min2_r``, from the port (estimate)
     -
     - 127
   * - ``bfec_ldpc_codeword``
     - 440,523
     - 75,572
     - ``min2_r`` to ``o_post``, the worst path
     -
     - 397
   * -
     -
     -
     - ``min1_r`` to ``o_post``, the worst between registers (estimate)
     -
     - 183
   * -
     -
     -
     - ``i_enable`` to ``o_post``, from the port (estimate)
     -
     - 53
   * - ``bfec_ldpc_dec``, ``CODEWORDS`` = 1
     - 435,867
     - 76,416
     - ``min1_r`` to ``o_post``, the worst path
     -
     - 394
   * -
     -
     -
     - ``parity_r`` to ``o_post``, the worst between registers (estimate)
     -
     - 128
   * -
     -
     -
     - ``q_r`` to ``decision_r``, the lower tree (estimate)
     -
     - 157
   * -
     -
     -
     - ``valid_r`` through a stage enable to ``q_r`` (estimate)
     -
     - 206

The codeword and one-codeword builds were synthesized before the last message stage moved into the layer stage. The move changes neither their register count nor their paths.

The three-stage tree gave 76 ps in a check-node unit alone and -278 ps in the whole decoder, so a path in the decoder can lose about 350 ps against the module alone. In the codeword build and the one-codeword decoder the stages keep at least 394 ps with an ideal clock and 128 ps by the estimate. A first version cut the tree after three whole levels and normalized in the third stage. It kept 482 ps in a check-node unit alone, but only 187 ps (63 ps by the estimate) in the codeword build, so the cut was moved.

The Q stage is the longest path of a check-node unit taken alone, because its message arrives at an input port with 40% of the period already spent. Inside the decoder, and in a layer stage taken alone, it starts at a message register. Before that register was moved into the layer stage, a layer stage alone missed by 84 ps on this path with an ideal clock. The enable ports of a layer or codeword build carry the port budget and a fan-out of about 3,000 flops each, which leaves them 53 to 127 ps by the estimate. Inside the decoder the enables start at registers.

A stage enable fans out to as many as 15,000 flops in the decoder and will need a buffer tree or clock gates.

Sub-module builds
~~~~~~~~~~~~~~~~~

The decoder has well over a million cells, far too many to lay out whole, so it is built from modules that can each be synthesized and laid out as a top with the common constraints. Every one of them has registered outputs and takes its inputs into a register or into the Q stage.

.. list-table::
   :header-rows: 1

   * - Top
     - Parameters
     - Contents
   * - ``bfec_ldpc_cnu``
     - none
     - one check-node unit
   * - ``bfec_ldpc_layer``
     - ``LAYER`` (0 or 1), ``OLD_MESSAGES`` (1, or 0 in the first iteration)
     - one layer stage of one codeword
   * - ``bfec_ldpc_codeword``
     - none
     - one codeword, a quarter of the decoder
   * - ``bfec_ldpc_dec``
     - ``CODEWORDS`` (1 to 4)
     - the decoder with ``CODEWORDS`` codewords per cycle

The last stage of each message delay is placed in the layer stage that reads it, so that the Q stage of a layer stage built alone starts at a register. In the first iteration the layer stage has no message register and reads zero.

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
   * - ``test-ldpc-reduced``
     - the AWGN case on the build of ``CODEWORDS`` = 1, 2,000 words
     - pass

The simulator runs the bench at about 1,600 cycles a second with the model and the checks, after about 3 s of compilation. Verilator takes about 45 s to lint the decoder on an idle machine, because it treats each of the 384 check-node units on its own.
