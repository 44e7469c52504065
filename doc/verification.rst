Verification
============

The design is checked against reference models that were written from this specification by
engineers who did not read the RTL. Where a model and the RTL disagree, the specification decides
which one is fixed.

Reference models
----------------

.. list-table::
   :header-rows: 1

   * - Model
     - Location
     - Used by
   * - Bit-exact write path: CRC-32, modulation encoder and decoder, LDPC encoder, sector layout,
       precoder and precompensation
     - ``dv/model`` (C, called over DPI)
     - write-path unit and top-level tests
   * - Bit-exact read side: front end, equalizer, FDTS/DF, loops, format unit, NP-SOVA, layered
       min-sum decoder, read output
     - ``dv/model`` (C, over DPI)
     - soft-detector and decoder unit tests, top-level read tests
   * - Head and medium, AFE
     - ``dv/model`` (C, over DPI)
     - channel tests and every top-level read test
   * - Floating-point detection chain
     - ``dv/model`` (C)
     - accuracy reference
   * - Register description
     - ``sw/crz_regs.yaml``
     - register tests, header generation

The head-and-medium model follows *The Role of SP in Data-Storage*, sections "Communication
Channel Model for the Read/Write Process", "Media Noise" and "Nonlinearity": Lorentzian or MR
step response, transition position and width jitter, nonlinear transition shift, partial
erasure, and additive noise scaled by the SNR of equation (33) in "Performance Comparison".
Thermal asperities and media defects can be injected at any bit position. The AFE model applies
gain and phase codes two clocks after they change and quantizes to 6 bits.

Test kinds
----------

Every simulation test is self-checking, runs with assertions on and from random initial state
(``+verilator+rand+reset+2`` with unique X initialization), on fixed seeds listed in its
``seeds`` file. A test passes only if it prints ``TEST PASSED`` and exits cleanly. Each test has a
cycle watchdog, so a hang fails the test.

.. list-table::
   :header-rows: 1

   * - Prefix
     - Scope
   * - ``dv/unit/control_*``, ``ram_*``
     - register block, zone banks, statistics, RAM wrappers
   * - ``dv/unit/mod_*``, ``write_*``
     - modulation code, CRC, write path
   * - ``dv/unit/fe_*``, ``eq_*``, ``fdts_*``, ``loop_*``
     - live read-path units
   * - ``dv/unit/sd_*``
     - soft detector against the bit-exact model
   * - ``dv/unit/fmt_*``, ``mgr_*``
     - format unit and sector manager
   * - ``dv/unit/ldpc_*``
     - LDPC decoder and its APP memory
   * - ``dv/unit/out_*``, ``gate_*``
     - read output, gate qualification
   * - ``dv/unit/chan_*``
     - channel model checks (SNR scaling, AFE, floating-point model)
   * - ``dv/top/wr_*``, ``ctl_*``
     - top-level write path, resets, zones, gates and statistics
   * - ``dv/top/rd_*``, ``e2e_*``
     - top-level read path and end-to-end sectors

Read model schedule
-------------------

The read model follows every framed sector through a clock-level schedule of the sector manager,
the replay detector, the decoder and the read output. It uses the constants of the
specification (``DEADLINE_CLOCKS``, ``STOP_MARGIN``, ``REPLAY_CLOCKS``, ``MIN_DECODE_CLOCKS``, the
job-time rule for ``write_ext``), the decoder's job phases (154 load clocks, 442 clocks per
iteration, 41 clocks between overlapped jobs, 201 clocks from the last iteration to
``done_valid``) and the read-data port's ``tready`` of every clock. The grant, LLR-full and
replay-end clocks of the model are estimates from the frame timing, so a decision that falls
within a few tens of clocks of a rule's limit can differ from the design.

The model counts the entries of the manager's descriptor queue as the owed statuses, less the
oldest one when it is final (the read output holds it) and the next one when both are final (the
output register holds it). A record that finds 16 entries is dropped and counted. The model's
read output takes a status without data in one clock, where the design takes a few, so a drop
decided while the queue drains can differ from the design.

A sector whose pass the model cuts at its stop time is checked by ``seq``, by its result
(``GOOD`` or ``UNCORRECTABLE``) and by the presence of its data, because a stopped job is not bit
exact. Every other read status is compared field by field with the model, and its data word by
word with the model and, for a ``GOOD`` sector, with the written data.

.. list-table:: Top-level tests of the detector-decoder iteration
   :header-rows: 1

   * - Test
     - Case
   * - ``rd_replay_8``, ``rd_replay_4``
     - Back-to-back sectors at 21 dB with caps of 4 and 4, some decoded in the second global
       iteration, statistics read back and compared with the statuses
   * - ``rd_retry_extended_8``
     - Three back-to-back sectors in ``RETRY_EXTENDED``, the first in replay while the younger two
       converge
   * - ``rd_retry_modes_8``
     - Extended caps, forced sync on a sector with both marks destroyed, frozen loops
   * - ``rd_redecode_8``
     - An uncorrectable retained sector, a refused command with a wrong sequence number, and a
       re-decode with the extended caps while back-to-back live reads run
   * - ``rd_overrun_8``, ``rd_overrun_4``
     - Read-data port stalled through seven gates, sectors captured before the stall delivered
       after it, later ones ``OVERRUN``, none ``UNCORRECTABLE``
   * - ``rd_status_lost_8``, ``rd_status_lost_4``
     - Read-data port stalled through 20 gates, then released. Every status that goes out must
       match the model, whose descriptor queue drops the same records, and every data packet must
       have its status. ``STAT_RD_STATUS_LOST`` must equal the model's drop count, and
       ``IRQ_STATUS.RD_STATUS_LOST`` must be set and clear on a write of 1. Two more sectors are
       then read without a stall and must be ``GOOD`` with no further drop
   * - ``rd_erasure_spread_8``
     - A 128-bit dropout at 21.5 dB with no guard in the front end, so that its effect reaches
       past the flagged samples. The first-pass iterations with and without the erasure pointers
       are printed, and the status (``corrected_bits`` included) must match the model with them
   * - ``rd_erasure_burst_8``, ``rd_erasure_burst_4``
     - A 128-bit dropout in the data field
   * - ``rd_deadline_8``, ``rd_deadline_4``
     - Every sector fails its first pass of 4 iterations and never converges, with the read data
       drained at full rate. Every sector must get a second pass, and the fewest second-pass
       iterations before the stop time is printed and must be at least 4

Proofs
------

SymbiYosys proofs are in ``dv/formal``. Each property is also written as a concurrent assertion in
the unit's bound checker, so it runs in every simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
   * - ``modcode``
     - The modulation encoder's output stream never violates its k, I and MTR limits
   * - ``fdts``
     - The FDTS/DF decision equals the maximum-metric path decision
   * - ``sd_pm``
     - Normalized path metrics never overflow
   * - ``status_judge``
     - A sector is reported good only with a zero syndrome and a matching CRC
   * - ``control_banks``
     - Zone bank hand-over rules
   * - ``mgr_desc_order``
     - Sector descriptors leave the sector manager in sector order

Planted faults
--------------

``dv/mutants/mutants.tsv`` lists one-line RTL faults. Every row is a deliberate test bug, applied
only to a copy of the tree. ``make mutants`` runs the rows of the units whose own tests pass
against each row's test.
