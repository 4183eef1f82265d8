Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the simulator that runs the tests counts neither. ``make coverage`` builds every unit bench under Verilator with coverage on, runs the same cases as ``make test``, merges the results and reports the lines and branches of ``rtl/`` per unit and in total. The target is 90% of the lines and 90% of the branches. The tools that run each step are listed in ``tools/README.rst``.

Measurement
-----------

The unit fragments ``dv/units/<unit>/unit.mk`` stay the only description of the cases. ``make coverage`` calls their ``test-<unit>-<case>`` targets in a sub-make, with ``RUN`` set to ``dv/coverage/run_case.sh`` and the simulator macros of the make include redefined, so that the runner receives the top, the seed, the file lists, the DPI libraries and the plusargs of each case. A case added to a fragment is measured with no change here. Table and header checks, which run no simulation, are skipped (``test-regs-header``).

For each bench the first case builds it once:

- ``verilator --binary --timing --assert --coverage-line --coverage-user``, with ``--timescale 1ns/1ps`` as for the simulator,
- ``dv/coverage/coverage.vlt``, which switches coverage off for everything under ``dv/`` and for the macro models, so that only the RTL carries points (covergroups keep theirs),
- the DPI libraries linked into the binary, since Verilator loads none at run time,
- C++ at ``-O1``, or ``-O0`` for the inner decoder and the window, which then build in half the time and still run each case in under a minute,
- ``dv/coverage/large_objects.mk`` added to the C++ build. Verilator writes the copy-back of a large fixed-size DPI output array one element per line, and gcc needs over 15 minutes at ``-O1`` for the 262,144 elements of a staircase block, so C++ files over 8 MB are compiled at ``-O0``.

Each case then runs with ``+verilator+seed+<seed>``, the seed of its make target. A case that the fragment starts from a random initial state gets ``+verilator+rand+reset+2``, which randomizes every variable of the build, not only the flops below the design. Note that the ``$urandom`` streams of the two simulators differ for the same seed, so a case under Verilator is another random sample of the same test. The framer bench draws its stimulus in C from ``+SEED`` and is the same in both.

A case passes as under ``make test``: exit status 0, a line beginning ``TEST PASSED``, and here also a coverage file. Verilator writes no coverage file when a run stops on ``$error`` or ``$fatal``, so a failing case adds nothing to the figures.

Figures
~~~~~~~

``--coverage-line`` gives two kinds of point. A block point covers a straight run of statements, and an arm point covers one arm of an ``if``, ``else if`` or ``else``, one side of a ``?:`` or one ``case`` item. The report counts:

- lines: the source lines that Verilator's own lcov output (``verilator_coverage --write-info``) lists, a line being hit when its count is not zero,
- branches: the arm points, each hit when its count is not zero.

Points are summed over every instance and every bench, so a module instantiated ten times, or built by two benches, has one count per construct. Only files under ``rtl/`` count, except the macro models. Continuous assignments carry no points, so the figures describe the procedural code. Toggle and expression coverage are not collected.

A unit's row holds the files of ``rtl/<unit>/``. A missed target is printed as ``NOT MET`` and does not fail the make target. ``make coverage`` fails when a bench does not build, a case fails, a unit runs no case, an exclusion matches nothing, or a coverage file cannot be read. A unit with a failing case is shown as ``NOT MEASURED``.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - File in ``build/cov``
     - Contents
   * - ``summary.txt``
     - the table per unit with target and verdict, case results, cover points, exclusions and run times (also printed)
   * - ``files.txt``
     - lines and branches per file
   * - ``missed.txt``
     - every line and arm left at zero, with its source text
   * - ``annotated/``
     - the RTL sources annotated with counts, ``%000000`` marking a line not hit
   * - ``rtl.dat``, ``rtl.info``
     - the merged points of the RTL, and the same in lcov form
   * - ``logs/``
     - one log per bench build (with its peak memory) and per case

Variables of the make target: ``COV_UNITS`` (the benches, all unit benches by default), ``COV_CASES`` (a subset of test targets, for example ``COV_CASES=test-top-noise-free``), ``COV_BUILD_JOBS`` (C++ jobs, ``nproc`` by default) and ``COV_VL_FLAGS`` (extra Verilator options, for example ``--coverage-expr``).

Results
-------

The figures below come from ``make coverage`` on an 8-core machine, with the benches of ``dv/units`` as they stand.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Target 90%
   * - framer
     - 229 of 229 (100%)
     - 74 of 74 (100%)
     - met
   * - ldpc
     - 94 of 94 (100%)
     - 44 of 44 (100%)
     - met
   * - handoff
     - 169 of 169 (100%)
     - 74 of 74 (100%)
     - met
   * - bch
     - 116 of 116 (100%)
     - 39 of 39 (100%)
     - met
   * - window
     - 47 of 50 (94.0%)
     - 16 of 18 (88.9%)
     - not measured, 13 of 14 cases fail under Verilator
   * - outer
     - 358 of 358 (100%)
     - 106 of 106 (100%)
     - met
   * - out
     - 428 of 428 (100%)
     - 200 of 201 (99.5%)
     - met
   * - regs
     - 165 of 165 (100%)
     - 42 of 42 (100%)
     - met
   * - tx
     - 246 of 246 (100%)
     - 136 of 136 (100%)
     - met
   * - common
     - 14 of 14 (100%)
     - none
     - met
   * - total
     - 1,866 of 1,869 (99.8%)
     - 731 of 734 (99.6%)
     - not measured while the window bench fails

The window row holds only ``bfec_sc_win_dq``, which its own property bench covers. The other nine window modules have no data, because the cases of ``tb_window`` stop on their first error under Verilator (see below). ``bfec_top`` has no points of its own, and the top-level testbench is not in the default run.

The figures are high because Verilator's points are coarse. Every passing unit bench reaches every block and arm of its unit, except the one arm listed below, but a line reached by one value is counted as covered whatever its other values.

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt``. An entry names the files (a glob), the source lines (a regular expression for the first line, and optionally `` .. `` and one for the last), the kinds of point it takes out (``line``, ``if``, ``elsif``, ``else``, ``case``, ``cond``, all by default) and its reason. Lines are found by their text, so an entry follows its code when lines move, and an entry that matches no line or takes out no point fails the report. Nothing is excluded because it was missed. Each entry below is unreachable in a run or is not design logic.

.. list-table::
   :header-rows: 1

   * - Code
     - Points out
     - Reason
   * - every ``ifndef SYNTHESIS`` section of ``rtl/``
     - 26 lines, 17 arms
     - Assertion-only code. The checkers and their helper logic are not built for synthesis, and a failing assertion already fails its case.
   * - table builders of ``bfec_bch_pkg``, ``bfec_outer_pkg``, ``bfec_rx_out_pkg`` and ``check_mask`` of ``bfec_framer_slip``
     - 123 lines, 5 arms
     - These functions are called only in localparam initializers. Verilator evaluates them while it elaborates, so their lines never run. Every decoded or packed word depends on the tables, and the benches check those words against the model.
   * - the ``?:`` clamps of ``bfec_ldpc_cnu`` (``|P - R_old|`` to ``POST_MAX``, ``P`` to +-127)
     - 6 arms
     - With 5-bit channel LLRs the posterior stays within +-40 (inner decoder notes, "Value ranges"), so no clamp can act on a codeword. Their only hits come from the random initial state of ``ldpc-random``, whose pipeline holds arbitrary values before the first valid word, and we do not count those as coverage.
   * - the last ``else`` of the frame-end padding in ``bfec_rx_out_gather``
     - 1 arm
     - A frame is 239 beats, so it starts at bit 0 or 1,024 of a two-beat word and ends with 384 or 1,408 bits in the accumulator, never zero.
   * - ``default`` of the feed state in ``bfec_tx_feed``
     - 1 line, 1 arm
     - Recovery arm of the unused fourth encoding of a two-bit state that is reset to ``ST_PASS`` and only written with named states.

Not covered
-----------

- ``bfec_rx_out_axi``, the arm that sets ``abort_r`` when ``i_rx_en`` falls inside a packet while the output is stalled (``tvalid`` held with ``tready`` low). The ``rxen`` case drops the enable inside a packet with ``tready`` high and between packets with ``tready`` low, never both at once. A case that does is needed, because this arm alone handles a disable that meets a stalled packet.
- The window (nine modules), until its bench runs under Verilator.
- The cover points of the test plan. They are covergroups of the top-level testbench, which is not part of the default run (see below), so none was measured. Under ``--coverage-user`` Verilator counts each bin and each bin of a plain cross, but ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the report lists bins hit and not hit from the coverage file rather than a percentage.
- The ``g_flops`` branch of ``bfec_ram_sp``, which no memory of the design selects, so Verilator builds no code for it.

Benches under Verilator
-----------------------

.. list-table::
   :header-rows: 1

   * - Bench
     - Build
     - Peak memory
     - Cases
     - Run time of all cases
   * - ``tb_framer``
     - 25 s
     - 0.4 GB
     - 9 pass
     - 143 s
   * - ``tb_ldpc`` (158 MB of C++), ``tb_ldpc_pkg``
     - 178 s, 11 s
     - 1.7 GB
     - 5 pass
     - 164 s
   * - ``tb_handoff``
     - 61 s
     - 0.5 GB
     - 5 pass
     - 3 s
   * - ``bfec_bch_tb``
     - 20 s
     - 0.3 GB
     - 4 pass
     - 1 s
   * - ``tb_window``, ``tb_dq_props``
     - 192 s, 10 s
     - 3.9 GB
     - 13 fail, 1 pass
     - 267 s
   * - ``bfec_outer_tb``
     - 32 s
     - 0.3 GB
     - 4 pass
     - 3 s
   * - ``tb_rx_out``
     - 58 s
     - 0.7 GB
     - 11 pass
     - 13 s
   * - ``tb_regs``
     - 28 s
     - 0.3 GB
     - 7 pass
     - 1 s
   * - ``tb_tx``
     - 30 s
     - 0.4 GB
     - 8 pass
     - 8 s

The whole run took 20 minutes 52 seconds of wall time on 8 cores, of which 11 minutes were builds, while other jobs shared the machine for its first half. Most of the build time is gcc. On 2 cores the builds take about three times as long, which puts the run past a 30-minute budget.

The window bench fails under Verilator 5.052 because of the order in which Verilator applies nonblocking assignments. When one process assigns a signal by NBA from two call sites in the same time step, here ``idle_inputs`` right after the clock edge in ``step`` and the row-pair driver of ``drive_block`` after it, Verilator does not always apply them in the order they ran, and the clearing assignment wins. Every input pulse after the first is therefore lost, the window receives one row pair per block, and the first drained block differs from the expected one. A bench of a few lines shows the same (a valid pulse driven this way on four edges is seen on one edge by Verilator and on four by Icarus). The bench needs a single NBA per input per edge, for example next-cycle values set with blocking assignments and copied by ``step`` with one NBA each before it waits for the edge, then cleared with blocking assignments.
