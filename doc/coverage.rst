Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the simulator that runs the tests counts neither. ``make coverage`` builds every unit bench and the top-level testbench under Verilator with coverage on, runs the same cases as ``make test``, merges the results and reports the lines and branches of ``rtl/`` per unit and in total, with the bins of the test plan's cover points. The target is 90% of the lines and 90% of the branches of every unit and of the whole RTL, and a missed target fails the make target. The tools that run each step are listed in ``tools/README.rst``.

Measurement
-----------

The fragments ``dv/units/<unit>/unit.mk`` and ``dv/tb/unit.mk`` stay the only description of the cases. ``make coverage`` calls their ``test-<unit>-<case>`` targets in a sub-make, with ``RUN`` set to ``dv/coverage/run_case.sh`` and the simulator macros of the make include redefined, so that the runner receives the top, the seed, the file lists, the DPI libraries and the plusargs of each case. A case added to a fragment is measured with no change here. Table and header checks, which run no simulation, are skipped (``test-regs-header``).

The benches are taken one after another, so that at most one is compiled at a time, and the cases of a bench run in parallel (``COV_RUN_JOBS``). For each bench the first case builds it once while the others wait:

- ``verilator --binary --timing --assert --coverage-line --coverage-user``, with ``--timescale 1ns/1ps`` as for the simulator,
- ``dv/coverage/coverage.vlt``, which switches coverage off for everything under ``dv/`` and for the macro models, so that only the RTL carries points (covergroups keep theirs),
- the DPI libraries linked into the binary, since Verilator loads none at run time,
- C++ at ``-O1``, or ``-O0`` for the inner decoder, the window and the top level. At ``-O1`` the window took 19 minutes, most of it in one gcc process on the copy-back of a 262,144-element DPI array, and the inner decoder 10 minutes. At ``-O0`` they take 3 to 5 minutes, and every passing case still runs in under a minute,
- the C++ files joined into a fixed number of groups whatever the number of jobs, eight by default and sixteen for the top level. Verilator otherwise makes one group per job, and with two jobs the 158 MB of C++ of the inner decoder would be compiled as two files of about 80 MB. A group of that size took over 17 GB in one gcc process, and one of the eight groups of the top level (250 MB of C++) over 8 GB.

Each case then runs with ``+verilator+seed+<seed>``, the seed of its make target. A case that the fragment starts from a random initial state gets ``+verilator+rand+reset+2``, which randomizes every variable of the build, not only the flops below the design. Note that the ``$urandom`` streams of the two simulators differ for the same seed, so a case under Verilator is another random sample of the same test. The framer bench draws its stimulus in C from ``+SEED`` and is the same in both.

A case passes as under ``make test``: exit status 0, a line beginning ``TEST PASSED``, and here also a coverage file. Verilator writes no coverage file when a run stops on ``$error`` or ``$fatal``, so a failing case adds nothing to the figures. A case listed in ``dv/known_failures.txt`` fails here too. It is reported, and its unit is measured without it.

Figures
~~~~~~~

``--coverage-line`` gives two kinds of point. A block point covers a straight run of statements, and an arm point covers one arm of an ``if``, ``else if`` or ``else``, one side of a ``?:`` or one ``case`` item. The report counts:

- lines: the source lines that Verilator's own lcov output (``verilator_coverage --write-info``) lists, a line being hit when its count is not zero,
- branches: the arm points, each hit when its count is not zero.

Points are summed over every instance and every bench, so a module instantiated ten times, or built by two benches, has one count per construct. Only files under ``rtl/`` count, except the macro models. Continuous assignments carry no points, so the figures describe the procedural code. Toggle and expression coverage are not collected.

A unit's row holds the files of ``rtl/<unit>/``, and the total holds every file of ``rtl/`` measured by any bench, the top-level cases included. ``make coverage`` fails when a unit or the total misses the target (``NOT MET``), a bench does not build, a case fails that is not a known failure, a bench runs no case, an exclusion matches no line, or a coverage file cannot be read. A unit with such a failing case is shown as ``NOT MEASURED`` and fails the target too. The report reads whatever points the RTL has, so a unit that gains or loses code needs no change here.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - File in ``build/cov``
     - Contents
   * - ``summary.txt``
     - the table per unit with target and verdict, case results, every cover bin with its count and a list of the bins missed, exclusions and run times (also printed)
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

Variables of the make target: ``COV_UNITS`` (the benches, every unit bench and ``top`` by default), ``COV_CASES`` (a subset of test targets, for example ``COV_CASES=test-top-noise-free``), ``COV_BUILD_JOBS`` (C++ jobs, ``nproc`` by default), ``COV_RUN_JOBS`` (cases run at once, ``nproc`` by default) and ``COV_VL_FLAGS`` (extra Verilator options, for example ``--coverage-expr``). ``make coverage-<bench>`` builds and runs one bench without the report.

Results
-------

The last whole run was ``make coverage`` on the eight-core machine (then a step of ``.ci/run``, which now leaves it out), against the design with the registered path resets, the reworked burst rule, the qualified hunt, the four-stage check-node pipeline and the restructured commit stages of the window. It took 2,321 s. Every one of the 70 cases of the unit benches passed under Verilator. Every top-level case failed at the first clock edge, so the make target failed, the total is reported as not measured, and no cover bin was counted.

The top-level cases failed on design assertions of several units (delta-queue overflow, output buffer bound, framer events) at 1 ns. The path resets are registered in ``bfec_top`` and, with ``+verilator+rand+reset+2``, their flops start at random values like every other variable. A unit whose copy starts high runs its first cycle on random state before the copy takes ``i_rst_n``, and its assertions see that cycle. The same case passed with every variable starting at zero. The testbench now switches the design's assertions off for the first two reset cycles. That change passes in the simulator, but the top-level build under Verilator was not repeated with it, so the top-level figures and the cover bins of this run are missing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Target 90%
   * - bch
     - 116 of 116 (100%)
     - 39 of 39 (100%)
     - met
   * - common
     - 14 of 14 (100%)
     - none
     - met
   * - framer
     - 256 of 256 (100%)
     - 76 of 76 (100%)
     - met
   * - handoff
     - 247 of 247 (100%)
     - 102 of 102 (100%)
     - met
   * - ldpc
     - 128 of 128 (100%)
     - 51 of 52 (98.1%)
     - met
   * - out
     - 428 of 428 (100%)
     - 200 of 201 (99.5%)
     - met
   * - outer
     - 358 of 358 (100%)
     - 106 of 106 (100%)
     - met
   * - regs
     - 174 of 174 (100%)
     - 44 of 44 (100%)
     - met
   * - tx
     - 246 of 246 (100%)
     - 136 of 136 (100%)
     - met
   * - window
     - 828 of 832 (99.5%)
     - 272 of 277 (98.2%)
     - met
   * - total, unit benches only
     - 2,795 of 2,799 (99.9%)
     - 1,026 of 1,033 (99.3%)
     - met

These are the unit benches alone. The inner decoder's row comes from its own bench. ``bfec_top`` has no points of its own, because it holds only instances and continuous assignments.

The figures are high because Verilator's points are coarse. A line reached with one value counts as covered whatever its other values, and continuous assignments carry no point.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the covergroups of the top-level testbench. Under ``--coverage-user`` Verilator counts each bin and each bin of a plain cross, but ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the report lists every bin as hit or ``MISSED`` from the coverage file, not a percentage. A missed bin does not fail the make target.

The last whole run counted no bin, because every top-level case failed (see Results). In an earlier run of 28 top-level cases under Verilator, on the design before the path resets were registered, the bins were hit as follows.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
     - Missed
   * - ``cg_run``
     - 9 of 11
     - gap pattern random and ``tready`` random (``gaps-random`` did not run)
   * - ``cg_impairment``
     - 33 of 50
     - kind 4 (position list), used only by the known failure ``circulant-burst``, which writes no coverage file, and 16 crosses of kind and placement, several of which the kind excludes (a weak codeword lies inside one codeword)
   * - ``cg_beat``
     - 8 of 8
     -
   * - ``cg_frame``
     - 4 of 4
     -
   * - ``cg_apb``
     - 21 of 31
     - 10 crosses of read or write, access type and ``PSLVERR``, which the register rules exclude (an error on a mapped access other than a write to a read-only register, no error on an unmapped access or on that write)

The list of missed bins at the end of the cover-point section of ``summary.txt`` names each one.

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

- The ``g_flops`` branch of ``bfec_ram_sp``, which no memory of the design selects, so Verilator builds no code for it.
- The points of the window listed under "Results".
- The missed cover bins listed under "Cover points".

Benches under Verilator
-----------------------

The unit benches were timed in an earlier run on 2 cores (``taskset -c 0,1``, ``COV_BUILD_JOBS=2``), when the window cases still failed. Peak memory is that of the largest process of the build.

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
     - 9
     - 140 s
   * - ``tb_ldpc`` (158 MB of C++), ``tb_ldpc_pkg``
     - 276 s, 19 s
     - 1.7 GB
     - 5
     - 117 s
   * - ``tb_handoff``
     - 57 s
     - 0.5 GB
     - 5
     - 4 s
   * - ``bfec_bch_tb``
     - 36 s
     - 0.3 GB
     - 4
     - 1 s
   * - ``tb_window``, ``tb_dq_props``
     - 205 s, 16 s
     - 3.9 GB
     - 14
     - 259 s
   * - ``bfec_outer_tb``
     - 52 s
     - 0.3 GB
     - 4
     - 3 s
   * - ``tb_rx_out``
     - 79 s
     - 0.7 GB
     - 11
     - 12 s
   * - ``tb_regs``
     - 37 s
     - 0.3 GB
     - 7
     - 2 s
   * - ``tb_tx``
     - 46 s
     - 0.4 GB
     - 8
     - 9 s

The unit benches took 23 minutes 28 seconds on 2 cores (14 minutes of builds and 9 of runs) and 20 minutes 52 seconds on 8 cores.

The top-level testbench was built and run only on the shared machine, at a load average between 25 and 75 on 8 cores, so its times are upper bounds. Its build took 30 minutes with two C++ jobs (Verilator 11 minutes, of which 2 of elaboration, and C++ 19 minutes), and 2.4 GB at most in one process. A 12-frame case ran in 3 to 6 minutes and used 0.1 GB. We have not timed ``make coverage`` as a whole, nor ``.ci/run``. With the unit benches at about 21 minutes on 8 cores, the top-level build and its 34 cases will take the coverage step past the half hour that CI aims at on that machine, and further on 2 cores. ``.ci/run`` takes step names (``.ci/run coverage``), so that CI can run the coverage step as a job of its own beside the others.

Two faults of the window bench made it differ under Verilator, and both were in the bench:

- The pulse inputs were cleared by nonblocking assignments right after the clock edge (``idle_inputs``) and set again by nonblocking assignments of the block driver in the same time step. Verilator does not always apply two such writes from one process in the order they ran, so the clear won and every input pulse after the first was lost. The bench now clears the pulses with blocking writes 0.1 ns after the edge, and each input has one nonblocking write per edge.
- The ``storm`` case forced and released ``u_dut.query_bit``, a variable driven through an output port. On release Verilator keeps a variable at its forced value until the process that drives it runs again, while the simulator and Icarus restore the driver at once. The force lasted one cycle longer under Verilator, which gave ten more stale decodes (one per decoder) and five more unreplayed codes (420 and 102 against 410 and 97). A bench of a few lines shows the same difference. The case now forces the commit stage's input port ``i_query_bit``, a net, and both simulators count 410 and 97.

The top-level testbench passed whole frames over DPI, with arrays of 244,096 to 294,912 elements, whose copy-back Verilator writes one element per line (63 MB of C++). It now keeps each frame in a C wrapper of the model (``dv/tb/bfec_tb.c``) and passes one 64-bit payload word, one line word or one output beat per call. The scoreboard compared whole frames with ``==`` on a 239-beat array, which Verilator unrolled into a 31,000-line function, and now compares them by bit distance. The testbench then makes about 250 MB of C++, mostly the design, compiled in sixteen groups.
