Identity, interrupts and rings
------------------------------

The host page (``0x00000`` to ``0x00FFF``) is served by ``svr_host`` itself
and answers in the clock after the decode. It holds the identity, the
interrupt and error registers and one block per ring.

Identity, interrupts and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  ================  ====  =====  ==============================================
offset      name              acc   reset  fields
==========  ================  ====  =====  ==============================================
``0x000``   ``ID``            RO    --     ``0x5356_524E``
``0x004``   ``VERSION``       RO    --     ``0x0001_0000``
``0x008``   ``BUILD``         RO    --     [4:0] engines, [9:8] bands, [19:16] log2 of
                                           the largest FFT size
``0x010``   ``IRQ_STATUS``    W1C   0      one sticky bit per source
``0x014``   ``IRQ_ENABLE``    RW    0      one bit per source
``0x018``   ``IRQ_RAW``       RO    0      the current level of each source
``0x020``   ``ERROR``         W1C   0      [0] ring AXI error, [1] holding register
                                           overrun, [2] stale host write, [3] refused
                                           search, [4] accumulator saturation
==========  ================  ====  =====  ==============================================

===  =======================  ==============================================
bit  source                   fires when
===  =======================  ==============================================
0-2  ring threshold 0 to 2    a record is published and the ring holds at
                              least ``THRESHOLD`` unread records
3-5  ring timeout 0 to 2      the ring holds unread records and none was
                              published for ``TIMEOUT`` x 1,024 clocks
6    ring error               a ring received an error response
7    record lost              a ring dropped a record or counted one lost
8    search done              a search record was produced
9    slip                     a band slipped
10   channel error            holding register overrun, stale host write
                              or accumulator saturation
11   TIC                      a TIC sample passed
===  =======================  ==============================================

Unit events are registered once on entry. A bit of ``IRQ_STATUS`` or
``ERROR`` is set in the clock its registered event fires and stays set until
a write of one clears it. A source that fires in the clock of the clearing
write keeps its bit. ``irq_o`` is registered from ``IRQ_STATUS &
IRQ_ENABLE``, so it follows a status change by one clock.

``IRQ_RAW`` shows, for a threshold source, that the unread count is not zero
and has reached ``THRESHOLD``, for a timeout source that the timeout has fired
and the ring still holds unread records, and for the ring error source that
some ring has ``STATUS[0]`` set. The other sources show their one-clock
pulse.

The threshold check runs two clocks after a publish, on the unread count that
already includes the record. ``THRESHOLD`` 0 behaves as 1. The timeout counts
clocks from the last publish while the ring holds unread records, fires once
when the count reaches ``TIMEOUT`` x 1,024, and starts again after the next
publish, after the ring empties or after ``TIMEOUT`` is written with 0.

Rings
~~~~~

Ring ``r`` (0 dump, 1 measurement, 2 search) has its registers at
``0x100 + 0x40 x r``.

==========  ==============  ====  =====  ===========================================
offset      name            acc   reset  fields
==========  ==============  ====  =====  ===========================================
``0x00``    ``BASE``        RW    0      byte address, aligned to the ring size
``0x04``    ``SIZE``        RW    12     [4:0] log2 of the ring size in bytes, 12 to 24
``0x08``    ``REC_SIZE``    RO    --     record size in bytes (128, 64, 64)
``0x0C``    ``CTRL``        RW    0      [0] enable
``0x10``    ``WR_INDEX``    RO    0      records published, free running
``0x14``    ``RD_INDEX``    RW    0      records read by software, free running
``0x18``    ``THRESHOLD``   RW    0      [15:0] unread records that raise the interrupt
``0x1C``    ``TIMEOUT``     RW    0      [15:0] in units of 1,024 clocks, 0 disables
``0x20``    ``LOST``        RO    0      records lost, cumulative, saturating
``0x24``    ``STATUS``      RO    0x2    [0] error stop, [1] idle, [2] full
==========  ==============  ====  =====  ===========================================

The ring holds ``2^SIZE / REC_SIZE`` records, and record ``k`` is written at
``BASE + (k mod entries) x REC_SIZE``. ``STATUS[2]`` is set when ``WR_INDEX -
RD_INDEX`` equals the number of entries. It counts published records only,
while the drop rule of the record writer also counts records in flight.
Software makes ``RD_INDEX`` equal to ``WR_INDEX`` when it sets a ring up.

Access rules
~~~~~~~~~~~~

* An address with bits [1:0] not zero answers SLVERR.
* A write to a read-only register of this page, ``WR_INDEX`` included, is
  ignored and answers OKAY.
* A write of ``BASE`` or ``SIZE`` while the ring is enabled or not idle, and a
  ``SIZE`` word outside 12 to 24, a bit above [4:0] included, answers SLVERR
  and changes nothing.
* A read and a write that complete their address and data phases in the same
  clock are served write first.

Record writer rules
~~~~~~~~~~~~~~~~~~~

These rules add clock-level detail to the record writer section.

* A record accepted or issued in the same clock as an error response of its
  ring is doomed with the others. An error response wins over a ``CTRL``
  write in the same clock.
* After an error, ``LOST`` rises by one per discarded record over several
  clocks, not in one step.
* Writing ``CTRL[0]`` with 1 while doomed records are still draining is
  accepted, and new records queue behind them.
* ``bresp`` bit 1 alone separates errors from OKAY and EXOKAY.
* A record ends after the beat count of its ring (8, 4, 4). ``last`` of the
  record stream is checked against that count by assertion only.
* The lost field of a record carries ``LOST`` as it was when the record's
  burst entered the burst table.
