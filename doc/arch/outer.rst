Outer decoder
-------------

``bfec_outer_dec`` decodes the 16 outer BCH codewords of every block that the window drains. It takes two block rows a cycle, computes the syndromes ``S1``, ``S3``, ``S5`` and ``S7`` of each codeword over its 16 row pairs, solves the key equation, finds the roots of the error locator without a Chien search and returns up to four bit positions, or failure, for each codeword. One codeword every 16 cycles is sustained with no idle cycle between blocks, nothing stalls, and the result of codeword ``m`` leaves exactly 47 cycles after the cycle that carries its last row pair (pair ``16m + 15``). Results therefore leave in codeword order.

The code (t = 4 over GF(2^14), field polynomial x^14 + x^10 + x^6 + x + 1, n = 15,328) and the bit order are those of the interface specification, section "Outer code". Bit ``i`` of a codeword (row-major over its 32 rows, columns 0..478) is the coefficient of ``x^(15327-i)``, so its locator is ``X = alpha^(15327-i)``.

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_outer_pkg.sv``
     - internal types, Frobenius maps, syndrome masks and Horner factors, subgroup tables of the discrete log, one column-elimination step
   * - ``bfec_outer_syn.sv``
     - syndromes from the row pairs
   * - ``bfec_outer_kes.sv``
     - unrolled inversionless Berlekamp-Massey solver
   * - ``bfec_outer_affine.sv``
     - locator to affine equation, and its solution by column elimination
   * - ``bfec_outer_rsqrt.sv``
     - ``x^(-1/2) = x^8191`` in five stages
   * - ``bfec_outer_log.sv``
     - discrete log in eight stages
   * - ``bfec_outer_locate.sv``
     - root lane, padding roots, positions, failure and sorting
   * - ``bfec_outer_dec.sv``
     - the four blocks in a row

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_valid``, ``i_drain``
     - in
     - 1, ``drain_t``
     - one row pair of a final block; only ``pair`` and columns 0..478 of both rows are read
   * - ``o_res_valid``, ``o_res``
     - out
     - 1, ``outer_res_t``
     - result of one codeword, 47 cycles after its last row pair

.. list-table::
   :header-rows: 1

   * - ``o_res`` field
     - Meaning
   * - ``cw``
     - codeword index 0..15, ``pair div 16``
   * - ``fail``
     - no error pattern of weight four or less inside the 15,328 bits has this syndrome
   * - ``count``
     - errors found, 0..4, zero on failure
   * - ``pos[0..3]``
     - bit indices 0..15327 in ascending order, first ``count`` entries valid, the others zero

Row pairs of a codeword must arrive in order, pair ``16m`` first, with any gaps between them. A codeword opens on its first pair, so after a reset the remaining pairs of a codeword that was cut are ignored and give no result.

Syndromes
~~~~~~~~~

Row pair ``q`` of a codeword (``q = pair mod 16``) holds bits ``958q`` to ``958q + 957``, row ``2q`` first. Bit ``l`` of the pair contributes ``alpha^(j(957-l))`` to ``Sj``, so every syndrome bit of the pair is the parity of the pair's bits under a constant 958-bit mask (56 masks, built at elaboration). The pair's contribution is registered, and the next stage accumulates ``acc = acc alpha^(958j) + V`` by Horner's rule, starting afresh on pair 0. After pair 15 the accumulator holds the four syndromes of the codeword.

Key equation
~~~~~~~~~~~~

The solver is the inversionless Berlekamp-Massey algorithm. With ``S2i = Si^2`` every discrepancy of an even step is zero, so only the four odd steps ``r = 1, 3, 5, 7`` are built. Each computes the discrepancy ``delta`` over ``S1..S8`` and then ``Lambda' = gamma Lambda + delta C``, where the correction polynomial ``C`` is kept already multiplied by ``x``. On a length change ``C`` becomes ``x^2 Lambda``, ``gamma`` becomes ``delta`` and ``L`` becomes ``r - L``; otherwise ``C`` becomes ``x^2 C``. Step 1 has no multiply and takes one stage; the other three take two each (discrepancy, then update). For four errors or fewer the result is ``Lambda(x) = c prod(1 + X x)`` with ``c != 0``, and the register length ``L`` is the number of errors. Polynomials are kept to degree 4, which is exact for ``L <= 4`` because every term past ``L`` is zero whenever it is used.

More errors can leave ``L`` from 5 to 7, because step ``r`` can raise the length to ``r``. With ``S1 = S3 = 0`` and ``S5 != 0``, for example, ``L`` is 5 after step 5, and it is also 5 when ``L = 2`` after step 3, the discrepancy of step 5 is zero and that of step 7 is not. The 3-bit length holds every such value, and the decoder fails it (see Failure), so the truncated polynomial never gives a result. The solver asserts that step ``r`` leaves ``L <= r``.

Roots
~~~~~

The roots are found as the solutions of an affine equation ``g4 z^4 + g2 z^2 + g1 z = g0``, whose left side is linear over GF(2). The degree sets up a quartic ``f(x)`` whose nonzero roots, less one padding root for degree 2, are the locators:

.. list-table::
   :header-rows: 1

   * - ``L``
     - ``f4, f3, f2, f1, f0``
     - Roots of ``f``
   * - 4, 3
     - ``Lambda0 .. Lambda4`` (``Lambda`` reversed)
     - the locators, and 0 for ``L = 3``
   * - 2
     - ``Lambda0^2, 0, Lambda1^2 + Lambda0 Lambda2, Lambda1 Lambda2, 0``
     - the locators, 0 and ``Lambda1/Lambda0``
   * - 1
     - ``0, 0, Lambda0, Lambda1, 0``
     - the locator and 0

When ``f3 = 0`` the quartic is already affine and ``g = f``. Otherwise the solver shifts ``x = e + 1/z`` with ``e = sqrt(f1/f3)``, which clears the linear term and turns the reversed polynomial into ``f(e) z^4 + (f3 e + f2) z^2 + f3 z = f4``. The shift needs ``f3^(-1/2)``, which an Itoh-Tsujii chain gives as ``f3^8191`` in five multiplies, so ``e = sqrt(f1) f3^8191``.

The equation is solved by column elimination over GF(2). Fourteen columns hold pairs ``(v, L(v))``, starting from the basis ``alpha^i``, and a particular solution ``(u, g0 + L(u))`` starts from ``u = 0``. For each output bit in turn, the lowest unused column with that bit set becomes the pivot and is added to every other unused column and to the residual that have the bit set. At the end the unused columns are a basis of the kernel, and a zero residual means ``u`` solves the equation. Two steps run in each stage. Four roots need a kernel of dimension 2 (``L >= 2``), the one root of ``L = 1`` a kernel of dimension 1.

Positions
~~~~~~~~~

The up to four solutions ``u + a k1 + b k2`` go down one root lane, one a cycle, because codewords come only every 16 cycles. In the lane ``1/z = (z^8191)^2`` is formed when the solver shifted, and the locator ``x = e + 1/z`` (or ``x = z``). Zero and, for ``L = 2``, the root ``Lambda1/Lambda0`` (found as ``Lambda0 x = Lambda1``) are dropped.

The discrete log uses the factors of 16383 = 3 x 43 x 127. The lane raises ``x`` to ``x^5461``, ``x^381`` and ``x^129``, which lie in the subgroups of order 3, 43 and 127, in five stages. Each power is matched against a table of its subgroup (3, 43 and 127 entries), and the match selects the term of ``15327 - e mod 16383`` that belongs to that residue by the Chinese remainder theorem (the constant 15327 rides on the first term). The three terms are summed modulo 16383. A result above 15327 is an exponent past the kept bits, and zero matches no entry.

Failure
~~~~~~~

The codeword fails, with ``count`` and every position zero, when

- ``L > 4``, which only more than four errors leave,
- ``Lambda_L = 0``: the degree is below the register length,
- the affine equation has no solution or a kernel of the wrong dimension, which covers repeated roots and roots outside the field,
- the number of roots left after dropping the padding roots differs from ``L``,
- a root lies outside the 15,328 kept bits.

The affine solver tests the first two (``deg_ok``). An assertion in ``bfec_outer_dec`` pairs every locator with its result, since results keep locator order, and requires every ``L > 4`` to end in a failure with ``count`` and every position zero.

``L = 0`` means every syndrome is zero, and the codeword is clean. Every success returns a pattern whose syndrome is the codeword's syndrome, so, as with the component decoder, five or more errors give a failure or a miscorrection, and the tests require the reference model to agree in both cases.

Pipeline and latency
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Block
     - Cycles
     - Stages
   * - syndromes
     - 2
     - pair contribution, Horner accumulator
   * - key equation
     - 7
     - step 1, then discrepancy and update for steps 3, 5 and 7
   * - affine solver
     - 17
     - quartic by degree, four stages waiting for ``f3^8191``, shift ``e``, ``e^3`` and products, ``g``, the 14 x 14 matrix, seven elimination stages, solution set
   * - root lane
     - 21
     - hold and feed (slot ``k`` enters ``k`` cycles late), ``z^8191`` in five stages, locator, padding check, log in eight stages, order, result
   * - total
     - 47
     - from the cycle of pair ``16m + 15`` to ``o_res_valid``

The solution set is held in the root lane while its four solutions are fed, and the lane reads the shift and the locator coefficients from that hold up to ten cycles after it is loaded. This relies on codewords being at least 16 cycles apart, which 16 row pairs per codeword guarantee; an assertion checks that no solution set arrives while the last is still feeding. Everything else travels with its data.

A trial synthesis of the decoder at the slow corner (RVT, SS) gave about 69,000 cells with 6,500 flops and an area of about 7,800 um^2, and the 2.083 ns clock was met by the synthesis estimate. The 56 syndrome XOR trees over 958 bits and the elimination stages are most of it.

Choices
~~~~~~~

- Berlekamp-Massey rather than a closed-form t = 4 Peterson solution, because the closed forms need separate branches for ``S1 = 0`` and for every singular determinant.
- An affine solver by elimination rather than tables, because any table over GF(2^14) has 16,384 entries. Degree 2 is folded into the same solver by padding rather than given a half-trace path of its own.
- A discrete log by subgroups rather than a 16,384-entry table, and one root lane rather than four, since the lane is idle 12 cycles in 16.
- Only ``f3 = Lambda1`` is inverted, and only as ``x^(-1/2)``, which serves both the shift and, through a squaring, every ``1/z`` of the lane.

Verification
~~~~~~~~~~~~

The unit tests are in ``dv/units/outer``. The testbench encodes every codeword itself, with random information bits and a systematic division by ``GEN_OUTER``, and requires the model's ``bfec_outer_syndromes`` of each clean codeword to be zero, which ties the bit order of the tests to the generator polynomial. Errors are added to the information region of every codeword, and random bits are flipped in columns 479..511, which must not matter. The expected result of every codeword comes from the model's ``bfec_outer_syndromes`` and ``bfec_outer_decode`` on the corrupted codeword, and patterns of four or fewer errors are also checked against the injected positions. ``o_res_valid`` must be set exactly 47 cycles after each last row pair and clear otherwise. Blocks follow each other with no idle cycle unless the test asks for gaps.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
   * - ``test-outer-correctable``
     - 12 blocks, 0 to 4 errors per codeword drawn from the whole codeword, its two ends, its parity (bits 15272..15327), the header (bits 0..255) and the first row pair, with a third of the patterns of 3 and 4 errors chosen with ``S1 = 0``
   * - ``test-outer-beyond``
     - 40 blocks with 5 to 8 errors per codeword; both failures and miscorrections must occur
   * - ``test-outer-dense``
     - 16 blocks, most codewords with about half their bits flipped (random syndromes), the rest with 5 to 8 errors
   * - ``test-outer-flow``
     - 12 blocks of 0 to 8 errors with random valid gaps, a reset in mid-block in two of them and a random initial state
   * - ``test-outer-long-locator``
     - 4 blocks whose even codewords carry the 32 patterns of ``dv/tests/cases/outer_long_locator.txt`` (13 to 32 errors each) and whose odd codewords carry 0 to 4 errors. Eight patterns each give ``S1 = S3 = 0`` with ``S5 != 0`` (``L = 5``), ``L = 2`` after step 3 with a zero discrepancy at step 5 and a nonzero one at step 7 (``L = 5``), ``L = 1`` through step 5 (``L = 6``), and ``S1 = S3 = S5 = 0`` with ``S7 != 0`` (``L = 7``). The model must fail every pattern, and the solver's ``L`` must be the one in the file

``dv/units/outer/gen_long_locator.py`` writes the case file with galois (``build/model/venv/bin/python dv/units/outer/gen_long_locator.py dv/tests/cases/outer_long_locator.txt``, seed 7). It builds each pattern as a multiple of the minimal polynomials of the syndromes that must vanish, plus one or two errors for the kinds that need them, checks its class and length with a Berlekamp-Massey solver of its own, and requires galois's decoder to fail it. No pattern of four errors or fewer has any of these syndromes, so failure is the only right result.
