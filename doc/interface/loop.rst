Tracking loops
--------------

``svr_loop`` closes the carrier and code loops of every channel. It takes the
dumps that the engines announce, serves them one at a time,
forms the discriminators, runs the loop filters and writes the new NCO words
back to the engine. Every served dump is also passed to the lock unit and
produces one dump record.

The carrier discriminators (Costas PLL and cross-product FLL) share one
pipelined CORDIC, and the DLL discriminator (dot product or EMLP) is
normalized by a pipelined restoring divider. A 2nd-order FLL assists a
3rd-order PLL, and a 2nd-order DLL is aided by the carrier. Each channel uses
one of four coefficient sets. Once the lock unit reports bit or
secondary-code sync, the loops run on coherent sums of several epochs, while
records continue for every epoch.

Service schedule
~~~~~~~~~~~~~~~~

Queue
^^^^^

A dump announced by the engine event in clock ``t`` and a reseed whose
handshake completes in clock ``t`` enter the queue at the end of clock ``t``.
Dumps wait in arrival order in a ring of 64 entries, and the dumps of one
clock are ordered by engine, lowest first. Reseeds wait in arrival order in a
FIFO of 8. ``reseed_ready_o`` is high while fewer than 8 reseeds wait at the
start of the clock, so a reseed taken or issued in a clock changes it from
the next clock. A channel has at most one dump waiting, because its holding
register is freed only by the read.

A dump waits for the reseeds of its own channel that were waiting when it
entered, a reseed of the same clock counting as later. Apart from these,
waiting dumps are served ahead of every reseed.

Issue
^^^^^

An entry is issued in clock ``c`` only when no entry was issued in clocks
``c - 7`` to ``c - 1`` and the entry entered the queue in clock ``c - 3`` or
earlier. Then:

* the oldest dump is issued when the reseeds it waits for have all been
  issued and no earlier dump of its channel is in flight. A dump is in
  flight from the clock after its issue to its write-back clock ``i + 51``
  inclusive;
* otherwise the oldest reseed is issued, provided that no dump waited at the
  start of clock ``c``, or that the oldest dump entered in clock ``c - 3`` or
  earlier and waits for a reseed.

A dump held back by an earlier dump of its channel holds back the reseeds as
well. Two dumps of one channel less than 52 clocks apart cannot occur with
the code lengths of this specification, so this wait is never seen in
operation. A dump is issued by reading its holding register in its issue
clock ``i``, and the data and ``dump_info_i`` arrive in clock ``i + 2``. A
reseed is issued in the same way without a read.

Stages
^^^^^^

Every entry follows the same fixed schedule from its issue clock ``i``.

==========  =============================================================
clock       step
==========  =============================================================
``i``       read request, control state sampled, record slot reserved
``i + 2``   dump data and dump information taken, live verdict
``i + 3``   entry to the lock unit (a dump with its data, verdict and the
            channel's lock set, a reseed with its own fields)
``i + 19``  lock result taken, set in use chosen
``i + 20``  set in use copied, coherent sum formed
``i + 21``  sum saturated, normalization shift
``i + 22``  normalized arms, prompt products of the FLL started
``i + 23``  PLL into the CORDIC
``i + 27``  FLL into the CORDIC, DLL into the divider
``i + 39``  PLL error
``i + 43``  FLL error
``i + 44``  DLL error
``i + 51``  every state write of the entry (write-back), update offered
            to the engine
``i + 58``  loop view written, record beat 0 formed, then one beat a clock
            up to beat 7, each written to the buffer a clock after it is
            formed
``i + 67``  record readable by the record stream
==========  =============================================================

The engine takes an update only in the slot clock of its channel, so the
update is taken in clock ``i + 51``, ``i + 52`` or ``i + 53`` and its
response, with the first sample run with the new words, arrives three clocks
later. The record waits for that response.

Latency
^^^^^^^

A dump is alone when it finds no other dump and no reseed of its own channel
waiting as it enters the queue, whatever entries are then in flight. A dump
alone announced in clock ``t`` is issued in ``t + 3`` into an idle queue, in
``t + 7`` at the latest when another entry was issued in ``t - 1``, and in
``t + 8`` at the latest when a reseed of another channel is issued in ``t``,
the last clock in which a reseed can still go ahead of it. Its update is
therefore taken by ``t + 61``.

When all 48 channels dump in one sample period, the last dump has 47 dumps
ahead of it. The first is issued by ``t + 8``, so the last is issued by
``t + 8 + 47 x 8 = t + 384`` and its update is taken by ``t + 437``. Only
the reseeds that were waiting when the dumps entered can go ahead of them,
and only when a dump waits for one of its own channel. With 8 reseeds
waiting and one issued in ``t``, the last dump has at most 55 entries ahead
of it and its update is taken by ``8 + 55 x 8 + 53 = 501`` clocks after
``t``. Both requirements (64 clocks for a dump alone, 512 clocks for any
dump) are concurrent assertions on every update.

Generations and reseeds
~~~~~~~~~~~~~~~~~~~~~~~

The unit keeps per channel ``gen_now``, the generation of the newest reseed
that has arrived, updated at the end of its handshake clock and shown in
``LOOP_STATUS``. The control state (generation, hardware mode, stop,
coefficient set, lock set) is replaced when a reseed is issued: the filters
are marked unseeded, the previous prompt and any open coherent block are
dropped and the dump count is cleared.

After reset every channel has generation 0 and ``gen_now`` 0, is in
software-loop mode, not stopped, on coefficient set 0 and lock set 0, with
unseeded filters, no previous prompt, no open block and a count of 0. A dump
of generation 0 on a channel that was never reseeded is therefore live.

Each dump is judged once. It is live when its generation equals the
generation of the control state it is issued with, and no reseed of its
channel waited in the queue at the start of its issue clock. The verdict
goes to ``svr_lock`` in the entry's ``live`` field, so both units treat the
dump alike. A dump of the new generation that overtook its reseed in the
queue fails the first test. A dump of the old generation fails the second
while the new reseed waits and the first once that reseed is issued.

A live dump counts, updates the previous prompt and the coherent block,
writes the filter state and the view, and, in a channel in hardware mode that
is not stopped, sends exactly one update. A reseed of the channel issued in
clocks ``i + 1`` to ``i + 51`` comes later in service order, so it cancels
every state write of the dump (count, control state, coherent sum, previous
prompt, filter state). The update, the view and the record of the dump are
not affected. A dump that is not live still gets its discriminators and its
record, flagged stale, and sends no update.

Where the filters run, the update carries ``Wc`` and ``Wd``. Inside an
extended block they do not run, and the update carries the words the dump
ran with (``carr_inc`` and ``code_inc`` of the dump). The update carries the
dump's generation, and the engine checks it once more against the NCO.
Channels in software-loop mode and stopped channels never send an update.

Arithmetic
~~~~~~~~~~

Every operation is exact integer arithmetic on the stated widths. ``>>>`` is
an arithmetic shift (floor), and values marked "mod" wrap.

Coherent sum
^^^^^^^^^^^^

The loops use E, P and L, in-phase and quadrature (accumulators 2 to 7 of the
dump), sign extended from 26 bits. Let ``ext = bit_sync or sec_sync`` and
``s = sec_chip`` from this dump's lock result.

* Without ``ext``, the value ``S`` of each arm is the accumulator itself, the
  dump runs the filters, and the epoch count ``n`` is 1.
* With ``ext``, ``S = sat32(B + v)``, where ``v`` is the accumulator, negated
  when ``s`` is 1, and ``B`` is the channel's stored sum when a block is open,
  else 0. ``sat32`` clamps to ``[-2^31, 2^31 - 1]``. ``n`` is the stored
  count plus one when a block is open, else 1, saturating at 255. The dump
  runs the filters when ``block_end`` is set.

A live dump stores ``S`` and ``n`` and leaves the block open exactly when
``ext`` is set and ``block_end`` is not. The coefficient set in use is the
channel's set when ``ext`` is clear, and ``SYNC_SET`` of that set when
``ext`` is set. The carrier discriminators are four-quadrant when the set in
use has ``FOUR_QUADRANT`` and ``sec_sync`` is set, else two-quadrant.

Normalization
^^^^^^^^^^^^^

All six values share one shift. Let ``m`` be the bitwise OR over the six
values of ``S`` for ``S >= 0`` and ``-S - 1`` for ``S < 0``, and ``w`` the
position of the highest set bit of ``m`` plus one (0 when ``m`` is 0). The
shift is ``h = max(0, w - 17)`` and the normalized value is ``N = S >>> h``,
an 18-bit signed number.

CORDIC
^^^^^^

``atan2q(x, y, four)`` maps two 18-bit signed values to a 16-bit signed angle
in units of ``2^-16`` cycle.

1. If ``x = y = 0`` the result is 0.
2. If ``x < 0``, both are negated. The angle accumulator ``z`` starts at
   ``2^19`` when ``x < 0`` and ``four`` is set, else at 0.
3. ``X = 8x`` and ``Y = 8y`` (24-bit signed).
4. For ``k = 0`` to 15: if ``Y >= 0`` then ``X += Y >>> k``,
   ``Y -= X_old >>> k`` and ``z += A_k``, else ``X -= Y >>> k``,
   ``Y += X_old >>> k`` and ``z -= A_k``, where ``X_old`` is ``X`` before
   this step. ``z`` is 20 bits, mod ``2^20``.
5. The result is ``((z + 8) mod 2^20) >> 4`` read as a signed 16-bit value.

``A_k = round(atan(2^-k) / (2 pi) x 2^20)`` is 131072, 77376, 40884, 20753,
10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5. The CORDIC gain
scales only ``X``, which is not used, so no gain correction is applied.

Carrier discriminators
^^^^^^^^^^^^^^^^^^^^^^

* PLL: ``e_p = atan2q(N_PI, N_PQ, four)``. In two-quadrant mode this is the
  Costas discriminator ``atan(Q/I)``.
* FLL: with the previous normalized prompt ``(I', Q')`` of the channel,
  ``dot = I' N_PI + Q' N_PQ`` and ``cross = I' N_PQ - Q' N_PI``. Both are
  normalized together by the rule above and ``e_f = atan2q(dot, cross,
  four)``. In two-quadrant mode this equals ``atan2(cross sgn(dot),
  |dot|)``, which ignores a sign change of the prompt between the two dumps.
  Without a previous prompt ``e_f = 0``.

The previous prompt is the ``(N_PI, N_PQ)`` of the last live dump without
``ext`` or with ``block_end``, so in an extended block the FLL compares whole
blocks. It is kept in software-loop mode and in stopped channels too, and it
is not dropped when the channel becomes synchronized, so the first coherent
value after sync is compared with the last single-epoch prompt.

DLL discriminator
^^^^^^^^^^^^^^^^^

* Dot product (``EMLP`` clear): ``num = (N_EI - N_LI) N_PI + (N_EQ - N_LQ)
  N_PQ`` and ``den = N_PI^2 + N_PQ^2``.
* EMLP: ``num = (N_EI^2 + N_EQ^2) - (N_LI^2 + N_LQ^2)`` and ``den =
  (N_EI^2 + N_EQ^2) + (N_LI^2 + N_LQ^2)``.

``e_d = sgn(num) min(floor(|num| 2^12 / den), 2^15 - 1)``, and ``e_d = 0``
when ``den = 0``. The quotient is truncated toward zero.

Loop filters
^^^^^^^^^^^^

The filters run for a dump without ``ext`` or with ``block_end`` of a
channel in hardware mode that is not stopped. Only a live dump writes their
state back. Each channel keeps three
60-bit integrators, ``R`` (carrier rate), ``F`` (carrier frequency) and ``C``
(code rate), in units of ``2^-28`` NCO word, and a 32-bit carrier base ``B``.
All integrator arithmetic is mod ``2^60``. Products of a 32-bit coefficient
and a 16-bit error are 48-bit and sign extended.

When the filters of the channel are unseeded, the dump's own words seed them
first: ``R = 0``, ``F = carr_inc x 2^28``, ``C = code_inc x 2^28`` and ``B =
carr_inc``, with ``carr_inc`` and ``code_inc`` the words in force at the
dump's epoch. Then, with the coefficients of the set in use::

  R' = R + PLL_K3 e_p + FLL_K2 e_f
  F' = F + R' + PLL_K2 e_p + FLL_K1 e_f
  Wc = bits [59:28] of (F' + PLL_K1 e_p)
  D  = (Wc - B) mod 2^32, signed
  A  = (AID_K D) mod 2^60
  C' = C + DLL_K2 e_d
  Wd = bits [59:28] of (C' + DLL_K1 e_d + A)

``Wc`` and ``Wd`` are the new carrier and code increments. A live dump writes
``R'``, ``F'``, ``C'`` and ``B`` back and sends the update ``(channel, gen,
Wc, Wd)``. ``AID_K`` converts a carrier word change into a code word change
in units of ``2^-28`` (for example ``2^28 / 1540`` on L1).

Each dump reads the coefficient sets once. In clock ``i + 19`` it reads
``SYNC_SET`` of the channel's set to choose the set in use, and in clock
``i + 20`` it copies all nine words of the set in use. Every mode and gain of
the dump comes from that copy, so a set written while channels use it
changes only the dumps whose copy follows the write.

Registers
~~~~~~~~~

Coefficient sets
^^^^^^^^^^^^^^^^

Set ``s`` (0 to 3) sits at ``0x04000 + 0x40 x s``. All registers are RW and
reset to zero. Other addresses from ``0x04000`` to ``0x047FF`` that are not
listed answer SLVERR. A register access is answered three clocks after it
is taken, and a write taken in clock ``c`` is seen by the unit from clock
``c + 1``. The unit takes no access in the clock after a dump's issue
(``i + 1``). A read of ``LOOP_STATUS`` or ``LOOP_COUNT`` taken in clock ``c``
shows ``gen_now`` at the start of clock ``c``, every write-back up to clock
``c - 1`` and every reseed issued up to clock ``c - 3``. A reseed issued in
clock ``c - 2`` shows as well, unless a write-back was made in clock
``c - 1``.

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

``0x04100`` is ``LOOP_DROPPED`` (RO), the number of dump records dropped for
lack of room in the unit's record buffer, saturating at 65,535. A write to it
answers OKAY and is ignored.

Channel loop view
^^^^^^^^^^^^^^^^^

Offsets ``0x80`` to ``0x9C`` of a channel block are read-only. A write to them
answers OKAY and is ignored. Offsets ``0xA0`` to ``0xBF`` answer SLVERR.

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
``0x98``    ``LOOP_CARR_DISC``    [15:0] ``e_p``, [31:16] ``e_f`` of the last
                                  live dump
``0x9C``    ``LOOP_CODE_DISC``    [15:0] ``e_d`` of the last live dump
==========  ====================  ==========================================

``0x88`` to ``0x94`` read zero until the channel's first written update, and
``0x98`` and ``0x9C`` until its first live dump. They are updated in clock
``i + 58`` of the dump, the words and sample only when the engine answered
the update with ``written`` set.

Dump record, loop words
~~~~~~~~~~~~~~~~~~~~~~~

Word 0 [20] is set when no update of this dump was written: a stale dump, a
channel in software-loop mode or stopped, or an update the engine answered
with ``written`` clear. Word 0 [28] is the stale-host-write flag and word 3
[23:16] and [31:24] are the primary and secondary epoch counts, all three
from ``dump_info_i``. Word 0 [29] is set when the dump was live and the
filters ran, in the sense of words 23 and 24. Word 1 [31:16] is the dump
count after this dump, from the control state sampled at the issue: live
dumps count, the first live dump after a reseed has count 1, and a stale dump
shows the count without itself. Words 19 to 31 are:

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
19     [31:0]     carrier increment in force at the epoch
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
filters in a channel in hardware mode that is not stopped, live or not. The
values are then the ones computed, whether or not they were written.

Records wait in a buffer of 32 records inside ``svr_loop`` and are streamed
to the record writer in issue order. A dump that finds no free slot at its
issue loses its record and nothing else. The loss is counted in
``LOOP_DROPPED`` and reported on ``rec_drop_o`` in clock ``i + 1``, and the
record writer adds it to the dump ring's ``LOST``.

Lock entries
~~~~~~~~~~~~

A dump entry carries ``reseed`` 0, the verdict in ``live``, the channel, the
dump's generation, the lock set of the control state sampled at the issue,
the sample and the accumulators, and ``stop`` 0. A reseed entry carries
``reseed`` 1, the reseed's channel, generation, lock set and ``stop``, and
``live``, ``sample`` and ``acc`` 0.
