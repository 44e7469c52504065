LDPC decoder
============

The decoder (``crz_ldpc_decoder``) corrects one sector at a time with layered normalized
min-sum decoding of the code described in the LDPC code page. It takes a job from the sector
manager, reads the sector's channel LLRs from the LLR buffer, iterates until the hard decisions
satisfy every parity check or the iteration cap is reached, and writes the hard decisions and,
when asked, the extrinsic LLRs back column by column. The 15 base rows are processed as 15
layers, and one circulant (256 edges) is processed every clock.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Channel clock and synchronous active-low reset
   * - ``cfg``
     - in
     - Only ``cfg.chan_rst`` is used. It resets the decoder like ``rst_n``.
   * - ``job``
     - ``crz_dec_job_if.dec``
     - Job request, one stop line per LLR slot (``stop_slots``) and the result (``done_valid``,
       ``done``)
   * - ``llr_rd``
     - ``crz_llr_rd_if.req``
     - Column reads of the channel LLR buffer. Data arrives ``LLR_RD_LATENCY`` (2) clocks
       after ``en``.
   * - ``hd``
     - ``crz_col_wr_if.src``, ``W = 1``
     - Hard decisions of block columns 0 to 136, to output slot ``req.out_slot``
   * - ``ext``
     - ``crz_col_wr_if.src``, ``W = LLR_W``
     - Extrinsic LLRs of all 152 block columns, to a-priori slot ``req.ap_slot``, only for jobs
       with ``req.write_ext`` set

Lane ``i`` of a column word at block column ``c`` always carries codeword bit ``256 c + i``.

Fixed-point arithmetic
----------------------

Every value is a two's-complement integer. ``sat(v, m)`` clips ``v`` to ``-m..+m``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Range
   * - Channel LLR ``L``
     - 6 bits
     - -31 to +31, positive means 0
   * - APP value ``A``
     - 8 bits
     - -127 to +127
   * - Variable-to-check message ``Q``
     - 8 bits
     - -127 to +127
   * - Magnitude used by the minimum search ``m``
     - 6 bits
     - 0 to 63
   * - Check-to-variable message ``R``
     - sign and 5-bit magnitude
     - -31 to +31
   * - Extrinsic LLR ``E``
     - 6 bits
     - -31 to +31

Codeword bits 0 to 221 are the shortened zeros. Whatever the LLR buffer holds for them, the
decoder uses ``L = +31`` for these bits and keeps their APP value at +127.

Decoding
--------

At the start of a job the APP value of every bit is its channel LLR, ``A[j] = L[j]`` (with
``A[j] = 127`` for ``j < 222``), and every check message is zero. Check messages are cleared in
this way for every job, whether ``req.second`` is set or not, so a second global iteration
starts from the replayed LLRs with cleared check messages.

The layers are processed in the order of ``LDPC_LAYER_ROW``, and within a layer the edges in the
order of the edge table, so edge ``k`` of a layer is its ``k``-th circulant (``k`` from 0). For
base row ``r``, check ``i`` and edge ``k`` with block column ``c`` and shift ``s``, the bit is
``b(k) = 256 c + ((i + s) mod 256)``. One layer update does the following for every check
``i`` of the row at once.

1. Old message. If the layer has already been processed in this job, the old message of edge
   ``k`` is ``R_old(k) = sgn * mag`` with ``mag = min2`` if ``k = idx`` and ``mag = min1``
   otherwise, and ``sgn = -1`` if ``sign xor qsign(k)`` is 1. These are the values stored by the
   previous update of the same layer. In the first pass over a layer ``R_old(k) = 0``.
2. Variable-to-check message. ``Q(k) = sat(A[b(k)] - R_old(k), 127)``, ``qsign(k) = 1`` if
   ``Q(k) < 0``, and ``m(k) = min(|Q(k)|, 63)``.
3. Minimum search, in edge order. At ``k = 0``: ``m1 = m(0)``, ``m2 = 63``, ``idx = 0``. For each
   later ``k``: if ``m(k) < m1`` then ``m2 = m1``, ``m1 = m(k)``, ``idx = k``; otherwise, if
   ``m(k) < m2`` then ``m2 = m(k)``. The sign is ``sign = qsign(0) xor ... xor qsign(d-1)``.
4. Normalization by 0.75. ``min1 = min(31, (3 m1) >> 2)`` and ``min2 = min(31, (3 m2) >> 2)``,
   where ``>>`` truncates. ``min1``, ``min2``, ``idx``, ``sign`` and every ``qsign(k)`` are
   stored for the next pass over this layer.
5. New message and APP. ``R_new(k) = sgn * mag`` as in step 1, with the values just stored.
   ``A[b(k)] = sat(Q(k) + R_new(k), 127)``, and then ``A[b] = 127`` again for ``b < 222``.

The hard decision of bit ``j`` is ``x[j] = 1`` when ``A[j] < 0`` and 0 otherwise.

Stopping
--------

After every layer update the decoder checks the stopping rules in this order.

1. Early stop. Once at least 15 layers have been processed in the job, the decoder stops when
   the hard decisions satisfy all 3,840 parity checks.
2. Cap. The decoder stops after ``15 * cap`` layers. A ``cap`` of 0 is treated as 1.

The syndrome is kept exactly. Each layer recomputes its own 256 checks from the decisions it has
just written, and each decision that a layer flips is passed to the checks of the other rows of
its block column. The early stop is therefore exact, and it can happen after any layer, not only
at the end of an iteration.

``done.iters`` is the number of iterations begun, ``ceil(layers / 15)``, where ``layers`` is the
number of layer updates that were completed. ``done.syndrome_ok`` is 1 when at least 15 layers
were completed and the final decisions satisfy every check. It is 0 otherwise, even for a word
that happens to be a codeword after fewer than 15 layers.

Output
------

The decoder writes the columns in order 0 to 151, one column per clock. For column ``c``, ``hd``
carries ``x[256 c + i]`` in lane ``i`` when ``c < 137``, and ``ext`` carries
``E[j] = sat(A[j] - L[j], 31)`` for every column when ``write_ext`` is set. For the shortened bits
``L = 31`` is used, so their extrinsic value is +31. ``hd.valid`` and ``ext.valid`` are asserted
together for columns 0 to 136, and ``ext.valid`` alone for columns 137 to 151.

``done.corrected_bits`` counts the bits of all 38,912 whose decision differs from the channel
decision, where the channel decision is 1 when ``L[j] < 0`` (an LLR of 0 counts as a channel
decision of 0). ``done.llr_slot`` returns ``req.llr_slot``. ``done_valid`` is asserted for one
clock, 4 clocks after the last column is written.

Jobs and stop
-------------

The decoder holds up to two jobs, each in its own APP buffer. While one job iterates, the other
can be loaded or written out, so that back-to-back jobs cost their iterations and little more.
A job is taken when ``req_valid`` and ``req_ready`` are both high. ``req_ready`` is high while the
decoder holds fewer than two jobs, where a job is held from the clock it is taken until its
``done_valid``. ``req_ready`` is low during reset and while ``cfg.chan_rst`` is high.

.. list-table:: Phases of a job
   :header-rows: 1

   * - Phase
     - Clocks
     - Work
   * - Load
     - 154
     - Read the 152 LLR columns and write the job's APP buffer
   * - Wait
     - 0 or more
     - Wait until the other job has finished its iterations
   * - Iterate
     - see Throughput
     - Layer updates until a stopping rule holds
   * - Drain
     - about 6
     - Let the last writes reach the APP buffer
   * - Hold
     - 0 or more
     - Wait while the other job is written out
   * - Write-out
     - 159
     - Read the APP buffer and the LLRs again, write ``hd`` and ``ext``, count corrected bits

Load and write-out both use the single LLR read port, so they never run at the same time. The
layer pipeline serves one job at a time. Jobs are loaded and iterated in the order they were
taken, and a write-out has priority over a load. When a job ends its iterations while the other
job is being loaded, that load is abandoned, the write-out runs, and the load then starts again
from column 0. This happens when the older job is stopped, or when the younger job is taken less
than a load time before the older one ends. It keeps the stop latency below and delays only the
younger job.

Jobs end in the order they were taken, with one exception. A job that is stopped before it
starts iterating is written out as soon as the LLR read port is free, so it can end before an
older job that is still iterating. ``done.llr_slot`` names the job that ends.

Each job is stopped by the line of its own LLR slot, ``stop_slots[llr_slot]``. The shared
``stop`` line is not used. A stop line is a level. The decoder acts on it while the job is in its
load, wait or iterate phase, and ignores it from the end of the job's iterations until the job's
``done_valid``. You must lower it no later than that ``done_valid``.

When a job's stop line is seen during the iterate phase, no new layer is started, the layer whose
results are being written back is completed, layers read but not yet written back are discarded,
and the write-out begins. When the other job is not being written out at that time, the first
``hd`` column follows within 64 clocks and ``done_valid`` within 224 clocks, including the case
in which the other job was being loaded. Otherwise the write-out waits for the other job's
``done_valid``, which adds up to 159 clocks. When the stop line is seen during the load phase,
the load is finished, no layer is run, and the write-out gives the channel decisions with
``iters = 0`` and ``syndrome_ok = 0``. When it is seen during the wait phase, the job goes to its
write-out at once with the same result. Because the point at which a stop lands depends on the
pipeline, a stopped job is not expected to match the reference model bit for bit, and the model
can be run for the number of layers that the decoder completed.

A reset (``rst_n`` low or ``cfg.chan_rst`` high) abandons both jobs. No ``done_valid`` is given for
them.

Architecture
------------

APP memory
~~~~~~~~~~

The APP values are held one block column per word (256 x 8 bits). Each of the two APP buffers
has four single-port banks, with block column ``c`` in bank ``c mod 4`` at address ``c / 4``, so
the memory has eight banks. A bank holds 38 words of 2,048 bits in 74 macros of 64 x 28 bits,
so the two buffers take 592 macros. The layer pipeline works on one buffer and the load or
write-out on the other, so those two never meet in a bank. Inside the buffer that iterates, a read and a write
can be made in the same clock when they fall in different banks. A write that meets a read in
its bank, or a write that waits behind another, is held in a one-word write buffer per bank and
written in the next clock in which its bank is free. A read is not issued to a bank whose buffer
is occupied, so a buffer never overflows. A word is never shared by two block columns. The
write buffers are empty before the pipeline moves to the other APP buffer.

Each block column has a pending bit that is set when a layer reads it and cleared when that
layer's new value reaches the RAM. A read of a pending column waits. Because two layers that
share a block column are at least three layers apart in the schedule, such a wait does not occur
in normal operation. The pending bits are cleared when a job starts its iterations.

The issue decision in stage 0 reads only registers. The block column and shift of the next edge
are taken from the edge table one clock before that edge issues, and its pending bit is predicted
in the same clock from the pending bits and the writes that reach the RAM. This look-ahead adds
no clock to any count on this page.

Each APP bank is built as nine slices of macros, eight slices of eight macros and one of ten, and
the check-state memory as eleven slices of 46-bit register-file macros, ten of eight and one of
ten. Every slice has its own registers for the addresses, the check-state enables and the APP
write-buffer flag. They are loaded one clock ahead from the next-state values of the signals they
stand for, so every access is made in the same clock as before and no single net drives the
address or enable pins of a whole memory. The port choice of each APP slice (layer read, layer
write, load or write-out read) is still made in the clock of the access, because the issue
decision is. The checkers assert that every copy equals the signal it stands for.

The issue decision, the edge look-ahead and the pending prediction sit in their own module
(``crz_ldpc_issue``). The APP memory (``crz_ldpc_app_mem``) takes its word width as the parameter
``WIDTH`` and the check-state memory (``crz_ldpc_state_ram``) as ``WIDTH``. The decoder passes
``8 Z`` and ``16 Z`` bits (2,048 and 4,096 at the product size). A narrower width keeps fewer
slices of the same form, and at least one.

Reduced lifting size
~~~~~~~~~~~~~~~~~~~~

The decoder and every sub-unit that holds a lane per check take the lifting size as the
parameter ``Z`` (default ``crz_pkg::LDPC_Z``, 256), and so do the ``llr_rd``, ``hd`` and ``ext``
interfaces. At a smaller ``Z`` the decoder decodes the reduced code of the LDPC code page, which
exists only to lay the decoder out whole and to run its unit tests fast. ``Z`` must be a power of
two from 8 to 256, and elaboration stops with an error otherwise.

Only the replication shrinks. The decoder keeps ``Z`` lanes, the rotators keep ``log2 Z`` levels
split over the same two stages, and the memories keep their word counts with ``Z``-wide words.
Every stage keeps its width per lane and its place in the pipeline, and the schedule, the edge
table, the clock counts of this page and the job interface are the same at every ``Z``. The
rotators take the low ``log2 Z`` bits of each table shift, which is the shift modulo ``Z``. The
known zeros of block column 0 are the ``floor(222 Z / 256)`` lanes of the reduced code. The
count of corrected bits keeps its four register stages, with fewer adders in each.

The memories of the decoder are macros at every ``Z``, also where a reduced word would fit in
the 4,096 bits that the RAM wrappers otherwise build from flops (``ALWAYS_MACRO``), so a reduced
layout keeps the product's macro paths. At ``Z = 8`` the wrappers build each APP bank
(38 x 64 bits) from three 64 x 25 macros, the check state (15 x 128 bits) from three 32 x 46
register files, the ``qsign`` memory (442 x 8 bits) from four 128 x 64 register files and the
message buffer (64 x 72 bits) from two 64 x 64 register files.

Pipeline
~~~~~~~~

Layer processing is split into a read side and a write-back side that run at the same time. The
read side reads one APP word per clock, rotates it into check order, subtracts the old message
and runs the minimum search. The messages ``Q`` are kept in a 64-entry buffer. When the last edge
of a layer has passed the minimum search, the write-back side reads the messages back, adds the
new check messages, rotates the result back to column order and writes the APP memory, while the
read side is already working on the next layers. The compressed check state (``min1``, ``min2``,
``idx``, ``sign``, 16 bits per check) is kept in a 15-word memory and the ``qsign`` bits in a
442-word memory, both one-read one-write.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Stage
     - Read side
     - Write-back side
   * - 0
     - Issue the APP read and the ``qsign`` read
     - Read the message buffer
   * - 1
     - Rotate by the low four shift bits
     - Add the new message and saturate
   * - 2
     - Rotate by the high four shift bits
     - Rotate back by the low four bits and route flips to the other rows
   * - 3
     - Subtract the old message
     - Rotate back by the high four bits and update the syndrome
   * - 4
     - Minimum search
     - Write the APP word, check the stopping rules

An edge is written to the APP memory 8 clocks plus the layer length after it is read. The
write-back of a layer waits until the write-back of the layer before it is complete, and the read
side does not start a layer until the write-back of the layer three before it has taken its check
state.

Throughput
----------

With one circulant per clock and no stalls, one iteration takes 442 clocks. The schedule keeps
layers that share a block column three layers apart, and in the measured runs an iteration took
exactly 442 clocks, so no read waited on a pending bit or a full write buffer.

A job that finds the decoder empty takes its load, its iterations, the pipeline fill and drain
and its write-out, so ``done_valid`` comes ``355 + 442 n`` clocks after the job is taken, for a
job that runs ``n`` full iterations. When the next job is taken while the current one iterates,
its load is hidden, and the write-out of the current job runs during the iterations of the next.
The layer pipeline then moves from one job to the next within the drain and fill time, and the
``done_valid`` of such a job comes ``442 n + 41`` clocks after the one before it. The testbench
allows 48 clocks over the iterations.

.. list-table:: Decoder figures for the deadline arithmetic
   :header-rows: 1

   * - Figure
     - Clocks
   * - One iteration
     - 442
   * - Job in an empty decoder, from acceptance to ``done_valid``
     - 355 + 442 n
   * - Job taken while the one before it iterates, from that job's ``done_valid`` to its own
     - 442 n + 41
   * - Stop line to ``done_valid``, no other write-out running
     - 224 at most
   * - Stop line to ``done_valid``, the other job being written out
     - 383 at most

The decoder testbench (``ldpc_decoder``) prints the figures below. The iteration,
job and sector-time figures are given in :doc:`../results`.

.. list-table:: Further figures of the decoder testbench
   :header-rows: 1

   * - Figure
     - Value
   * - Last layer written to ``done_valid``
     - 161 clocks
   * - Stop line to ``done_valid`` with the other job in write-out
     - 228 clocks
   * - First ``hd`` column after ``stop`` in the iterate phase
     - 25 and 34 clocks in the two single-job stops, 64 allowed

Worst-case schedule
-------------------

The table follows one sector when every sector fails its first pass and both passes have a cap
of 4, with times counted from the gate grant as in the sector manager page. It takes the live
frame and replay times from that page and the decoder figures above. A job is assumed to be taken
2 clocks after it becomes ready, and the replay to start at the first pass's ``done_valid``.

.. list-table::
   :header-rows: 1

   * - Step
     - 8 lanes
     - 4 lanes
   * - Live frame and LLRs complete
     - 5,093
     - 9,935
   * - First pass ``done_valid`` (4 iterations)
     - 7,218
     - 12,060
   * - Replay complete
     - 12,311
     - 21,995
   * - Second pass, fourth iteration complete
     - 14,275
     - 23,959
   * - Second pass ``done_valid``
     - 14,436
     - 24,120
   * - Deadline ``D``
     - 14,600
     - 29,200

The last layer of a job is written 161 clocks before its ``done_valid`` (drain, hand-over and
write-out, measured in the decoder testbench). The second pass gets its 4 iterations at 8 lanes
only if the stop time ``S`` is no earlier than the end of its fourth iteration, so
``STOP_MARGIN`` must be at most 325 clocks at 8 lanes. With ``STOP_MARGIN`` at 600, ``S`` falls
at 14,000 and the second pass gets 3 iterations. In this schedule the first pass of the next
sector ends at 12,114 and the one after it is taken at 14,887, so the second pass is the only job
held and 224 clocks from the stop line to ``done_valid`` are enough. A stop that lands while the
other job is being written out needs up to 383 clocks. At 4 lanes the second pass ends about
5,080 clocks before ``D``.

Verification
------------

The decoder testbench encodes random codewords by the rule of the LDPC code page, sends them
through a BPSK channel with Gaussian noise, and quantizes ``8 y / sigma^2`` to 6-bit LLRs, where
``sigma`` follows from Eb/N0 at the code rate. This scale uses the 6-bit range well. A smaller
scale loses decoding margin to the truncating normalization. Every job is compared with a
reference decoder written in C from this page (decisions, extrinsic values, iterations,
``syndrome_ok`` and ``corrected_bits``), and the reference's early stop is checked against a full
syndrome computation. A job that reports ``syndrome_ok`` must also return the codeword that was
sent.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``ldpc_decoder``
     - Noiseless word, AWGN at 5.0, 4.5 and 4.2 dB, a 128-bit erasure burst, a failing word at
       3.0 dB with a cap of 4, random LLRs, three jobs handed over back to back, caps of 9 and
       10 on words that never converge (clocks per iteration), ``stop`` during the iterate and
       the load phase, a channel reset with two jobs held followed by a normal job, and a reset
       in the middle of a job followed by a job handed over in the first clock after it.
       Overlapped jobs: five jobs with a cap of 4 and four with caps of 3, 5, 2 and 4 handed
       over as fast as they are taken (clocks per job), converging and failing words mixed, the
       older job stopped while the younger one loads (load abandoned and redone), a stop that
       arrives during the job's own write-out (ignored), the older job stopped while the younger
       one waits and the younger one stopped during the older one's write-out, the younger job
       stopped while it waits (it ends first), and both jobs stopped with the younger one still
       loading. Every job is also compared with the project's bit-exact C model.
   * - ``ldpc_decoder_z8``
     - The same scenarios on the decoder built with ``Z = 8``, against the reference decoder and
       the C model run on the reduced code, with the erasure burst placed in its shorter
       information part. The reduced code has codewords a few bits apart, so a job that reports
       ``syndrome_ok`` may return another codeword than the one sent. The testbench reports that
       case and still requires the result of both references.
   * - ``ldpc_app_mem``
     - The APP memory alone under random reads, late write-backs and reads right behind a
       write in one buffer, with loads and write-out reads in the other and the buffers swapped
       every 2,500 clocks, checked against a copy of both buffers and the pending bits

The bound checkers assert the job handshake, ``req_ready`` while fewer than two jobs are held,
one ``done_valid`` per job and only for a job held, the iteration cap, the stop latency to the
first column and to ``done_valid`` when no other write-out runs, the message buffer count, and on the APP
memory that every read and write-out read returns the last value written to its word, that no
read meets a write of its word, that no read is made of a pending word, that no write buffer
overflows and that no load or write-out read touches the buffer that the layer pipeline uses.
