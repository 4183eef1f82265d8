Coverage
========

Line and branch coverage of the RTL is measured with Verilator, because the simulator that runs the tests counts neither. ``make coverage`` builds every unit bench and the top-level testbench under Verilator with coverage on, runs the same cases as ``make test``, merges the results and reports the lines and branches of ``rtl/`` per unit and in total, with the bins of the test plan's cover points. The target is 90% of the lines and 90% of the branches of every unit and of the whole RTL, and a missed target fails the make target. It is the ``coverage`` step of ``.ci/run``, run before the test suite. The tools that run each step are listed in ``tools/README.rst``.

Measurement
-----------

The fragments ``dv/units/<unit>/unit.mk`` and ``dv/tb/unit.mk`` stay the only description of the cases. ``make coverage`` calls their ``test-<unit>-<case>`` targets in a sub-make, with ``RUN`` set to ``dv/coverage/run_case.sh`` and the simulator macros of the make include redefined, so that the runner receives the top, the seed, the file lists, the DPI libraries and the plusargs of each case. A case added to a fragment is measured with no change here. The header check, which runs no simulation, and ``x-start``, which needs a four-state start, are left out (``COV_SKIP``).

Builds and jobs
~~~~~~~~~~~~~~~

Every bench is built and every case is run by one sub-make with one job count (``COV_JOBS``). It is the number of cores, but at most one job per 4 GB of available memory, because the largest compiler process of a bench build takes up to 3.9 GB. ``COV_RUN_JOBS`` caps the cases that simulate at once within those jobs, and equals ``COV_JOBS`` by default. The step runs as follows:

- A dry run of the sub-make gives the testbench of every case, and ``build/cov/order.mk`` makes every case wait for the first case of its testbench. That case builds the testbench, so no job waits on a build lock.
- The libraries the cases link (the model, the DPI wrappers of the benches) are built next by the same targets with a runner that does nothing, so that they are built once.
- The cases that build go first, the top level's first, because its build is the longest. The other cases follow as their testbench is ready, so unit cases run while the top level compiles.

A build runs ``verilator --cc --exe --main --timing --assert --coverage-line --coverage-user``, with ``--timescale 1ns/1ps`` as for the simulator, ``dv/coverage/coverage.vlt`` (coverage off for everything under ``dv/`` and for the macro models, so that only the RTL carries points and the covergroups keep theirs) and the DPI libraries linked into the binary, since Verilator loads none at run time. The C++ is then compiled by a make that takes its jobs from the job server of the sub-make, so builds and cases never run more processes than ``COV_JOBS`` together. Other choices:

- The C++ is compiled at ``-O0``, except the framer bench at ``-O1``, whose hold case runs 1,000 frames. At ``-O1`` gcc took 10 minutes on the inner decoder (158 MB of C++) and 19 on the window, whose DPI copy-back of a whole block is one statement per bit.
- The C++ files are joined into a fixed number of groups, eight by default and sixteen for the top level (270 MB of C++). Verilator otherwise makes one group per job, and a group of 80 MB took over 17 GB in one gcc process.
- Verilator's runtime objects (``verilated.o`` and the like) are the same for every bench that compiles them with the same command. Each is compiled once and copied into the other benches (``build/cov/runtime``).
- A bench is built again only when its Verilator options changed or a file Verilator read is newer than the build, and a change of options starts from an empty folder, because make does not see compiler options. ``make coverage`` builds nothing when nothing changed.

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
     - one log per bench build (with its time, peak memory and CPU time) and per case

Variables of the make target: ``COV_UNITS`` (the benches, every unit bench and ``top`` by default), ``COV_CASES`` (a subset of test targets, for example ``COV_CASES=test-top-noise-free``), ``COV_JOBS`` (jobs for builds and cases), ``COV_RUN_JOBS`` (cases simulated at once) and ``COV_VL_FLAGS`` (extra Verilator options, for example ``--coverage-expr``). ``make coverage-<bench>`` builds and runs one bench without the report.

Results
-------

The figures come from a whole ``.ci/run`` in a fresh clone of commit ``6647035`` with an empty home folder, on the design as of that commit. Every case of the unit benches passed under Verilator, and every top-level case but the known failure ``circulant-burst``, which fails as in the simulator (frame 6 flagged uncorrectable) and writes no coverage file. ``x-start`` checks that the control outputs start unknown, which a two-state simulator cannot show, so it is left out of the coverage step (``COV_SKIP``) and runs only in the simulator's test step. The make target met the target for every unit and for the total.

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
     - 252 of 252 (100%)
     - 74 of 74 (100%)
     - met
   * - handoff
     - 251 of 251 (100%)
     - 105 of 105 (100%)
     - met
   * - ldpc
     - 128 of 128 (100%)
     - 51 of 52 (98.1%)
     - met
   * - out
     - 428 of 428 (100%)
     - 201 of 201 (100%)
     - met
   * - outer
     - 358 of 358 (100%)
     - 106 of 106 (100%)
     - met
   * - regs
     - 176 of 176 (100%)
     - 44 of 44 (100%)
     - met
   * - top (``bfec_top``)
     - 7 of 7 (100%)
     - none
     - met
   * - tx
     - 246 of 246 (100%)
     - 136 of 136 (100%)
     - met
   * - window
     - 1,032 of 1,032 (100%)
     - 311 of 311 (100%)
     - met
   * - whole RTL
     - 3,008 of 3,008 (100%)
     - 1,067 of 1,068 (99.9%)
     - met

The points of ``bfec_top`` are the registers of its path resets. The figures are high because Verilator's points are coarse. A line reached with one value counts as covered whatever its other values, and continuous assignments carry no point.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the covergroups of the top-level testbench. Under ``--coverage-user`` Verilator counts each bin and each bin of a plain cross, but ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the report lists every bin as hit or ``MISSED`` from the coverage file, not a percentage. A missed bin does not fail the make target. In the run above the bins were hit as follows.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
     - Missed
   * - ``cg_run``
     - 11 of 11
     -
   * - ``cg_impairment``
     - 43 of 50
     - seven crosses of kind and placement that the kind excludes, listed under `Bins that cannot occur`_
   * - ``cg_beat``
     - 8 of 8
     -
   * - ``cg_frame``
     - 4 of 4
     -
   * - ``cg_apb``
     - 21 of 31
     - 10 crosses of write, access type and ``PSLVERR``: a read with an error of ``clr``, ``ro``, ``rw`` and ``w1c`` registers, a read of an unmapped address without an error, a write with an error of ``clr``, ``rw`` and ``w1c`` registers, a write of a ``ro`` register without an error, and a write of an unmapped address without an error. The register rules exclude all ten (an error only on an unmapped access or a write to a read-only register).
   * - cover property of the window bench (``c_full_queue_in_flight``)
     - 1 of 1
     -

The list of missed bins at the end of the cover-point section of ``summary.txt`` names each one.

Bins of the impairment cases
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The cases ``erasure-places`` and ``listed-errors`` drive the impairment bins that no other case reaches. Between them they hit the ten bins below, so the whole run hits 88 of the 105 bins and misses only the 17 that cannot occur.

.. list-table::
   :header-rows: 1

   * - Bin of ``cg_impairment``
     - Case
     - Impairment
   * - ``kind[4]``, ``kind[4]`` with ``in_codeword``
     - ``listed-errors``
     - three positions of codeword 333
   * - ``kind[4]`` with ``align_word``
     - ``listed-errors``
     - three bits of the alignment word
   * - ``kind[5]`` with ``align_word``
     - ``listed-errors``
     - codeword 0 weak, with three information bits flipped
   * - ``kind[1]`` with ``in_codeword``, ``codewords``, ``align_word`` and ``frames``
     - ``erasure-places``
     - four zero runs: inside codeword 100, over codewords 401 and 402, from bit 40 of the alignment word, from codeword 1022 into the next frame
   * - ``kind[2]`` with ``in_codeword``
     - ``erasure-places``
     - slip and slip-back 120 LLRs apart inside codeword 300
   * - ``kind[3]`` with ``codewords``
     - ``erasure-places``
     - loss of signal over exactly one input word, which holds four codewords

Bins that cannot occur
^^^^^^^^^^^^^^^^^^^^^^

The 17 bins below stay missed in every run. We keep them in the covergroups, so that a change of the testbench or of the register rules that makes one of them possible shows up as a missed bin.

.. list-table::
   :header-rows: 1

   * - Bins
     - Reason
   * - ``kind[4]`` and ``kind[5]`` with ``codewords``, ``words`` and ``frames`` (6)
     - A position list and a weak codeword span exactly one inner codeword, from its first LLR to its last. An input word holds four whole codewords and a frame 1,024, so such a run never crosses a codeword, word or frame boundary.
   * - ``kind[3]`` with ``in_codeword`` (1)
     - A loss of signal covers whole input words, and one word already spans four codewords. A zero run shorter than a word is an erasure run, whose bin ``kind[1]`` with ``in_codeword`` is hit.
   * - ``write_access_error``: a read with ``PSLVERR`` of a ``ro``, ``rw``, ``w1c`` or ``clr`` register, and a write with ``PSLVERR`` of a ``rw``, ``w1c`` or ``clr`` register (7)
     - The register file refuses an access only when its address is unmapped or when it writes a read-only register (register specification, "Bus access"), so no other mapped access can complete with ``PSLVERR``.
   * - ``write_access_error``: a read and a write of an unmapped address without ``PSLVERR``, and a write of a ``ro`` register without ``PSLVERR`` (3)
     - For the same rule, each of these accesses must complete with ``PSLVERR``. The ``apb-access`` case checks that they do.

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.txt``. An entry names the files (a glob), the source lines (a regular expression for the first line, and optionally `` .. `` and one for the last), the kinds of point it takes out (``line``, ``if``, ``elsif``, ``else``, ``case``, ``cond``, all by default) and its reason. Indented lines continue a field. Lines are found by their text, so an entry follows its code when lines move. An entry whose expression matches no line of the RTL fails the report, and one that takes out no point of a measured file is marked ``CHECK`` in the summary. Nothing is excluded because it was missed. Each entry below is unreachable in a run or is not design logic.

.. list-table::
   :header-rows: 1

   * - Code
     - Points out
     - Reason
   * - every ``ifndef SYNTHESIS`` section of ``rtl/``
     - 64 lines, 23 arms
     - Assertion-only code. The checkers and their helper logic are not built for synthesis, and a failing assertion already fails its case.
   * - table builders of ``bfec_bch_pkg``, ``bfec_outer_pkg``, ``bfec_rx_out_pkg``, ``bfec_sc_win_pkg`` and ``check_mask`` of ``bfec_framer_slip``
     - 135 lines, 5 arms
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
- The ``else`` arm of ``if (width[0])`` in the adder tree of ``bfec_ldpc_cnu`` (line 119). We have not examined whether a width of the design reaches it.
- The cover bins that cannot occur, listed under "Cover points".

Run time
--------

The figures below come from the whole ``.ci/run`` in a fresh clone of commit ``c15f690`` with an empty home folder, on the eight-core machine of 24 GB, while a layout with eight router threads ran beside it for most of the time. The step chose 5 jobs from the free memory. ``.ci/run`` starts the coverage step first and runs lint, elab, formal and mutants beside it, and the test suite after it. Peak memory is that of the largest process of a build, and CPU time is user and system time summed over the build's processes. The per-bench figures of the table below are those of the earlier run of ``.ci/run coverage`` alone at ``e4cef1c``, with two cases at a time.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build
     - Of which Verilator
     - CPU time
     - Peak memory
   * - ``bfec_tb`` (top level, 270 MB of C++)
     - 2,066 s
     - 492 s
     - 1,125 s
     - 2.4 GB
   * - ``tb_ldpc``, ``tb_ldpc_one``, ``tb_ldpc_pkg``
     - 1,340 s, 433 s, 77 s
     - 222 s, 57 s, 2 s
     - 719 s, 175 s, 40 s
     - 1.8 GB
   * - ``tb_window``, ``tb_dq_props``
     - 983 s, 14 s
     - 125 s, 2 s
     - 406 s, 6 s
     - 3.9 GB
   * - ``tb_handoff``
     - 252 s
     - 24 s
     - 83 s
     - 1.0 GB
   * - ``tb_rx_out``
     - 185 s
     - 7 s
     - 70 s
     - 0.5 GB
   * - ``tb_tx``
     - 172 s
     - 28 s
     - 57 s
     - 0.4 GB
   * - ``tb_framer`` (``-O1``)
     - 168 s
     - 2 s
     - 78 s
     - 0.4 GB
   * - ``bfec_outer_tb``
     - 167 s
     - 48 s
     - 62 s
     - 0.3 GB
   * - ``tb_regs``
     - 126 s
     - 4 s
     - 40 s
     - 0.3 GB
   * - ``bfec_bch_tb``
     - 119 s
     - 15 s
     - 41 s
     - 0.3 GB

In the whole run the coverage step took 2,063 s of wall time (34 minutes): 2,630 s of build wall time summed over the benches (the top level 824 s), 2,765 s of CPU time for the builds and 5,977 s for the cases. The whole ``.ci/run`` took 2,802 s (lint 162 s, elab 14 s, formal 338 s, mutants 81 s, coverage 2,063 s beside the first four, test 739 s), which is about 47 minutes against the half hour we aim at. A second whole run at ``4fe09ee``, whose RTL and tests are those of ``c15f690``, had the machine to itself and took 2,317 s, about 39 minutes (lint 127 s, elab 9 s, formal 244 s, mutants 76 s, coverage 1,723 s beside them, test 594 s). On two cores the CPU time alone gives about 76 minutes for the coverage step, an estimate that was not run.

Most of the coverage step goes to the top-level cases. The three throughput cases (``full-rate``, ``bp-full``, ``bp-937``) run 40 frames each and take 250 to 270 s of CPU time. A shorter coverage run of them (``TOP_LONG_FRAMES``) would save about ten minutes of CPU time, but we have not measured what it would cost in coverage, so the step runs them in full. A machine with little time can also run ``.ci/run coverage`` as a job of its own beside ``.ci/run lint elab formal mutants test``.

Differences under Verilator
---------------------------

Every top-level case failed at 1 ns in the run before this one. The path resets are registered in ``bfec_top`` and, with ``+verilator+rand+reset+2``, their flops start at random values like every other variable. A unit whose copy starts high runs its first cycle on random state before the copy takes ``i_rst_n``, and its assertions fired on that cycle (delta-queue overflow, output buffer bound, framer events). The same case passed with every variable starting at zero. The testbench now switches the design's assertions off at time 0 and on after two clock edges, and with that change every top-level case passes under Verilator except the known failure ``circulant-burst``, which fails there as in the simulator (frame 6 flagged uncorrectable). The cause lies in the power-up state, not in the design's behaviour once reset has reached every unit. Note that it also means the units behind the registered resets are not in reset during the first cycle that ``i_rst_n`` is low, which the assertions no longer watch at power-up. We have not examined that cycle further.

Two faults of the window bench made it differ under Verilator, and both were in the bench:

- The pulse inputs were cleared by nonblocking assignments right after the clock edge (``idle_inputs``) and set again by nonblocking assignments of the block driver in the same time step. Verilator does not always apply two such writes from one process in the order they ran, so the clear won and every input pulse after the first was lost. The bench now clears the pulses with blocking writes 0.1 ns after the edge, and each input has one nonblocking write per edge.
- The ``storm`` case forced and released ``u_dut.query_bit``, a variable driven through an output port. On release Verilator keeps a variable at its forced value until the process that drives it runs again, while the simulator and Icarus restore the driver at once. The force lasted one cycle longer under Verilator, which gave ten more stale decodes (one per decoder) and five more unreplayed codes (420 and 102 against 410 and 97). A bench of a few lines shows the same difference. The case now forces the commit stage's input port ``i_query_bit``, a net, and both simulators count 410 and 97.

The top-level testbench passed whole frames over DPI, with arrays of 244,096 to 294,912 elements, whose copy-back Verilator writes one element per line (63 MB of C++). It now keeps each frame in a C wrapper of the model (``dv/tb/bfec_tb.c``) and passes one 64-bit payload word, one line word or one output beat per call. The scoreboard compared whole frames with ``==`` on a 239-beat array, which Verilator unrolled into a 31,000-line function, and now compares them by bit distance. The testbench then makes about 250 MB of C++, mostly the design, compiled in sixteen groups.
