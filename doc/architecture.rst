Bradawl-FEC microarchitecture
=============================

The receive path frames the 1,152-lane LLR stream, decodes the inner QC-LDPC with soft information, and passes hard bits with one reliability bit each into a staircase decoder. An outer BCH cleans up what the staircase leaves, and the payload goes to the client on AXI4-Stream. Everything runs on one 480 MHz clock (2.083 ns) on ASAP7. The frame format and the codes are specified in ``interface.rst``. This document describes how the units are built and why.

.. code-block:: text

    LLR 1152x5 -> framer -> ldpc_dec -> handoff -> sc_window <-> bch_dec x10
                                                       |
    AXI out <- rx_out <- outer_dec <------------------+ drain

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``bfec_framer``
     - alignment search at every lane offset, lock state machine, realignment, polarity restore
   * - ``bfec_ldpc_dec``
     - four inner codewords per cycle, layered normalized min-sum, three iterations unrolled
   * - ``bfec_handoff``
     - hard and reliability bits, inner correction count, row and column syndromes, tile staging
   * - ``bfec_sc_window``
     - block memory, syndrome store, pass scheduler, in-flight tracker, veto, flips, drain
   * - ``bfec_bch_dec``
     - one syndrome-domain t = 3 component decoder, one code per cycle, ten instances
   * - ``bfec_outer_dec``
     - outer syndromes, error locator, roots and positions, one codeword per 16 cycles
   * - ``bfec_rx_out``
     - payload extraction, corrections, descrambler, checks, output buffer, AXI4-Stream
   * - ``bfec_ram_sp``
     - one-port RAM wrapper: a fakeram macro where the shape has one, flops below 4,096 bits

Streams between units carry a valid and no ready. Nothing in the receive path stalls: the framer never waits for the window, the decoder pipeline drops stale decodes, and the output stage drops whole frames when its buffer lacks room.

Shared definitions
------------------

Every frame constant, the header layout, the configuration defaults and the types of the streams between units are in ``bfec_pkg``. The fields and the BCH generators are in ``bfec_gf_pkg``, and the inner code's base matrix, its line order and the decoder widths in ``bfec_ldpc_pkg``. There is one build.

We chose the following constants ourselves, and the checks named here confirm them.

- The alignment word was found by a random search with local improvement for a peak aperiodic sidelobe of 10 at weight 64. The model's self-test recomputes both.
- The field polynomials are x^11 + x^2 + 1 and x^14 + x^10 + x^6 + x + 1, both primitive. The generators are the products of the minimal polynomials of the odd powers of alpha up to 2t - 1, and the galois package checks them independently.
- The inner code's shifts were found by a search over the eight ``A(q)``, the assignment of the odd ``D(q)`` and the line order, for the largest minimum number of unsatisfied checks over every run of at least 10 inverted LLRs inside a codeword. The best found is 8, which is close to what random syndromes over some 40,000 runs allow. The burst rule no longer marks a codeword at 8, because AWGN at the operating point also fails 8 checks in 15% of codewords.
- The inner decoder's normalization is 0.75, done as ``n - (n >> 2)``.
- The stream-start field is sent as 0101 rather than as ones, so that a burst cannot fake it.

Staircase syndrome store
------------------------

The plan kept six syndrome slots. The window keeps seven, because the drain of block j-4 reads its set for 256 cycles after pass j while the set of block j+2 already receives column syndromes. A slot is released pair by pair as the drain reads it. The store is 7 x 512 x 33 bits in flops, banked 32 ways, with one write port for crossing deltas and one for the handoff, so the handoff never delays a delta.

Path resets
-----------

The reset of the receive units is ``i_rst_n`` combined with ``rx_en`` and registered in the top, so that no tree of about half a million loads hangs off an input port. There is one flop for each unit, and the window gets one for its own logic, one for each of its parts and one for each component decoder, because its top is synthesized with the parts as black boxes and cannot buffer a net that it shares with them. The flops carry ``keep`` so that synthesis does not merge them. The LLR input gets a register of its own in step with them, so the port still takes a word in every cycle with ``i_rst_n`` high and ``RX_EN`` set, and the units see that word in the cycle they leave reset. This costs one cycle of latency and 5,761 flops. The LLR word loads in every cycle and only its valid bit follows ``i_llr_valid``, because the framer reads the word only with its valid. This keeps ``i_llr_valid`` off the enables of 5,760 flops.

The output stage keeps the global reset, registered once, and sees ``rx_en`` on its own, so that a packet already started on the AXI port can close with a flagged tlast beat. Its copy of ``rx_en`` is registered from the value the register takes next, so it acts in the same cycle as the register and the closing beat comes at the same time as before. ``o_rx_tvalid`` is gated by the registered global reset to keep it low in the cycle the reset reaches the stage. ``i_rx_tready`` reaches the stage ungated, which keeps its port path short. In that cycle the stage is in reset, and the only register that still follows ``i_rx_tready`` is the beat data, which is not offered while ``o_rx_tvalid`` is low. The enables of the output buffer's macros are also gated by ``i_rst_n`` itself, because the registered copy is unknown at the first clock edge after power-up and a macro must never see an unknown enable.

The transmit path registers ``i_rst_n`` with ``tx_en`` the same way and gates its handshakes with the raw inputs as well. The register file keeps ``i_rst_n`` itself (fewer than a thousand flops), because its bus timing around reset is specified from the port.

.. include:: arch/framer.rst

.. include:: arch/ldpc.rst

.. include:: arch/handoff.rst

.. include:: arch/window.rst

.. include:: arch/bch.rst

.. include:: arch/outer.rst

.. include:: arch/out.rst

.. include:: arch/tx.rst
