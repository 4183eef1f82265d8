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
- C++ at ``-O1``, or ``-O0`` for the inner decoder and the window. At ``-O1`` the window took 19 minutes, most of it in one gcc process on the copy-back of a 262,144-element DPI array, and the inner decoder 10 minutes. At ``-O0`` they take 3 to 5 minutes, and every passing case still runs in under a minute,
- the C++ files joined into eight groups whatever the number of jobs. Verilator otherwise makes one group per job, and with two jobs the 158 MB of C++ of the inner decoder would be compiled as two files of about 80 MB. A group of that size took over 17 GB in one gcc process.

Each case then runs with ``+verilator+seed+<seed>``, the seed of its make target. A case that the fragment starts from a random initial state gets ``+verilator+rand+reset+2``, which randomizes every variable of the build, not only the flops below the design. Note that the ``$urandom`` streams of the two simulators differ for the same seed, so a case under Verilator is another random sample of the same test. The framer bench draws its stimulus in C from ``+SEED`` and is the same in both.

A case passes as under ``make test``: exit status 0, a line beginning ``TEST PASSED``, and here also a coverage file. Verilator writes no coverage file when a run stops on ``$error`` or ``$fatal``, so a failing case adds nothing to the figures.

Figures
~~~~~~~

``--coverage-line`` gives two kinds of point. A block point covers a straight run of statements, and an arm point covers one arm of an ``if``, ``else if`` or ``else``, one side of a ``?:`` or one ``case`` item. The report counts:

- lines: the source lines that Verilator's own lcov output (``verilator_coverage --write-info``) lists, a line being hit when its count is not zero,
- branches: the arm points, each hit when its count is not zero.

Points are summed over every instance and every bench, so a module instantiated ten times, or built by two benches, has one count per construct. Only files under ``rtl/`` count, except the macro models. Continuous assignments carry no points, so the figures describe the procedural code. Toggle and expression coverage are not collected.

A unit's row holds the files of ``rtl/<unit>/``. A missed target is printed as ``NOT MET`` and does not fail the make target. ``make coverage`` fails when a bench does not build, a case fails, a unit runs no case, an exclusion matches no line, or a coverage file cannot be read. A unit with a failing case is shown as ``NOT MEASURED``.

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

The figures below come from ``make coverage`` with the benches of ``dv/units`` as they stand. Runs on 8 cores and on 2 cores gave the same figures.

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

The window row holds only ``bfec_sc_win_dq``, which its property bench covers. The other window modules have no data, because the cases of ``tb_window`` stop on their first error under Verilator (see "Benches under Verilator"). With that fault mended in a copy of the bench outside the repository, 12 of its 13 cases passed and the window reached 763 of 775 lines (98.5%) and 256 of 265 branches (96.6%). The lines and arms left were the stale-code replay of ``bfec_sc_win_sched`` and the stale marking of ``bfec_sc_win_commit``, which only the failing ``storm`` case drives.

``bfec_top`` has no points of its own, and the top-level testbench does not build under Verilator (see below).

The figures are high because Verilator's points are coarse. Every passing unit bench reaches every block and arm of its unit, except the one arm listed under "Not covered", but a line reached with one value counts as covered whatever its other values.

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt``. An entry names the files (a glob), the source lines (a regular expression for the first line, and optionally `` .. `` and one for the last), the kinds of point it takes out (``line``, ``if``, ``elsif``, ``else``, ``case``, ``cond``, all by default) and its reason. Indented lines continue a field. Lines are found by their text, so an entry follows its code when lines move. An entry whose expression matches no line of the RTL fails the report, and one that takes out no point of a measured file is marked ``CHECK`` in the summary. Nothing is excluded because it was missed. Each entry below is unreachable in a run or is not design logic.

.. list-table::
   :header-rows: 1

   * - Code
     - Points out
     - Reason
   * - every ``ifndef SYNTHESIS`` section of ``rtl/``
     - 26 lines, 17 arms
     - Assertion-only code. The checkers and their helper logic are not built for synthesis, and a failing assertion already fails its case.
   * - table builders of ``bfec_bch_pkg``, ``bfec_outer_pkg``, ``bfec_rx_out_pkg``, ``bfec_sc_win_pkg`` and ``check_mask`` of ``bfec_framer_slip``
     - 123 lines, 5 arms (135 lines with the window)
     - These functions are called only in localparam initializers. Verilator evaluates them while it elaborates, so their lines never run. Every decoded, packed or updated word depends on the tables, and the benches check those words against the model.
   * - the ``?:`` clamps of ``bfec_ldpc_cnu`` (``|P - R_old|`` to ``POST_MAX``, ``P`` to +-127)
     - 6 arms
     - With 5-bit channel LLRs the posterior stays within +-40 ("Inner LDPC decoder", section "Value ranges"), so no clamp can act on a codeword. Their only hits come from the random initial state of ``ldpc-random``, whose pipeline holds arbitrary values before the first valid word, and we do not count those as coverage.
   * - the last ``else`` of the frame-end padding in ``bfec_rx_out_gather``
     - 1 arm
     - A frame is 239 beats, so it starts at bit 0 or 1,024 of a two-beat word and ends with 384 or 1,408 bits in the accumulator, never zero.
   * - ``default`` of the feed state in ``bfec_tx_feed``
     - 1 line, 1 arm
     - Recovery arm of the unused fourth encoding of a two-bit state that is reset to ``ST_PASS`` and only written with named states.

Not covered
-----------

- ``bfec_rx_out_axi``, the arm that sets ``abort_r`` when ``i_rx_en`` falls inside a packet while the output is stalled (``tvalid`` held with ``tready`` low). The ``rxen`` case drops the enable inside a packet with ``tready`` high, and between packets with ``tready`` low, never both at once. A case that does is needed, because this arm alone handles a disable that meets a stalled packet.
- The window, until its bench runs under Verilator.
- The cover points of the test plan. They are covergroups of the top-level testbench, which does not build under Verilator, so none was measured. Under ``--coverage-user`` Verilator counts each bin and each bin of a plain cross, but ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the report lists the bins hit and not hit from the coverage file rather than a percentage.
- The ``g_flops`` branch of ``bfec_ram_sp``, which no memory of the design selects, so Verilator builds no code for it.

Benches under Verilator
-----------------------

The table gives the run on 2 cores (``taskset -c 0,1``, ``COV_BUILD_JOBS=2``). Peak memory is that of the largest process of the build.

.. list-table::
   :header-rows: 1

   * - Bench
     - Build
     - Peak memory
     - Cases
     - Run time of all cases
   * - ``tb_framer``
     - 36 s
     - 0.4 GB
     - 9 pass
     - 140 s
   * - ``tb_ldpc`` (158 MB of C++), ``tb_ldpc_pkg``
     - 276 s, 19 s
     - 1.7 GB
     - 5 pass
     - 117 s
   * - ``tb_handoff``
     - 57 s
     - 0.5 GB
     - 5 pass
     - 4 s
   * - ``bfec_bch_tb``
     - 36 s
     - 0.3 GB
     - 4 pass
     - 1 s
   * - ``tb_window``, ``tb_dq_props``
     - 205 s, 16 s
     - 3.9 GB
     - 13 fail, 1 pass
     - 259 s
   * - ``bfec_outer_tb``
     - 52 s
     - 0.3 GB
     - 4 pass
     - 3 s
   * - ``tb_rx_out``
     - 79 s
     - 0.7 GB
     - 11 pass
     - 12 s
   * - ``tb_regs``
     - 37 s
     - 0.3 GB
     - 7 pass
     - 2 s
   * - ``tb_tx``
     - 46 s
     - 0.4 GB
     - 8 pass
     - 9 s

The whole target took 23 minutes 28 seconds on 2 cores (14 minutes of builds and 9 of runs) and 20 minutes 52 seconds on 8 cores, where other jobs loaded the machine for the first half of the run. The window cases take 259 seconds in all as they fail now and took 234 seconds when they passed in the mended copy, so a working window bench keeps the run near 24 minutes on 2 cores.

The window bench fails under Verilator 5.052 because of the order in which Verilator applies nonblocking assignments. When one process assigns a signal by NBA from two call sites in the same time step, here ``idle_inputs`` right after the clock edge in ``step`` and the row-pair driver of ``drive_block`` after it, Verilator does not always apply them in the order they ran, and the clearing assignment wins. Every input pulse after the first is therefore lost, the window receives one row pair per block, and the first drained block differs from the expected one. A bench of a few lines shows the same (a valid pulse driven this way on four edges is seen on one edge by Verilator and on four by Icarus). In the mended copy ``idle_inputs`` uses blocking assignments and ``step`` waits ``#0.1`` after the edge before calling it, so each input has one NBA per edge. Its ``storm`` case still fails there, with 102 unreplayed and 420 stale codes against 97 expected (the simulator counts 97 and 410), the same for every seed. That case forces ``u_dut.query_bit`` from a negedge block, and we have not found why Verilator counts five more.

The top-level testbench does not build under Verilator in 23 GB of memory. Its package imports ``bfec_tx_frame``, ``bfec_chan_awgn`` and ``bfec_rx_pop_frame`` with output arrays of 244,096 to 294,912 elements, whose copy-back Verilator writes one element per line (63 MB of C++ in three files), and its scoreboard class adds 4 MB more. At ``-O0`` with two jobs the build left less than 1.5 GB of 23 GB free while it compiled the group that holds the scoreboard, and we stopped it. With one group per job, a group of 79 MB had taken over 17 GB in one gcc process. The testbench needs to keep frames on the C side and pass one input word or one output beat over DPI at a time, as ``dv/units/tx/tb_tx.c`` does, before the test plan's cover points can be measured.
