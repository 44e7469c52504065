Architecture
============

The read path runs at the line rate and never stalls. Samples enter at ``LANES`` per clock, pass
through the front end and the equalizer, and reach the FDTS/DF detector, whose decisions close
the gain and timing loops and feed the format unit. When the format unit finds a sync mark, it
frames the sector and hands the equalized samples to the soft detector and to the sector
manager's sample buffer. The soft detector's channel LLRs fill an LLR slot, and the sector
manager queues a decoding job for the LDPC decoder. A sector that does not converge goes around
once more: the decoder's extrinsic information and the stored samples drive a second soft
detector pass, and the decoder restarts. Decoded sectors go to the read output, which removes
parity, decodes the modulation code, checks the CRC and sends data and status to the controller.

The write path encodes each sector from the controller (CRC-32, the rate-16/17 modulation code
and the systematic LDPC code), holds it in a two-slot buffer and, when the write gate rises,
serializes it with preamble, sync marks and postamble through the NRZI precoder and the write
precompensation.

Builds
------

.. list-table::
   :header-rows: 1

   * - Build
     - Top
     - Lanes
     - Line rate
     - Soft-detector instances
     - Sector time
   * - Large
     - ``crz_rdc8``
     - 8
     - 3.4 GS/s
     - 2 (live pass and replay pass)
     - 4,888 clocks
   * - Small
     - ``crz_rdc4``
     - 4
     - 1.7 GS/s
     - 1 (live windows first, replay in spare slots)
     - 9,775 clocks

Both builds come from one RTL tree with a ``LANES`` parameter. There is one clock of 425 MHz,
which APB also uses, so the block has no clock-domain crossing.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``crz_frontend``
     - DC offset and baseline wander, MR asymmetry, thermal-asperity and dropout detection,
       erasure marking
   * - ``crz_equalizer``
     - 10-tap FIR per lane with one shared tap set, factory load and freeze
   * - ``crz_fdts``
     - FDTS/DF with tree depth 2 on the 3-tap target
   * - ``crz_gain_loop``
     - Zero-forcing AGC
   * - ``crz_timing_loop``
     - Phase detector, second-order loop, zero-phase start
   * - ``crz_loop_acq``
     - Feed-forward acquisition on the preamble: coarse window, least-squares fit of phase and
       frequency, gain estimate
   * - ``crz_loop_error``
     - Decision-directed timing and gain errors for both loops, track-mode flag
   * - ``crz_format``
     - Preamble detection, sync search, framing, erasure ranges
   * - ``crz_soft_detector``
     - Windowed 16-state noise-predictive SOVA with 6 engines and a reorder buffer
   * - ``crz_sector_manager``
     - Sample, LLR and a-priori buffers, slots, decoding and replay jobs, deadlines, retained
       sector
   * - ``crz_ldpc_decoder``
     - Layered normalized min-sum decoder with early stop
   * - ``crz_read_output``
     - Output buffer, modulation decoder, CRC check, read data and status
   * - ``crz_write_path``
     - CRC, modulation and LDPC encoders, sector buffer, serializer, precoder, precompensation
   * - ``crz_control``
     - APB4 registers, zone tables with shadowing, statistics, interrupt
   * - ``crz_gate``
     - Read and write gate qualification, zone bank hand-over at each gate rise
   * - ``crz_status_merge``
     - Merges read and write statuses onto the status port

Units are connected through SystemVerilog interfaces with modports (``rtl/if``), and the shared
widths, fields and states are in ``crz_pkg``. The tops have flat ports.

Sector buffers
--------------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Slots
     - Contents
   * - Sample buffer
     - 4 (3 in flight, 1 retained)
     - Equalized samples and erasure bits from the last 24 bits of sync mark B through the
       postamble
   * - Channel LLR buffer
     - 3
     - 38,912 LLRs of 6 bits in codeword order
   * - A-priori buffer
     - 2
     - Decoder extrinsic for the replay pass
   * - Output buffer
     - 2
     - Hard decisions of the information columns

Memories larger than 4,096 bits sit behind the wrappers ``crz_ram_sp`` and ``crz_ram_1r1w`` and map
onto the ASAP7 fakeram macros (see :doc:`units/ram`).

Timing
------

At 2.353 ns a pipeline stage holds one 16-bit multiply or about two short adds at the ASAP7 slow
corner. The radix-4 add-compare-select recursion of the soft detector is the one loop that cannot
be pipelined. Every other path is pipelined to fit, and no logic divides a signal or searches a
RAM.
