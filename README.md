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

Synthesis, layout and equivalence results are in `doc/implementation.rst`, each with the commit it describes. `bfec_regs`, `bfec_bch_dec`, `bfec_outer_dec`, `bfec_rx_out`, `bfec_tx` and `bfec_handoff` were routed whole at both corners with no negative setup or hold slack, no unrouted net and no router DRC violation, and each routed netlist was proved equal to its RTL (`make pnr-<unit>`, `make eq-<unit>`). The register file, the component decoder, the outer decoder and the handoff were laid out at `48fc047`, the transmit path at `69cb6d3`, whose transmit RTL is that of `48fc047`, and the output stage at `202d781`. Sub-modules of the window and the inner decoder are synthesized and laid out as tops with the parameters and part constraints that `syn/modules.mk` names (`make pnr-<module>`). One check-node unit and one layer stage of the inner decoder, and the window's scheduler, delta queues, commit stages, tracker and drain, are routed with no negative slack at either corner, no unrouted net and no router DRC violation, and proved equal to their RTL. The synthesized netlist of every unit, the routed ones of `bfec_regs`, `bfec_bch_dec`, `bfec_outer_dec`, `bfec_rx_out`, `bfec_tx`, `bfec_handoff` and `bfec_framer`, and the linked netlist of the whole design leave reset with every control output known when started from unknown state (`make gls-reset-<unit>`, `make gls-reset-bfec_top`). So do the synthesized netlists of the seven window parts that have control outputs, and the routed schedule, records, tracker, delta queues, commit stages and drain (`make gls-reset-<module>`, `make gls-reset-routed-<module>`). The reset check also applies a one-cycle reset after unknown inputs. There the commit stages' netlists of `48fc047` showed refusal-count bits unknown for one cycle, which the commit stages' change of `4beddbc` cleared on a new synthesis. Their routed netlist predates that change. The check-node unit and layer stage of the inner decoder, which have no reset, leave every output known once the first word has passed, synthesized and routed (`make gls-reset-<module>`, `make gls-reset-routed-<module>`). `make synth` synthesizes every unit alone and times `bfec_top` linked over their netlists, and the linked netlist runs the top-level noise-free case from unknown state (`make gls-top-noise-free`). The framer's lock hysteresis and the delta queues' freedom from lost updates are proved without a depth bound by `make formal`, and the commit stages with the queues to a depth of 8 cycles. `make mutants` applies 30 one-line RTL faults to copies of the design, each against its own test.

## Known issues

- The requirement that frames are neither lost nor stalled at 100% input valid with tready low one cycle in eight cannot be met with these ports: a frame is 239 beats and the port carries 224 beats per 256 cycles. Frames are dropped whole and counted, from frame 16 on (`make test-top-bp-full`).
- `test-top-circulant-burst` fails: inverting exactly the 32 scattered bits of one information circulant gives another inner codeword, so its bits are marked reliable and the veto blocks their correction. The frame is flagged, never passed wrong. No contiguous burst produces this pattern.
- The burst rule marks codewords by runs of saturated LLRs, so it relies on the input scale that the interface sets (a noise-free bit at +-12). At that scale it marks 0.15% of codewords at pre-FEC BER 1e-2 and 0.10% at 5e-3 under AWGN, and every codeword touched by a saturated burst of 10 or more LLRs. At 14 and 16 steps per unit amplitude the share at 1e-2 grows to 7.7% and 46% (`make test-model-burst`). A wrong-sign burst that is not saturated is marked only where a codeword fails 20 or more checks.
- The framer's slip test reads the parity of three codewords. At pre-FEC BER 5e-2 a burst over the alignment word is taken for a slip about 4% of the time, by estimate, and about 6% of real slips are missed at the first word.
- A wrong-sign burst over all of codeword 0 of the first frame that the framer's hunt meets also inverts the zero bits of the header, so the hunt takes an inverted candidate and the lock comes three frames after the burst (`make test-framer-burst`).
- The pre-FEC BER window is counted in frames at the handoff, so its inner corrections are exactly those of its frames, but staircase flips and outer corrections are added when they happen, up to about six frames later.
- A decode of the oldest set that the window refuses for lack of queue room is never decoded again, because that pass is the last one that holds the set. Refusals are counted (`CNT_REFUSED`). A refusal comes either from inputs already queued or in flight that leave a bank too little room, or from one decision that brings a bank more inputs than that room, even with every queue empty (`make test-window-refuse-empty`, `make test-window-refuse-five`). In the reference model at pre-FEC BER 1e-2 under AWGN (7,000 frames, seed 1, `make perf-refusals MODEL_JOBS=2`), 7 decodes were refused, about one in 1,000 frames, each from one decision alone with nothing queued in the banks it touched, and none of the oldest set, and the output was the same bit for bit with the rule turned off. At 5e-3 there was no refusal, and at 1.4e-2 there were 0.15 a frame, still none of the oldest set and with the same output (`doc/arch/window.rst`).
- The commit-stage proof is bounded at 8 cycles (`make formal-window`). A code read while its delta waits in the queue's input stage needs 10 cycles, so that case rests on `test-window-staged`, `test-window-stale-edges` and the bound assertions that every window case runs. A run of the same proof to 11 cycles, which reaches a code issued again two cycles after its decision, passed outside CI. The queue input stage was reviewed only after its RTL had been written (`doc/design_review.rst`). That no queue ever needs more than its four entries is checked by a bench assertion in every window case, not proved.
- The full run of `make synth` describes commit `325ef47`: 5.40 million cells, 740,481 flops, and a link that peaks at 6.3 GiB. With an ideal clock, unbuffered nets and wires estimated from the area of the whole design, its worst paths lie inside the window, from the records part to the block memory (-1,315 ps), and two top-port paths miss, `i_rx_tready` into the output stage by 83 ps and `i_rst_n` into the register file by 16 ps. Every path between two units keeps positive slack since the receive reset and the handoff's block strobes got one register copy for each load group. No layout of the top or of the window has been run to show that the remaining paths close. The RTL has registered the crossing from the records part to the block memory since (`64006b1`), and `make synth` has not been run again.
- `bfec_ldpc_dec` (1.8 million cells) and `bfec_sc_window` (2.1 million) have not been laid out whole: scaled from the handoff, the inner decoder alone would need about 29 GB and over two hours, on a machine of 24 GB. `bfec_framer` meets both corners at `d5d0657` (`make pnr-bfec_framer`), because its configuration copies no longer take `i_rst_n`, which arrives behind hold buffers, but its routed netlist has not been proved equal to its RTL: the check ran to its 60-minute budget without a verdict. The layout of `bfec_rx_out` describes `202d781`. The handoff, laid out again at `48fc047`, keeps 44.7 ps of setup at the slow corner on a path from `i_cw` that hold repair lengthened by 911 ps, because its clock arrives 348 ps late, the same cause as the framer's earlier misses. Of the window parts the scheduler, delta queues, commit stages and tracker (with the RTL of `48fc047`) and the drain (at `325ef47`) are laid out alone and meet both corners, the tracker in its second attempt. All but the scheduler read constraints for the part alone (`syn/bfec_sc_win_*.sdc`), which give each port shared inside the window the time its neighbour leaves it, and the inputs a minimum delay behind the window's clock tree. The records part of `d2e80f0` misses setup at the slow corner by 155.4 ps in its second layout, from `i_q_last` to `o_feed`, a path through the part that the neighbours' layouts would leave about 395 ps against the 522 ps it takes. Put together, the layouts of the delta queues and the commit stages leave the queue-count path between them about 130 ps longer than the period at the slow corner. The syndrome store, the block memory, the window top and the inner decoder's `bfec_ldpc_codeword` are not laid out, and the commit-stage layout predates the event-register change of `4beddbc`. The units keep their constraints.
- Timed as parts alone, the window's commit decision, grouping stage and queue merge 43, 44 and 71 ps after their second restructure (`make synth-bfec_sc_win_commit`, `make synth-bfec_sc_win_dq`, with the part port budgets of `syn/bfec_sc_win_commit.sdc` and `syn/bfec_sc_win_dq.sdc`), and the decision path 15 ps when the commit stages were synthesized again at `4beddbc`, all below the 100 ps that a unit should keep. Synthesis spends spare time on area, and with 100 ps more setup uncertainty both window parts still meet the clock, so these figures do not show logic that is too deep. The records part, with its own port budgets (`syn/bfec_sc_win_rec.sdc`), keeps 51 ps on the commit bits into its ring and misses by 16 ps on the path from the schedule's last stripe number to the feed of the commit stages (`make synth-bfec_sc_win_rec`), and the block memory keeps 30 ps under the unit budget (`make synth-bfec_sc_win_mem`). The window top, built with its parts as black boxes, missed by 188 ps between the records part and the block memory at `325ef47` and meets the clock with 144 ps at `7d6b20d` (`make synth-bfec_sc_window`). No margin for synthesis has been added to the common constraints.
- The gate-level cases describe the netlists of `325ef47`, except the framer's own noise-free and reset cases (`make gls-unit-noise-free-bfec_framer`, `make gls-reset-bfec_framer`), which describe `d5d0657`. `make gls-top-noise-free` passes on the whole linked netlist from unknown state, and `make gls-unit-noise-free-<unit>` on every unit and every window part. The commit stages and the delta queues pass on their netlists of `75b9657`, with the one window assertion that reads their registers by name compiled out for those two runs. Two earlier attempts on `cf9b300` failed, the first for memory and the second on unknown output data, traced to the block memory's lane fields and fixed in the RTL.
- CI takes longer than the half hour we aim at. The whole `.ci/run` passed in a fresh clone of `3ac7f9b` with an empty HOME in 2,820 s (47 minutes) on 8 cores, with a layout beside it for its first 20 minutes: lint 129 s, elab 14 s, formal 271 s and mutants 108 s beside coverage (2,107 s), then the test suite 713 s (130 passed, the one listed known failure). An earlier run at `4fe09ee`, with the machine to itself and five top-level cases fewer, took 2,317 s. It was not measured on two cores, where the CPU time of the coverage step alone gives about 76 minutes. Coverage in the run of `3ac7f9b` met 90% in every unit, in `bfec_top` and in the whole RTL (2,945 of 2,945 lines and 1,044 of 1,045 branches after the exclusions of `dv/coverage/exclusions.txt`), and 78 of 105 cover bins were hit. The missed bins are crosses of APB access and error, crosses of impairment kind and placement, and the kind used only by `circulant-burst`. `x-start` runs only in the simulator, because it needs a four-state start. Details in `doc/coverage.rst`, whose tables describe an earlier run.
