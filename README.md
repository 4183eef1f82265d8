# Bradawl-FEC

Bradawl-FEC is a 400 Gb/s forward-error-correction decoder and framer for a coherent optical DSP, in SystemVerilog for ASAP7 at one 480 MHz clock. It takes 1,152 five-bit LLRs a cycle, decodes an inner (288,256) QC-LDPC with soft information, a staircase code of 512 x 512-bit blocks with triple-error-correcting BCH components and an outer BCH over GF(2^14), and hands the payload to the client on a 1,024-bit AXI4-Stream. The total overhead is 20.8%.

```
 LLR 1152x5 --> framer --> ldpc_dec --> handoff --> sc_window <--> bch_dec x10
                                                        |
 AXI out <-- rx_out <-- outer_dec <---------------------+ drain
```

## Features

- Framer that searches all 1,152 lane offsets, with lock hysteresis, polarity restore after a cycle slip and a slip test that a burst over the alignment word cannot fool.
- Inner QC-LDPC decoder, four codewords a cycle, three unrolled iterations of layered normalized min-sum.
- Hard bits with one reliability bit each, with a burst rule that marks whole codewords unreliable.
- Staircase window of five blocks in 224 macros, ten syndrome-domain BCH(1024,991) decoders, a reliability veto and in-flight tracking of syndrome updates.
- Outer BCH decoder, row-code consistency check, descrambler and an output buffer that cuts through.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder a unit, `.f` file lists (`rtl/bfec.f` is the whole design) |
| `dv/` | reference model (C over DPI), unit benches, top-level testbench, formal proofs, mutants |
| `doc/` | interface specification, microarchitecture, design review, verification plan |
| `syn/` | timing constraints |
| `tools/` | the commands of the simulator, synthesis, router and equivalence checker, with versions |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint elab test
```

`make lint` runs Verilator with `-Wall` and slang on the whole design, `make elab` reads it for synthesis and refuses latches, loops, undriven and multiply driven nets, and `make test` runs every unit and top-level test and ends with a count of passes and failures. The tools and their versions are listed in `tools/README.rst`.

## Measured results

No figure is claimed yet.

## Known issues

- The transmit encoder, the frame builder and the APB register file are not built. Their ports are idle, every APB access ends with PSLVERR, and the receive path runs with the configuration defaults of `doc/interface.rst`.
- The requirement that frames are neither lost nor stalled at 100% input valid with tready low one cycle in eight cannot be met with these ports (239 beats a frame against 224 beats of port capacity). Frames are dropped whole and counted.
