svr_loop: tracking loops
========================

svr_loop closes the carrier and code loops of every channel. It takes the
dumps that the correlator engines announce, serves them one at a time in
arrival order, forms the discriminators, runs the loop filters and writes
the new NCO words back to svr_corr. Each served dump is also passed to
svr_lock and produces one dump record for the host.

* A queue keeps dumps and reseeds in arrival order.
* One entry is issued at most every 8 clocks (the service interval) into a
  pipeline of fixed latency.
* The carrier discriminators (Costas PLL and cross-product FLL) share one
  pipelined CORDIC. The DLL discriminator (dot product or EMLP) is
  normalized by a pipelined restoring divider.
* A 2nd-order FLL assists a 3rd-order PLL, and a 2nd-order DLL is aided by
  the carrier. Each channel uses one of four coefficient sets.
* Once svr_lock reports bit or secondary-code sync, the loops run on
  coherent sums of several epochs. Records continue for every epoch.

Everything below is given in clocks of ``clk`` and in the widths of the
arithmetic, so that a model can reproduce every update and record bit for
bit.

Ports
-----

=========================  ===  =====================  =====================================================
port                       dir  type                   use
=========================  ===  =====================  =====================================================
``event_i``                in   ``svr_eng_event_t``    per engine, ``dump`` announces a held dump
``dump_rd_valid_o``        out  1                      reads and frees a holding register
``dump_rd_channel_o``      out  6                      channel of the read
``dump_rd_data_i``         in   ``svr_dump_t``         valid 2 clocks after the read
``reseed_*``               --   ``svr_reseed_t``       valid/ready from svr_ctx
``upd_valid_o``            out  1                      NCO update, held until ``upd_ready_i``
``upd_o``                  out  ``svr_upd_req_t``      channel, generation and both words
``upd_rsp_*_i``            in   ``svr_upd_rsp_t``      written flag and first sample, 3 clocks after the update
``lock_valid_o``, ``lock_o``  out ``svr_lock_in_t``    one per issued entry, no backpressure
``lock_valid_i``, ``lock_i``  in  ``svr_lock_out_t``   16 clocks (``LockLatency``) after ``lock_o``
``sec_req_o``              out  ``svr_sec_req_t``      driven to zero, see the limitations
``rec_*``                  --   ``svr_rec_beat_t``     dump records to the record writer, 8 beats each
``reg_*``                  --   ``svr_reg_req_t``      register port, full 20-bit address
``time_i``                 in   ``svr_time_t``         not used
=========================  ===  =====================  =====================================================

Service schedule
----------------

Queue
~~~~~

A dump announced by ``event_i[e].dump`` in clock ``t`` and a reseed whose
handshake completes in clock ``t`` enter the queue at the end of clock
``t`` and can be issued from clock ``t + 1``. Entries keep arrival order.
Dumps of one clock are ordered by engine, lowest first, and a reseed of the
same clock comes after them. The queue holds 64 entries. ``reseed_ready_o``
is high while fewer than 8 reseeds wait in the queue. A channel has at most
one dump waiting, because its holding register is freed only by the read.

Issue
~~~~~

The head of the queue is issued in clock ``c`` when both hold:

* no entry was issued in clocks ``c - 7`` to ``c - 1``;
* the head is a reseed, or no earlier dump of its channel is in flight. A
  dump is in flight from the clock after its issue to its write-back clock
  ``i + 48`` inclusive.

A blocked head holds back the whole queue. Two dumps of one channel less
than 49 clocks apart cannot occur with the code lengths of the
specification, so this wait is never seen in operation.

A dump is issued by asserting ``dump_rd_valid_o`` in its issue clock ``i``.
The read data arrives in clock ``i + 2``. A reseed is issued in the same way
without a read.

Stages
~~~~~~

Every entry follows the same fixed schedule relative to its issue clock
``i``.

=========  =============================================================
clock      what happens
=========  =============================================================
``i``      read request, control state sampled, record slot reserved
``i + 2``  dump data taken from ``dump_rd_data_i``
``i + 3``  ``lock_valid_o`` and ``lock_o`` (a dump with its data and the
           channel's lock set, a reseed with its own fields)
``i + 19`` lock result taken from ``lock_i``, coherent sum formed
``i + 22`` normalized arms, PLL into the CORDIC, FLL products
``i + 27`` FLL into the CORDIC, DLL into the divider
``i + 32`` PLL error
``i + 37`` FLL error
``i + 44`` DLL error
``i + 48`` generation check and every state write of the entry
``i + 49`` first clock of ``upd_valid_o``
``i + 55`` record beat 0 written, then one beat a clock up to beat 7
``i + 63`` record readable by the record stream
=========  =============================================================

svr_corr takes an update only in the slot clock of its channel, so the
update is accepted in clock ``i + 49``, ``i + 50`` or ``i + 51`` and its
response arrives three clocks later, at the latest in ``i + 54``. The
record waits for that response.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A dump announced in clock ``t`` into an empty queue is issued in
``t + 1``, or up to 7 clocks later when another entry was issued just
before, so its update is accepted by ``t + 52``, or ``t + 59`` at worst.
The testbench measures 51 clocks. The requirement is 64 clocks.

When all 48 channels dump in one sample period, the last dump is issued
``47 x 8`` clocks after the first and its update is accepted by ``t + 428``.
The testbench measures 426 clocks against the requirement of 512. With the
8 reseeds that the queue may also hold, the bound is ``8 + 55 x 8 + 51 =
499`` clocks, so the requirement holds whatever the mix.

Both bounds are concurrent assertions on every update.

Generations and reseeds
-----------------------

The unit keeps two generations per channel. ``gen_now`` is the generation
of the newest reseed that has arrived and is updated at the end of the
handshake clock. The control state (hardware mode, stop, coefficient set,
lock set and the flags below) is replaced when a reseed is issued:
hardware mode and the sets are taken from the reseed, the filters are
marked unseeded, the previous prompt and any open coherent block are
dropped and the dump count is cleared.

A dump is live when, in its write-back clock ``i + 48``, its own
generation (``svr_dump_t.gen``) equals ``gen_now`` of its channel and no
reseed of the channel was issued after the dump. Only a live dump writes
any state, sends an update or counts. A dump that is not live still gets
its discriminators and its record, flagged stale.

So an old dump that is still queued or in the pipeline never overwrites
state that a start or commit has just reseeded. An older dump in flight
fails the check because the reseed's generation arrived before the reseed
was issued. A dump of the new generation that overtook its reseed in the
queue fails because the reseed was issued after it. The update carries the
dump's generation, and svr_corr checks it once more against the NCO.

Dumps of a channel that is stopped (``stop`` in its last reseed) or in
software-loop mode run no filters and send no update.

Arithmetic
----------

Every operation below is exact integer arithmetic on the stated widths.
``>>>`` is an arithmetic shift (floor), and values marked "mod" wrap.

Coherent sum
~~~~~~~~~~~~

The loops use six values of the dump: E, P and L, in-phase and
quadrature (accumulators 2 to 7 of ``svr_dump_t.acc``), sign extended from
26 bits. Let ``ext = bit_sync or sec_sync`` and ``s = sec_chip`` from this
dump's lock result.

* Without ``ext``, the value ``S`` of each arm is the accumulator itself,
  the dump runs the filters, and the epoch count ``n`` is 1.
* With ``ext``, ``S = sat32(B + v)``, where ``v`` is the accumulator,
  negated when ``s`` is 1, and ``B`` is the channel's stored sum when a
  block is open, else 0. ``sat32`` clamps to ``[-2^31, 2^31 - 1]``. ``n``
  is the stored count plus one when a block is open, else 1, saturating at
  255. The dump runs the filters when ``block_end`` is set.

A live dump stores ``S`` and ``n`` and leaves the block open exactly when
``ext`` is set and ``block_end`` is not. The coefficient set in use is
the channel's set when ``ext`` is clear, and ``SYNC_SET`` of that set when
``ext`` is set. The carrier discriminators are four-quadrant when the set
in use has ``FOUR_QUADRANT`` and ``sec_sync`` is set, else two-quadrant.

Normalization
~~~~~~~~~~~~~

All six values share one shift. Let ``m`` be the bitwise OR over the six
values of ``S`` for ``S >= 0`` and ``-S - 1`` for ``S < 0``, and ``w`` the
position of the highest set bit of ``m`` plus one (0 when ``m`` is 0). The
shift is ``h = max(0, w - 17)`` and the normalized value is ``N = S >>> h``,
an 18-bit signed number. ``h`` goes into the record.

CORDIC
~~~~~~

``atan2q(x, y, four)`` maps two 18-bit signed values to a 16-bit signed
angle in units of ``2^-16`` cycle.

1. If ``x = y = 0`` the result is 0.
2. If ``x < 0``, both are negated. The angle accumulator ``z`` starts at
   ``2^19`` when ``x < 0`` and ``four`` is set, else at 0.
3. ``X = 8x`` and ``Y = 8y`` (24-bit signed).
4. For ``k = 0`` to 15: if ``Y >= 0`` then ``X += Y >>> k``, ``Y -= X_old
   >>> k`` and ``z += A_k``, else ``X -= Y >>> k``, ``Y += X_old >>> k``
   and ``z -= A_k``, where ``X_old`` is ``X`` before this step. ``z`` is
   20 bits, mod ``2^20``.
5. The result is ``((z + 8) mod 2^20) >> 4`` read as a signed 16-bit value.

``A_k = round(atan(2^-k) / (2 pi) x 2^20)`` is 131072, 77376, 40884, 20753,
10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5. The CORDIC gain
scales only ``X``, which is not used, so no gain correction is applied. Two
iterations are done per clock, and the CORDIC takes 10 clocks.

Carrier discriminators
~~~~~~~~~~~~~~~~~~~~~~

* PLL: ``e_p = atan2q(N_PI, N_PQ, four)``. In two-quadrant mode this is the
  Costas discriminator ``atan(Q/I)``.
* FLL: with the previous normalized prompt ``(I', Q')`` of the channel,
  ``dot = I' N_PI + Q' N_PQ`` and ``cross = I' N_PQ - Q' N_PI``. Both are
  normalized together by the rule above (shift ``max(0, w - 17)``) and
  ``e_f = atan2q(dot, cross, four)``. In two-quadrant mode this equals
  ``atan2(cross sgn(dot), |dot|)``, which ignores a sign change of the
  prompt between the two dumps. Without a previous prompt ``e_f = 0``.

The previous prompt is the ``(N_PI, N_PQ)`` of the last live dump that ran
the filters (or of every live dump outside an extended block), so in an
extended block the FLL compares whole blocks.

DLL discriminator
~~~~~~~~~~~~~~~~~

* Dot product (``EMLP`` clear): ``num = (N_EI - N_LI) N_PI + (N_EQ - N_LQ)
  N_PQ`` and ``den = N_PI^2 + N_PQ^2``.
* EMLP: ``num = (N_EI^2 + N_EQ^2) - (N_LI^2 + N_LQ^2)`` and ``den =
  (N_EI^2 + N_EQ^2) + (N_LI^2 + N_LQ^2)``.

``e_d = sgn(num) min(floor(|num| 2^12 / den), 2^15 - 1)`` and ``e_d = 0``
when ``den = 0``. The quotient is truncated toward zero. The divider is a
restoring one that produces one quotient bit per clock and takes 17 clocks.

Loop filters
~~~~~~~~~~~~

The filters run for a live dump that runs the filters (see the coherent
sum) of a channel in hardware mode that is not stopped. Each channel keeps
three 60-bit integrators, ``R`` (carrier rate), ``F`` (carrier frequency)
and ``C`` (code rate), in units of ``2^-28`` NCO word, and a 32-bit carrier
base ``B``. All integrator arithmetic is mod ``2^60``. Products of a 32-bit
coefficient and a 16-bit error are 48-bit and sign extended.

When the filters of the channel are unseeded (after a reseed), the dump's
own words seed them first: ``R = 0``, ``F = carr_inc x 2^28``, ``C =
code_inc x 2^28`` and ``B = carr_inc``, with ``carr_inc`` and ``code_inc``
from ``svr_dump_t``. Then, with the coefficients of the set in use::

  R' = R + PLL_K3 e_p + FLL_K2 e_f
  F' = F + R' + PLL_K2 e_p + FLL_K1 e_f
  Wc = bits [59:28] of (F' + PLL_K1 e_p)
  D  = (Wc - B) mod 2^32, signed
  A  = (AID_K D) mod 2^60
  C' = C + DLL_K2 e_d
  Wd = bits [59:28] of (C' + DLL_K1 e_d + A)

``Wc`` and ``Wd`` are the new carrier and code increments. A live dump
writes ``R'``, ``F'``, ``C'`` and ``B`` back and sends the update
``(channel, gen, Wc, Wd)``. ``AID_K`` converts a carrier word change into a
code word change in units of ``2^-28`` (for example ``2^28 / 1540`` on L1).
The coefficients are read in the clock that uses them (PLL at ``i + 32`` to
``i + 34``, FLL at ``i + 37`` and ``i + 38``, DLL and aiding at ``i + 44``
and ``i + 45``), so a set should not be written while a channel uses it.

Registers
---------

Coefficient sets
~~~~~~~~~~~~~~~~

Set ``s`` (0 to 3) sits at ``0x04000 + 0x40 x s``. All registers are RW and
reset to zero. Other addresses from ``0x04000`` to ``0x047FF`` that are not
listed answer SLVERR, except that ``0x04800`` and up belong to svr_lock.

==========  ==============  =================================================
offset      name            fields
==========  ==============  =================================================
``0x00``    ``LOOP_CTRL``   [0] EMLP (else dot product), [1] four-quadrant
                            carrier discriminators after secondary sync,
                            [5:4] ``SYNC_SET``, the set used once synchronized
``0x04``    ``PLL_K1``      signed, PLL proportional gain
``0x08``    ``PLL_K2``      signed, PLL gain into ``F``
``0x0C``    ``PLL_K3``      signed, PLL gain into ``R``
``0x10``    ``FLL_K1``      signed, FLL gain into ``F``
``0x14``    ``FLL_K2``      signed, FLL gain into ``R``
``0x18``    ``DLL_K1``      signed, DLL proportional gain
``0x1C``    ``DLL_K2``      signed, DLL gain into ``C``
``0x20``    ``AID_K``       signed, carrier aiding ratio
==========  ==============  =================================================

``0x04100`` is ``LOOP_DROPPED`` (RO), the number of dump records dropped
for lack of room in the record buffer, saturating at 65,535.

Channel loop view
~~~~~~~~~~~~~~~~~

Offsets ``0x80`` to ``0x9C`` of a channel block are read-only. A write to
them is answered OKAY and ignored. Offsets ``0xA0`` to ``0xBF`` answer
SLVERR.

==========  ====================  ==========================================
offset      name                  fields
==========  ====================  ==========================================
``0x80``    ``LOOP_STATUS``       [7:0] ``gen_now``, [8] hardware, [9]
                                  stopped, [11:10] coefficient set, [12]
                                  filters unseeded, [13] previous prompt
                                  held, [14] coherent block open, [23:16]
                                  epochs in the open block, [25:24] lock set
``0x84``    ``LOOP_COUNT``        [15:0] dump count since the last reseed
``0x88``    ``LOOP_CARR``         carrier word of the last written update
``0x8C``    ``LOOP_CODE``         code word of the last written update
``0x90``    ``LOOP_SAMPLE_LO``    first sample of that update, [31:0]
``0x94``    ``LOOP_SAMPLE_HI``    [15:0] first sample of that update, [47:32]
``0x98``    ``LOOP_CARR_DISC``    [15:0] ``e_p``, [31:16] ``e_f`` of the last live dump
``0x9C``    ``LOOP_CODE_DISC``    [15:0] ``e_d`` of the last live dump
==========  ====================  ==========================================

``0x88`` to ``0x94`` read zero until the channel's first written update,
and ``0x98`` and ``0x9C`` until its first live dump. They are updated in
clock ``i + 55``. A register access is answered two clocks after it is
taken.

Dump record
-----------

The record writer fills word 1 [15:0]. This unit fills the rest.

Common fields
~~~~~~~~~~~~~

* Word 0 [20] is set when the dump led to no written NCO update. That is
  the case for a stale dump, a dump in software-loop mode, a stopped
  channel, an epoch inside an extended block, and an update that svr_corr
  answered with ``written = 0``.
* Word 0 [24] to [27] are the lock result of this dump.
* Word 0 [28] is always 0 (see the limitations).
* Word 0 [29] is set when the dump was live and ran the filters.
* Word 1 [31:16] is the dump count after this dump: live dumps count, the
  first live dump after a reseed has count 1, and a stale dump shows the
  count without itself.
* Word 3 [31:16] is always 0 (see the limitations).

Loop fields
~~~~~~~~~~~

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
19     [31:0]     carrier increment in force at the epoch (``svr_dump_t``)
20     [31:0]     code increment in force at the epoch
21     [15:0]     ``e_p``
21     [31:16]    ``e_f`` (0 without a previous prompt)
22     [15:0]     ``e_d``
22     [20:16]    normalization shift ``h``
22     [21]       four-quadrant carrier discriminators
22     [22]       previous prompt held (``e_f`` valid)
22     [23]       ``ext``, coherent extension in use
22     [24]       ``block_end`` of the lock result
22     [25]       ``sec_chip`` of the lock result
22     [26]       ``jumped`` of the lock result
22     [27]       stale: the dump was not live
22     [29:28]    coefficient set in use
22     [30]       channel stopped
23     [31:0]     ``Wc`` when the filters ran, else 0
24     [31:0]     ``Wd`` when the filters ran, else 0
25     [31:0]     first sample run with the new words, [31:0], when the update
                  was written, else 0
26     [15:0]     the same sample, [47:32]
26     [31:16]    C/N0 of the lock result, dB-Hz in 8.8
27     [7:0]      ``epoch_index`` of the lock result
27     [15:8]     ``n``, epochs in the coherent values
28     [31:0]     ``S`` of P in-phase
29     [31:0]     ``S`` of P quadrature
30     [31:0]     ``F'`` bits [59:28] when the filters ran, else 0
31     [31:0]     ``C'`` bits [59:28] when the filters ran, else 0
=====  =========  ===========================================================

"The filters ran" in words 23, 24, 30 and 31 means a dump that runs the
filters in a channel in hardware mode that is not stopped, live or not.
The values are then the ones computed, whether or not they were written.

Record buffer
~~~~~~~~~~~~~

Records wait in a buffer of 32 records (a two-port RAM of 256 beats of 128
bits). A slot is reserved at the issue of a dump, the eight beats are
written in clocks ``i + 55`` to ``i + 62`` and the record is streamed
in issue order. The stream never holds up the pipeline. A dump that finds
no free slot loses its record, which is counted in ``LOOP_DROPPED`` and
fires an assertion. In the testbench, with 48 dumps in one sample and the
host holding ready low for 0 to 4 clocks after every record, at most 17 of
the 32 slots are in use.

Limitations
-----------

* ``svr_reseed_t`` carries no code slot, so the unit cannot address the
  secondary-code RAM. It takes the secondary chip of each epoch from
  ``svr_lock_out_t.sec_chip`` instead and drives ``sec_req_o`` to zero.
* No port carries svr_ctx's stale host write flag or its epoch counters,
  so word 0 [28] and word 3 [31:16] of the dump record are 0.
* ``svr_lock_in_t`` has no stale flag. svr_lock sees the same entries in
  the same order and must judge a dump's generation itself.
* The coefficient sets are sampled in the clocks listed above, and a write
  during a channel's filter run can mix old and new values in one run.

Verification
------------

The unit testbench (``dv/unit/loop``) runs the RTL with a behavioral
correlator stub (holding registers, 2-clock reads, updates taken only in
the channel's slot clock and answered three clocks later) and a lock stub
that answers every entry 16 clocks later with canned results. A reference
model written from this note follows the queue and the issue rule clock by
clock and predicts every read, lock entry, update (clock and words) and
record word. The cases are a lone dump, 48 dumps in one sample, a reseed
behind a queued dump of the same channel, a stale generation in both
forms, software-loop mode, a dump that follows its reseed at once, a dump
of the new generation queued ahead of its own reseed, and a random run with extended blocks, both DLL discriminators and every
coefficient set. The host takes records with 0 to 4 clocks of stall after
each record.

``make -C dv/unit/loop`` lints the three builds with Verilator and slang,
elaborates them with Yosys and runs seeds 1 to 5 on the default build.

============================  ==========  ==========================
figure                        measured    requirement
============================  ==========  ==========================
lone dump to update taken     51 clocks   64 clocks
48 dumps, last update taken   426 clocks  512 clocks
service interval              8 clocks    at most 8 clocks
issue to update presented     49 clocks   --
============================  ==========  ==========================
