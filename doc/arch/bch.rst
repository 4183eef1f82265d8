Staircase component decoder
---------------------------

``bfec_bch_dec`` decodes one staircase component code per cycle from its syndrome. It takes ``{S5, S3, S1}`` of a shortened BCH(1024,991) code over GF(2^11) with t = 3 and returns up to three error positions, or failure, exactly ``BCH_LOC_LAT`` = 12 cycles later. It never stalls and holds no state between codes, so a code presented in every cycle leaves in every cycle. The window instantiates ten of them. The reliability veto is not applied here: the window applies it where the reliability read lands.

The code, the position convention (a bit at position ``p`` has locator ``X = alpha^(1023-p)``) and the field polynomial x^11 + x^2 + 1 are those of the interface specification, section "Staircase code".

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``bfec_bch_pkg.sv``
     - Frobenius maps ``x^(2^k)`` as XOR matrices, the cubic root table and the log table, all computed by constant functions at elaboration
   * - ``bfec_bch_dec.sv``
     - the 12-stage pipeline

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_valid``, ``i_syn``
     - in
     - 1, ``syn_t``
     - one syndrome ``{S5, S3, S1}``, ``S1`` in bits 10..0
   * - ``o_valid``
     - out
     - 1
     - ``i_valid`` delayed by exactly 12 cycles
   * - ``o_loc``
     - out
     - ``bch_loc_t``
     - result of the code presented 12 cycles earlier

.. list-table::
   :header-rows: 1

   * - ``o_loc`` field
     - Meaning
   * - ``fail``
     - no error pattern of weight three or less inside the 1,024 kept positions has this syndrome
   * - ``count``
     - errors found, 0..3, zero on failure
   * - ``pos[0..2]``
     - positions 0..1023 in ascending order, first ``count`` entries valid, the others zero

``o_loc`` is zero from reset until the first result and then holds the last result while ``o_valid`` is low.

Algorithm
~~~~~~~~~

We write ``D = S1^3 + S3`` and ``E = S1^5 + S5``. For a binary code with t = 3 the Peterson solution of the key equation is the locator ``x^3 + s1 x^2 + s2 x + s3`` with roots ``X``, where ``s1 = S1``, ``s2 = (S1^2 S3 + S5) / D`` and ``s3 = D + S1 s2``. Because three distinct locators always give ``D != 0`` and one locator gives ``D = 0``, the syndrome falls into exactly one of these cases:

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - ``S1 = D = E = 0``
     - no error
   * - ``D = 0``, ``E = 0``, ``S1 != 0``
     - one error, ``X = S1``
   * - ``D != 0``, ``E != 0``
     - solve the cubic (below)
   * - anything else
     - failure

The cubic is not formed explicitly. Shifting ``x = S1 + y`` removes the square term and leaves ``y^3 + p y + q`` with ``p = S1^2 + s2 = E / D`` and ``q = D``. Scaling ``y = sqrt(p) z`` then gives ``z^3 + z + r`` with ``r = D^(5/2) E^(-3/2)``. So the decoder needs only two field powers of ``D`` and ``E``, which it builds without a division:

- ``D^(-1/2) = D^1023`` and ``E^(-3/4) = E^511`` by Itoh-Tsujii chains of four multiplies each, squarings being XOR matrices,
- ``sqrt(p) = E^(1/2) D^1023``,
- ``r = D^(5/2) (E^511)^2``, with ``D^(5/2) = D^2 sqrt(D)`` computed beside the chains.

The roots of ``z^3 + z + r`` come from a table of 2,048 entries indexed by ``r``. An entry holds two roots ``z0`` and ``z1`` and a flag that the polynomial has three distinct roots. The third root is ``z0 + z1``, because the ``z^2`` coefficient is zero. The locators are ``x = S1 + sqrt(p) z``.

Two errors need no separate path. Then ``s3 = 0``, the cubic is ``x (x^2 + s1 x + s2)``, and one of its three distinct roots is zero. A zero root is dropped, and ``count`` is the number of nonzero roots.

A second table of 2,048 entries maps each locator to its position ``1023 - e`` together with a flag that ``X = alpha^e`` with ``e <= 1023``. Zero and the locators of the 1,023 positions cut off by shortening are not flagged.

Failure
~~~~~~~

The result is a failure, with ``count`` and every position zero, when

- the syndrome is in none of the cases of the table above,
- ``p = 0`` (with ``D`` and ``E`` nonzero): ``y^3 = q`` has a single root because 3 does not divide 2047,
- the cubic has fewer than three distinct roots (the table flag is clear), which covers repeated roots and roots outside the field,
- a nonzero root lies outside the kept positions.

Every success therefore returns a pattern whose syndrome is the input syndrome. Such a pattern is unique when it exists, because the code has minimum distance 7, so the decoder is a bounded-distance decoder. With four or more errors it either fails or returns another pattern of three or fewer errors with the same syndrome (a miscorrection). The tests require the reference model to agree in both cases.

Pipeline
~~~~~~~~

Datapath registers load only behind a valid code and have no reset. The valid chain and ``o_loc`` are reset.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register
   * - 2
     - ``D`` and ``E`` (one multiply each)
   * - 3
     - ``D^3``, ``E^3``, ``D^(5/2)``, zero flags of ``S1``, ``D``, ``E``
   * - 4
     - ``D^15``, ``E^15``
   * - 5
     - ``D^31``, ``E^255``
   * - 6
     - ``D^1023``, ``E^511``
   * - 7
     - ``sqrt(p)`` and ``r``
   * - 8
     - cubic table
   * - 9
     - three locators ``S1 + sqrt(p) z``
   * - 10
     - case selection, log table for each of the three roots
   * - 11
     - failure, count, pairwise position comparisons
   * - 12
     - positions sorted by rank into ``o_loc``

Every stage holds at most one GF(2^11) multiply after an XOR matrix, or one table lookup. A trial synthesis of one decoder at the slow corner (RVT, SS) gave about 17,500 cells with 576 flops, and the 2.083 ns clock was met by the synthesis estimate, with a wide margin in its estimate of a build for speed. The four tables make up most of the area.

Choices
~~~~~~~

- Inversion by Itoh-Tsujii chains instead of inverse tables. With ten instances two more 2,048-entry tables per decoder would cost more area than eight multipliers, and the latency of 12 leaves room for the chains.
- One cubic path for two and three errors. The quadratic solver with its half-trace and the extra normalisation it needs are not built.
- The input is registered before any logic, so the window's syndrome read and its 32-way bank select have a whole cycle.
- The tables are computed by constant functions, so there is no generated file and no generator to keep in step with the field polynomial.

Verification
~~~~~~~~~~~~

The unit tests are in ``dv/units/bch``. The testbench computes every syndrome with the reference model's ``bfec_sc_syndrome`` and the expected result with its ``bfec_sc_decode``. Patterns of three or fewer errors are also checked against the injected positions, and the model is checked against them too. Every output is checked in the cycle it is due: ``o_valid`` must be set exactly 12 cycles after each ``i_valid`` and clear otherwise.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
   * - ``test-bch-correctable``
     - no error, all 1,024 single errors, pairs and triples over the parity positions 991..1023 with positions 0 and 1023, 3,000 random patterns of 1 to 3 errors drawn from the whole code, its two ends and its parity, and 300 triples with ``S1 = 0``; back-to-back
   * - ``test-bch-beyond``
     - 6,000 random patterns of 4 to 6 errors; both failures and miscorrections must occur
   * - ``test-bch-random``
     - 4,000 uniform random syndromes and 1,000 single-error syndromes with one field overwritten to reach each failure branch (``D = 0`` with ``E != 0``, ``E = 0`` with ``D != 0``, ``S1 = 0``, ``S5`` alone)
   * - ``test-bch-flow``
     - 3,000 patterns of 0 to 5 errors with random valid gaps, resets in mid-traffic and a random initial state; the first valid after each reset comes in the first cycle out of it
