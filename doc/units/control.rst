Control block
=============

The control block (``crz_control``) is the APB4 completer of the channel. It
runs on ``clk``, which also serves as PCLK. It holds the global controls, the
soft channel reset, the zone parameter table with its two parameter banks, the
retry mode, the interrupt registers, the retained-sector commands, the live
loop-state readback and the sector statistics. The register map, the field
reset values and the zone-table layout are in :doc:`../registers`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - Clock and synchronous active-low reset.
   * - ``apb``
     - ``crz_apb_if.completer``
     - Register port.
   * - ``cfg``
     - ``crz_cfg_if.ctrl``
     - Parameter banks ``bank[0]`` and ``bank[1]``, global controls ``glb`` and the soft
       channel reset ``chan_rst``.
   * - ``zone``
     - ``crz_zone_ctl_if.ctrl``
     - Bank hand-over with the gate unit and the release pulses of the format unit and the
       write path.
   * - ``retain``
     - ``crz_retain_if.ctrl``
     - Retained-sector commands and state.
   * - ``loop_state``
     - ``crz_loop_state_t``
     - Live gain, phase, frequency, equalizer taps and DC offset.
   * - ``events``
     - ``crz_event_t``
     - One-clock event pulses for statistics and interrupts.
   * - ``status``
     - ``crz_status_if.mon``
     - The merged status stream. A transfer is counted when ``valid`` and ``ready`` are
       both high.
   * - ``wr_status_lost``
     - input
     - One-clock pulse for each write status dropped at the write path's full status queue.
   * - ``rd_status_lost``
     - input
     - One-clock pulse for each read status dropped at the sector manager's full descriptor
       queue.
   * - ``irq``
     - output
     - Level interrupt.

APB transfers
-------------

The block answers every transfer from registers, so ``pready``, ``prdata`` and
``pslverr`` are flop outputs. The response is prepared in the setup clock and
given in the access phase:

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
     - Value or effect
   * - Register read
     - 0
     - The register's value in the setup clock.
   * - Register write
     - 0
     - Takes effect at the end of the access clock.
   * - Zone-table read
     - 1
     - The table word in the setup clock.
   * - Zone-table write
     - 0
     - Written at the end of the access clock.

``pready`` is high only in the last clock of an access phase. It is low in
every other clock and in every clock in which ``rst_n`` is low, so no
transfer is accepted during reset. ``pready`` and ``pslverr`` are the only
outputs with a path from ``rst_n`` that does not pass through a flop. A setup phase in the first clock after reset is handled
normally. If ``rst_n`` is released while the requester is already in an
access phase, the block prepares the response in that clock and completes the
transfer one clock later (two clocks later for a table read). A transfer in
progress when ``rst_n`` falls is dropped without effect.

``pstrb`` and ``pprot`` are ignored, and every write writes the whole word.
The ``pslverr`` cases are listed in :doc:`../registers`. A refused write has no
effect, and a refused read returns 0.

The live inputs (``loop_state`` and the ``retain`` state) pass through one
register stage, so a read of ``LOOP_CODES``, ``LOOP_FREQ``,
``LOOP_DC_OFFSET``, ``EQ_TAP_n`` or ``RETAIN_STATUS`` returns the input value
of the clock before the setup clock. Registers read in separate transfers may
show values of different clocks.

Reset
-----

``rst_n`` resets every register, both parameter banks (to the defaults of
the zone-table layout), the bank use counts, the interrupt registers and the
statistics. Bank 0 is then active with zone 0, and no bank is pending. The
zone-table RAM is not reset, so you must write a zone before you load it.

Soft channel reset
------------------

A write of ``CONTROL`` with ``CHAN_RESET`` set holds ``cfg.chan_rst`` high for
16 clocks, starting in the clock after the write. ``CHAN_RESET`` reads 1 while
it is high. A second such write while the reset runs restarts the 16 clocks
from that write. The other ``CONTROL`` fields are written by the same access
as usual.

The soft reset keeps the registers, the zone table, the parameter banks, the
interrupt state and the statistics. It clears both bank use counts, because
it empties the live units without release pulses. A zone load in progress
continues.

Zone parameters
---------------

The table holds 16 zones of 64 words in a ``crz_ram_sp`` of 1,024 x 32
bits. Words 0 to 29 of a zone map onto ``crz_zone_t``, and words 30 to 63 are
stored but never loaded. The live units read their parameters from
``cfg.bank[tag.bank]``, so a zone takes effect only through a bank.

Loading a bank
~~~~~~~~~~~~~~

A write of ``NEXT_ZONE`` requests a load of that zone into the bank that is
not active (the target bank). The sequence is as follows:

#. ``zone.pending_loading`` (``ZONE_STATUS.LOADING``) rises in the clock after
   the write, and ``zone.pending_valid`` falls.
#. The load waits until the target bank's use count is zero. In the first
   clock in which it is zero, the load starts.
#. From the next clock, the block reads words 0 to 29 of the zone, one word
   in every clock in which the APB side does not use the table RAM. An APB
   table read uses the RAM in its setup clock and a table write in its
   access clock, and in those clocks the load waits.
#. ``pending_loading`` falls and ``pending_valid`` rises three clocks after
   the last word is read. The ``ZONE_LOADED`` interrupt cause is set and
   ``pending_zone`` names the loaded zone.

Without APB table traffic, ``pending_loading`` therefore falls 33 clocks
after the start clock of step 2, and a load that does not wait keeps it high
for 33 clocks. While it is high, the gate unit
ignores a gate that rises and reports ``ZONE_NOT_READY``.

Taking a bank
~~~~~~~~~~~~~

``zone.take`` pulses for every gate start that the gate unit accepts, read or
write. The starting sector uses the pending bank if ``pending_valid`` is 1,
and the active bank otherwise. In the first case the pending bank becomes
active in that clock (``active_bank`` flips, ``active_zone`` takes
``pending_zone`` and ``pending_valid`` falls). Either way the use count of the
sector's bank goes up by one.

Between read gates the gain loop returns the VGA code to the default of the bank
that the next gate would take, or holds it for a frozen-loops retry (see
:doc:`loops` under "Starting gain code"). It reads ``active_bank``,
``pending_valid`` and ``retry`` through two registers in ``crz_core``. For the first
sample of a sector to be read at its zone's code, the zone load must be complete
5 clocks before the read gate rises, and the ``RETRY`` write must end 6 clocks
before it.

``zone.release_fmt`` (from the format unit) and ``zone.release_wr`` (from the
write path) each end one sector's use of the bank that comes with the pulse.
The count goes down by one per pulse. A bank is loaded only while its count is
zero and it is not active, so the parameters of a sector never change while
any live unit still works on it. The counts are 5 bits wide. Their values are
readable in ``ZONE_STATUS``.

When requests meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - APB write into the zone that is being loaded, after the load has started
       reading
     - The load restarts from word 0, so the bank ends up with the zone as last
       written.
   * - APB write into the zone of the active or pending bank
     - The bank does not change. Only a new ``NEXT_ZONE`` write copies the zone
       again, so the write affects only sectors that start after that load.
   * - ``NEXT_ZONE`` written while a load is in progress
     - The running load is dropped, and the zone of the last write is loaded
       into the same target bank.
   * - ``NEXT_ZONE`` written while a loaded bank is pending
     - The pending bank is dropped and reloaded.
   * - ``NEXT_ZONE`` write and ``take`` in the same clock
     - The take is applied first and may switch banks. The load then targets
       the bank that is not active after the take.
   * - APB table access and the load in the same clock
     - The APB access wins and the load waits one clock.
   * - ``take`` and a release of the same bank in one clock
     - Both are counted, so the count does not change.
   * - Two releases of the same bank in one clock
     - The count drops by two.
   * - A release of a bank whose count is zero
     - Ignored. The checker reports it as an error of the sender.
   * - Soft channel reset
     - Both counts are held at zero while ``chan_rst`` is high.

Retry mode
----------

``RETRY.MODE`` drives ``zone.retry`` in every clock. The gate unit copies it
into the tag of each sector that starts, so a change affects only sectors that
start after the write. Codes 5 to 7 are refused with ``pslverr``.

Retained-sector commands
------------------------

A write of ``RETAIN_RELEASE`` with ``RELEASE`` set pulses
``retain.release_cmd`` for one clock, in the clock after the write. A write of
``REDECODE`` with ``START`` set pulses ``retain.redecode_cmd`` in the clock
after the write and sets ``retain.redecode_seq`` to ``SEQ``, which holds until
the next such write. Whether a re-decode is accepted is decided by the sector
manager, which also reads ``cfg.glb.redecode_allowed``. A refusal
(``retain.refused``) sets the ``REDECODE_REFUSED`` interrupt cause.

Interrupts
----------

A status transfer or an event sets its cause in ``IRQ_STATUS`` at the end of
the clock after the transfer or event. ``SNAPSHOT_DONE`` is set at the end of
the clock after the ``STATS_CTRL`` write and ``ZONE_LOADED`` when the load
completes. A write of 1 clears a cause. If a cause is set in the same clock
as the write that clears it, it stays set, so no cause is lost. ``irq`` is
high while any cause is set whose bit in ``IRQ_ENABLE`` is 1.

.. list-table:: Causes from the status stream
   :header-rows: 1

   * - Status
     - Cause
   * - read, ``UNCORRECTABLE``
     - ``UNCORRECTABLE``
   * - read, ``SYNC_MISSED``
     - ``SYNC_MISSED``
   * - read, ``OVERRUN``
     - ``OVERRUN``
   * - write, ``UNDERRUN``
     - ``UNDERRUN``
   * - ``GATE_ERROR`` or ``LENGTH_ERROR``
     - ``GATE_ERROR``
   * - ``GATE_OVERLAP``
     - ``GATE_OVERLAP``
   * - ``ABORTED``
     - ``ABORTED``
   * - ``ZONE_NOT_READY``
     - ``ZONE_NOT_READY``
   * - ``REDECODE_REFUSED``
     - ``REDECODE_REFUSED``

The events add ``GATE_OVERLAP`` (``events.gate_overlap``),
``REDECODE_REFUSED`` (``events.redecode_refused`` or ``retain.refused``),
``DEFECT`` (``events.ta_event`` or ``events.dropout_event``),
``WR_STATUS_LOST`` (``wr_status_lost``) and ``RD_STATUS_LOST``
(``rd_status_lost``). Both lost-status pulses are sampled once before they
set their cause, as the status stream is.

Statistics
----------

The block counts the merged status stream and the events in 30 counters of
32 bits, which saturate at 0xFFFFFFFF. A read status is a transfer with
``write`` = 0, and a write status one with ``write`` = 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Increment per clock
   * - ``STAT_READ_SECTORS``
     - 1 per read status
   * - ``STAT_GOOD``
     - 1 per read status with result ``GOOD``
   * - ``STAT_UNCORRECTABLE``
     - 1 per read status with result ``UNCORRECTABLE``
   * - ``STAT_SYNC_MISSES``
     - 1 per read status with result ``SYNC_MISSED``
   * - ``STAT_OVERRUNS``
     - 1 per read status with result ``OVERRUN``
   * - ``STAT_WRITE_SECTORS``
     - 1 per write status
   * - ``STAT_UNDERRUNS``
     - 1 per write status with result ``UNDERRUN``
   * - ``STAT_DEFECTS``
     - ``ta_event`` + ``dropout_event``
   * - ``STAT_ERASED_BITS``
     - ``erased_bits`` of a read status
   * - ``STAT_LOCAL_ITERS``
     - ``local_iters`` of a read status
   * - ``STAT_SECOND_GLOBAL``
     - 1 per read status with ``global_iters`` of 2 or 3
   * - ``STAT_CORRECTED_BITS``
     - ``corrected_bits`` of a read status
   * - ``STAT_WR_STATUS_LOST``
     - 1 per ``wr_status_lost`` pulse
   * - ``STAT_RD_STATUS_LOST``
     - 1 per ``rd_status_lost`` pulse
   * - ``STAT_ITER_HIST_n``
     - 1 per read status with result ``GOOD`` or ``UNCORRECTABLE`` and
       min(``local_iters``, 15) = n

The counters themselves are not readable. A write of ``STATS_CTRL`` with
``SNAPSHOT`` set copies every counter to its ``STAT`` register and restarts
it in one step. The copy holds every transfer and event up to the clock
before the write's access clock. A transfer or event in the access clock, or
later, counts in the new period, so nothing is lost or counted twice.

As for any register write, the snapshot takes effect at the end of the access
clock. A ``STAT`` read whose setup clock is the clock after the write's access
clock, or any later clock, returns the new copy. The ``STAT`` registers keep
their values until the next snapshot and read 0 after reset.

Assertions
----------

``crz_control_checker`` and ``crz_control_zones_checker`` are bound to the
block in simulation. They check the following:

* ``pready`` only in an access phase, ``pslverr`` only with ``pready``, at
  most two wait states, and ``pready`` low in every reset clock,
* a setup phase followed by an access phase, and a waiting transfer held
  stable by the requester,
* ``chan_rst`` high for at least 16 clocks once it rises,
* no take while a load is incomplete, no pending bank during a load, and the
  active bank held during a load,
* a take with a pending bank switches banks,
* a load writes only a bank that is neither active nor in use, and a bank in
  use never changes,
* no release of a bank without a sector on it, and no saturated use count.

Verification
------------

The testbenches take their expected values from the register description
(``sw/crz_regs.yaml``, through the generated ``crz_regs_tb_pkg``) and from
reference models written from this page. They run with
``python3 dv/bin/run_tests.py control_``.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Test
     - What it checks
     - Seeds
   * - ``control_regs``
     - Reset values, read/write masks, read-only registers, field limits, every
       unmapped word address below 0x1000, 200 random addresses above 0x2000,
       unaligned addresses, zone-table read-back
     - 1, 2
   * - ``control_apb``
     - Random transfers against a register model (back to back and with gaps),
       accesses in the first clock after reset, reset in mid-access with the
       transfer dropped and with it held, reset in the access clock of a table
       write, soft-reset pulse length and restart, command pulses
     - 1 to 3
   * - ``control_zones``
     - Defaults after reset, load timing, loads held while a bank is in use,
       restarts on table writes, repeated requests, take and release counting,
       soft-reset clearing, bank contents against the table
     - 1 to 3
   * - ``control_stats``
     - Every counter and the histogram across random snapshots under random
       traffic and backpressure, snapshots with traffic in the same clock,
       a read set up in the clock after each snapshot write (each ``STAT``
       register in turn), saturation of ``STAT_CORRECTED_BITS``, interrupt causes, clear against
       set in one clock, ``irq``
     - 1 to 3

Saturation is driven only on ``STAT_CORRECTED_BITS``. The other counters use
the same adder and are checked below saturation.

The SymbiYosys proof in ``dv/formal/control_banks`` shows, for every input
sequence that keeps the gate rule (no take while a load is incomplete or the
soft reset is high) and releases no sector that was not taken, that a load
writes only a bank that is neither active nor in use, and that a pending bank
is never marked valid during a load. It is an unbounded proof (abc pdr) on
``crz_control_zones`` with the real table RAM. Its cover task reaches a
completed load and a take of the pending bank in 36 clocks. The checker
carries the same two properties as concurrent assertions.
