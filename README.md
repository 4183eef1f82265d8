# Bradawl-FEC

Bradawl-FEC is a 400 Gb/s forward-error-correction decoder and framer for a coherent optical DSP, in SystemVerilog for ASAP7 at one 480 MHz clock. It takes 1,152 five-bit LLRs a cycle, decodes an inner (288,256) QC-LDPC with soft information, a staircase code of 512 x 512-bit blocks with triple-error-correcting BCH components and an outer BCH over GF(2^14), and hands the payload to the client on a 1,024-bit AXI4-Stream. The total overhead is 20.8%.

```
 LLR 1152x5 --> framer --> ldpc_dec --> handoff --> sc_window <--> bch_dec x10
                                                        |
 AXI out <-- rx_out <-- outer_dec <---------------------+ drain
 AXI in --> tx_frame --> tx_sc_enc --> ldpc_enc --> 1152 hard bits
 APB --> regs (configuration, counters, interrupts)
```

## Features

- Framer that searches all 1,152 lane offsets and qualifies each candidate on the zero bits of the header in the frame where it is found, with lock hysteresis, polarity restore after a cycle slip and a slip test that a burst over the alignment word cannot fool.
- Inner QC-LDPC decoder, four codewords a cycle, three unrolled iterations of layered normalized min-sum, each layer in four clock stages.
- Hard bits with one reliability bit each, with a burst rule that marks whole codewords unreliable on runs of saturated LLRs or many failed checks.
- Staircase window of five blocks in 224 macros, ten syndrome-domain BCH(1024,991) decoders, a reliability veto, in-flight tracking of syndrome updates and delta queues merged in parallel behind a register stage.
- Outer BCH decoder, row-code consistency check, descrambler and an output buffer that cuts through.
- Transmit encoder and frame builder, 1,024-bit payload in, 1,152 coded bits out.
- APB4 register file with configuration, saturating event counters of both paths (corrections per stage, uncorrectable, output and dropped frames, lock events and slips, transmitted frames, short and long transmit packets), a pre-FEC BER estimate over windows of received frames and interrupts; the software header is `include/bfec_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder a unit, `.f` file lists (`rtl/bfec.f` is the whole design) |
| `dv/` | reference model (C over DPI), unit benches, top-level testbench, formal proofs, mutants |
| `doc/` | interface specification, microarchitecture, design review, verification plan |
| `syn/` | timing constraints (one file for the top and every unit) and layout settings |
| `include/` | register header for software |
| `tools/` | the commands of the simulator, synthesis, router and equivalence checker, with versions |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint elab formal mutants coverage test
```

`make lint` runs Verilator with `-Wall` and slang on the whole design, and `make elab` reads it for synthesis and refuses latches, loops, undriven and multiply driven nets. `make formal` runs the SymbiYosys proofs and `make mutants` the mutant table. `make test` runs every unit and top-level test and ends with a count of passes and failures. A test listed in `dv/known_failures.txt` still runs and is counted as failed, but does not fail the suite. `make coverage` runs the unit benches and the top-level cases again under Verilator, reports line and branch coverage of every unit and of the whole RTL with the cover points of the test plan, and fails when a case fails or a unit or the total misses 90%. It chooses its job count from the cores and the free memory (`COV_JOBS`, `COV_RUN_JOBS`). `.ci/run` starts it first, runs lint, elab, formal and mutants beside it and the test suite after it, and `.ci/run coverage` runs it alone. `make perf` runs the accuracy targets in the C model (about 12 minutes on 8 cores). The tools, their versions and the step each runs are listed in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it. The accuracy figures come from the C reference model, the others from simulation of the RTL.

| Requirement | Target | Measured | Make target |
|---|---|---|---|
| Latency, a frame's last input to its last output, full rate | at most 1,800 cycles | 1,647 cycles, every frame | `make test-top-full-rate` |
| Fixed-point loss against the floating-point model at post-FEC BER 1e-5 | at most 0.1 dB | 0.034 dB | `make perf MODEL_JOBS=2` |
| Post-FEC BER at pre-FEC BER 1.0e-2, over 2 x 10^8 payload bits | below 1e-6 | no bit in error | `make perf MODEL_JOBS=2` |
| Unflagged frames that differ from the payload, over the BER sweeps | zero | zero in about 18,000 frames | `make perf MODEL_JOBS=2` |
| Framer lock time from any lane and phase | within three frames | 1.01 to 1.89 frames, 12 starts | `make test-framer-lock` |
| Framer lock time with alignment-word patterns in the payload | within three frames | 1.19 to 2.00 frames, 9 runs | `make test-framer-fake` |
| Lock held at pre-FEC BER 5e-2 | 1,000 frames | 1,003 frames, no miss, at a measured 5.03e-2 | `make test-framer-hold` |
| Staircase pass length | at most 250 cycles | 231 cycles, 250 with six replay stripes | `make test-window-storm` |
| 100% input valid, tready high | no frame lost | 108 of 108 frames out | `make test-top-full-rate TOP_LONG_FRAMES=110` |
| 93.7% input valid, tready low one cycle in eight | no frame lost | 108 of 108 frames out | `make test-top-bp-937 TOP_LONG_FRAMES=110` |
| 100% input valid, tready low one cycle in eight | no frame lost | missed: 7 of 108 frames dropped whole, the first at frame 16 | `make test-top-bp-full TOP_LONG_FRAMES=110` |

The default suite runs these top-level cases over 40 frames.

## Implementation

Every unit but the inner decoder and the window is synthesized and laid out whole at both corners (`make pnr-<unit>`). The inner decoder (1.8 million cells) and the window (2.1 million cells and 224 macros) are laid out as parts with the parameters and part constraints that `syn/modules.mk` names (`make pnr-<module>`). `make pnr` runs every one of these layouts in turn outside CI, and `make pnr-table` reads their reports into a table. The state of each layout on main:

| Block | Commit laid out | WC setup (ps) | BC hold (ps) | Routed netlist equal to RTL | Routed reset check |
|---|---|---|---|---|---|
| `bfec_regs` | `33be0ed` | 251.4 | 13.6 | proved | passed |
| `bfec_bch_dec` | `7ecf8c4` | 507.0 | 26.0 | proved | passed |
| `bfec_outer_dec` | `820c192` | 197.2 | 10.9 | proved | passed |
| `bfec_rx_out` | `a6ec16c` | 167.5 | 13.9 | proved | passed |
| `bfec_tx` | `7ecf8c4` | 79.2 | 17.0 | proved | passed |
| `bfec_handoff` | `96ebc98` | 61.4 | 13.0 | proved | passed |
| `bfec_framer` | `09ff7d1` | 18.8 | 5.3 | no verdict, stopped after 9 min to keep memory free | passed |
| window scheduler `bfec_sc_win_sched` | `72238a2` | 7.6 | 29.8 | proved | passed |
| window records `bfec_sc_win_rec` | `33be0ed` | 73.2 | 18.2 | proved | passed |
| window commit stages `bfec_sc_win_commit` | `1c85530` | 58.4 | 10.6 | proved | passed |
| window tracker `bfec_sc_win_track` | `72238a2` | 19.8 | 81.7 | proved | passed |
| window delta queues `bfec_sc_win_dq` | `09ff7d1` | -50.1 | 37.1 | proved | passed |
| window drain `bfec_sc_win_drain` | `491202c` | -22.3 | 16.9 | proved | passed |
| window syndrome store, block memory, window top | not laid out | | | | |
| decoder check-node unit `bfec_ldpc_cnu` | `820c192` | 291.5 | 11.9 | proved | passed |
| decoder layer stage `bfec_ldpc_layer` | `820c192` | 329.4 | 22.2 | proved | passed |
| decoder codeword `bfec_ldpc_codeword` | not laid out | | | | |

Every layout in the table routed every net with no router DRC violation. Each unit port that meets another unit is budgeted in `syn/bfec.sdc` so that the two sides of the crossing add up to the period less the setup uncertainty: the driver delivers by 733 ps, the wire has 100 ps and the receiver 1,200 ps, and ports of `bfec_top` leave 40% of the period to the neighbour outside. The figures, run times, the window's crossings and the gate-level results are in `doc/implementation.rst`. `make synth` synthesizes every unit alone and times `bfec_top` linked over their netlists. Its last run, at `3deb312`, is described under Known issues and in `doc/implementation.rst`. The synthesized netlist of every unit and the linked netlist of the whole design at `3deb312` leave reset with every control output known when started from unknown state (`make gls-reset-<unit>`, `make gls-reset-bfec_top`), and the linked netlist runs the top-level noise-free case from unknown state (`make gls-top-noise-free`). The framer's lock hysteresis and the delta queues' freedom from lost updates are proved without a depth bound by `make formal`, and the commit stages with the queues to a depth of 8 cycles. `make mutants` applies 30 one-line RTL faults to copies of the design, each against its own test.

## Known issues

Each line gives the state and the reason, and the document named holds the details.

- 100% input valid with tready low one cycle in eight drops frames whole from frame 16, because a frame is 239 beats and the port carries 224 beats in 256 cycles (`make test-top-bp-full`, counted in `CNT_DROPPED`).
- `test-top-circulant-burst` fails and is listed in `dv/known_failures.txt`: inverting exactly the 32 scattered bits of one information circulant gives another inner codeword, which is marked reliable, so the veto blocks its correction and the frame is flagged, never passed wrong.
- The burst rule marks 0.15% of codewords at pre-FEC BER 1e-2 at the input scale the interface sets (a noise-free bit at +-12), and 46% at 16 steps per unit amplitude, because it counts runs of saturated LLRs (`make test-model-burst`, `doc/arch/handoff.rst`).
- The framer's slip test takes a burst over the alignment word for a slip about 4% of the time at pre-FEC BER 5e-2 and misses about 6% of real slips at the first word, by estimate, because it reads the parity of only three codewords (`doc/arch/framer.rst`).
- A wrong-sign burst over all of codeword 0 of the first frame that the hunt meets delays lock to three frames after the burst, because it also inverts the header's zero bits that qualify a candidate (`make test-framer-burst`).
- The pre-FEC BER window adds staircase flips and outer corrections when they happen, up to about six frames after their frame, because only the inner corrections are counted by frame at the handoff (`doc/regs.rst`).
- A decode of the oldest set that the window refuses for lack of queue room is never decoded again, because that pass is the last to hold the set. The model saw 7 refusals in 7,000 frames at pre-FEC BER 1e-2, none of the oldest set and with output equal to that without the rule (`make perf-refusals MODEL_JOBS=2`, `doc/arch/window.rst`).
- The commit-stage proof is bounded at 8 cycles in `make formal`, because the run to 11 cycles, which reaches every case the window notes name, takes 37 min 35 s (passed outside CI). That no queue needs more than its four entries is checked by assertion in every window case, not proved (`doc/arch/window.rst`).
- `bfec_ldpc_dec` and `bfec_sc_window` are not laid out whole, and of their parts the codeword, the syndrome store, the block memory and the window top are not laid out, because each needs more memory than a layout run beside other jobs had on a 24 GB machine. The store and the memory were stopped in global placement at 5.1 and 5.4 GB. Their crossings, the inner decoder's minimum output delay and the reset copy from the register of `bfec_top` into the handoff rest on the port budgets alone (`doc/implementation.rst`).
- The delta queues miss setup at WC by 50.1 ps after two layouts at the current budgets (the first missed by 106.2 ps on the queue heads), because the count look-ahead compares each push with every queued target in the cycle the push arrives, so the pushes are taken only until 1,236 ps against the 1,285 ps of their budget. The routed commit stages deliver them early enough that the crossing itself fits. The mend is in the RTL and is not done (`make pnr-bfec_sc_win_dq`, `doc/implementation.rst`).
- The window drain misses setup at WC by 22.3 ps after two layouts (36.8 ps with its reads due at 300 ps, then 22.3 ps at 350 ps), because the clock reaches its read registers 200 to 240 ps after the edge, so the read addresses leave at 372 ps at best (`make pnr-bfec_sc_win_drain`).
- The query loop between the commit stages and the tracker misses by 23 ps on the routed figures (queries out at 1,071 ps, 743 ps in the tracker's select, stale bits due by 1,791 ps). A second tracker layout held to those ends missed its own setup by 31.4 ps, so the tracker keeps its earlier budgets (`doc/implementation.rst`, Crossings inside the window).
- Every crossing between units and between window parts with routed figures on both sides fits but the query loop above, the closest between units being the handoff's reset copy with 108 ps to spare. Crossings with the store, the block memory, the window top and the inner decoder's codeword have a routed figure on one side only (`doc/implementation.rst`).
- The routed framer has not been proved equal to its RTL. The check at its earlier layout ended without a verdict at its 60-minute budget at 14.7 GB, and the check of the current layout was stopped after 9 min 30 s at 10.8 GB to keep memory free beside other jobs (`make eq-bfec_framer`).
- `make synth` last ran at `3deb312`, before the current port budgets. In its linked timing every path between two units and between two window parts kept positive slack, but the window top's slot table register missed by up to 1,456.6 ps into the commit stages, records, tracker, scheduler and drain, because its unbuffered net drives about 190 loads. `i_rx_tready` into the output stage (-83.0 ps) and `i_rst_n` into the register file (-16.4 ps) missed only there, both positive in their routed units (`doc/implementation.rst`, Full design).
- CI takes longer than the half hour aimed at. The whole `.ci/run` at `6647035` passed in a fresh clone with an empty HOME in 3,762 s on 8 cores (coverage 3,242 s, tests 520 s), while layouts ran beside it: 139 passed with the one listed known failure, mutants 29 of 30 killed (M30 waived), every proof passed, coverage 3,008/3,008 lines, 1,067/1,068 branches and 88 of 105 cover bins (`doc/coverage.rst`).
