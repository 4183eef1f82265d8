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

Synthesis, layout and equivalence results are in `doc/implementation.rst`, each with the commit it describes. `bfec_regs`, `bfec_bch_dec`, `bfec_outer_dec`, `bfec_rx_out` and `bfec_tx` were routed whole at both corners with no negative setup or hold slack, no unrouted net and no router DRC violation, and each routed netlist was proved equal to its RTL (`make pnr-<unit>`, `make eq-<unit>`). Sub-modules of the window and the inner decoder are synthesized and laid out as tops with parameters from `syn/modules.mk` (`make pnr-<module>`), and one check-node unit and one layer stage of the inner decoder are routed clean and proved equal. The synthesized netlist of every unit, and the routed ones of `bfec_regs`, `bfec_bch_dec` and `bfec_tx`, leave reset with every control output known when started from unknown state (`make gls-reset-<unit>`). `make synth` synthesizes every unit alone and times `bfec_top` linked over their netlists. The framer's lock hysteresis and the delta queues' freedom from lost updates are proved without a depth bound by `make formal`, and the commit stages with the queues to a depth of 8 cycles. `make mutants` applies 30 one-line RTL faults to copies of the design, each against its own test.

## Known issues

- The requirement that frames are neither lost nor stalled at 100% input valid with tready low one cycle in eight cannot be met with these ports: a frame is 239 beats and the port carries 224 beats per 256 cycles. Frames are dropped whole and counted, from frame 16 on (`make test-top-bp-full`).
- `test-top-circulant-burst` fails: inverting exactly the 32 scattered bits of one information circulant gives another inner codeword, so its bits are marked reliable and the veto blocks their correction. The frame is flagged, never passed wrong. No contiguous burst produces this pattern.
- The burst rule marks codewords by runs of saturated LLRs, so it relies on the input scale that the interface sets (a noise-free bit at +-12). At that scale it marks 0.15% of codewords at pre-FEC BER 1e-2 and 0.10% at 5e-3 under AWGN, and every codeword touched by a saturated burst of 10 or more LLRs. At 14 and 16 steps per unit amplitude the share at 1e-2 grows to 7.7% and 46% (`make test-model-burst`). A wrong-sign burst that is not saturated is marked only where a codeword fails 20 or more checks.
- The framer's slip test reads the parity of three codewords. At pre-FEC BER 5e-2 a burst over the alignment word is taken for a slip about 4% of the time, by estimate, and about 6% of real slips are missed at the first word.
- A wrong-sign burst over all of codeword 0 of the first frame that the framer's hunt meets also inverts the zero bits of the header, so the hunt takes an inverted candidate and the lock comes three frames after the burst (`make test-framer-burst`).
- The pre-FEC BER window is counted in frames at the handoff, so its inner corrections are exactly those of its frames, but staircase flips and outer corrections are added when they happen, up to about six frames later.
- A decode of the oldest set that the window refuses for lack of queue room is never decoded again, because that pass is the last one that holds the set. Refusals are counted (`CNT_REFUSED`) and need four entries in one bank's queue.
- The commit-stage proof is bounded at 8 cycles (`make formal-window`). A code read while its delta waits in the queue's input stage needs 10 cycles, so that case rests on `test-window-staged` and the bound assertions that every window case runs. The queue input stage came after the review of the window's plan and was not reviewed again. No bench case resets the window for one cycle in mid-pass.
- The one full run of `make synth` describes commit `cf9b300`, before the receive reset was registered and before the changes to the window, inner decoder, handoff and framer: 5.2 million cells, 624,044 flops, and a setup miss of 2.18 ns with an ideal clock on the then combinational receive reset, which is now registered. Its link step needed 22.8 GB of the machine's 24 GB, so the full run does not fit with headroom, and it reported the paths between the framer and the inner decoder only. It has not been repeated on the current design.
- `bfec_handoff`, `bfec_framer`, `bfec_ldpc_dec` and `bfec_sc_window` have not been laid out whole. Every layout and equivalence result describes commit `cf9b300` or an earlier one, and the RTL of `bfec_regs`, `bfec_tx` and `bfec_rx_out` has changed since (counters, registered resets), so those layouts must be repeated. Of the sub-modules, the window's drain misses hold by 53 ps on inputs that feed registers almost directly, because the port minimum delay of 20 ps does not include the launching clock's latency, and the other window parts have not been laid out. The whole inner decoder and the whole window have not been synthesized since their timing changes.
- Timed as parts alone by the synthesis estimate, the framer's two aligner selects keep 41 and 46 ps, and the window's commit decision, grouping stage and queue merge 65, 45 and 36 ps (-137, -167 and -76 ps with an ideal clock), below the 100 ps that a unit should keep.
- The top-level noise-free case has not passed on the linked netlist of `cf9b300` after two attempts (`make gls-top-noise-free`). From a random start state the simulator reached 22.9 GB while compiling and was stopped. From unknown state in four states it ran four frames in order, but every output beat carried unknown data bits and one `tlast` beat an unknown `tuser`, which is not yet traced.
- `make coverage` took 86 minutes in CI on 8 cores of a loaded machine (5 jobs, two cases at a time), and we estimate about 22 minutes on 8 cores of a machine of its own, which with the other steps makes CI about 37 minutes. CI can run `.ci/run coverage` as a job of its own beside the other steps. Every unit, `bfec_top` and the whole RTL met 90% of lines and branches (2,807 of 2,809 lines and 1,033 of 1,037 branches), and 77 of 104 cover bins were hit, the missed ones being crosses of APB access and error, crosses of impairment kind and placement, and the kind used only by `circulant-burst`. `x-start` is left out of coverage because it needs a four-state start. Details in `doc/coverage.rst`.
