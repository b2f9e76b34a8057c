Correlator engine rules
-----------------------

``svr_corr`` holds ``Engines`` identical engines. Each engine serves the
three channels of its slots, one channel sample per clock, and closes every
per-channel recurrence once per sample period. The rules below complete the
channel operation and correlator arithmetic sections at the level of the
engine, where the reference model predicts every dump, update response and
snapshot.

Timing
~~~~~~

``T0`` is the slot clock of sample ``n``, the clock in which the slot counter
is the channel's slot and the sample counter is ``n``.

==========================================  ==================================
event                                       clock
==========================================  ==================================
command or update taken in ``T0``           acts from sample ``n + 1``
engine event for sample ``n``               ``T0 + 2``
update response                             3 clocks after the update was
                                            taken, carrying sample ``n + 1``
dump of sample ``n`` written                end of ``T0 + 2``
TIC snapshot of sample ``n`` written        end of ``T0 + 2``
overrun, saturation and window miss pulses  ``T0 + 3``
window miss count including sample ``n``    ``T0 + 4``
dump or snapshot read presented in ``t``    data in ``t + 2``
==========================================  ==================================

Commands and updates are taken only in the slot clock of their channel. The
readiness to take one depends on the channel field of the request, so the
sender must not make the request depend on it. A command and an update taken
in the same clock are applied in that order.

Rules
~~~~~

1. **Code length.** The engine takes the length of the code from the armed
   notice of the start or arm and uses it from the start sample or from the
   sample after the commit epoch. A length field of 0 means 16,384 chips.
   ``START_CHIP`` must be below the code length. The notice must reach the
   engine before the start sample and before the commit epoch
   (``a_start_after_notice``, ``a_commit_after_notice``). A start or stop
   discards the channel's pending notice when the engine applies it, so the
   notice of a start must arrive after the start has been taken.
2. **Immediate writes.** ``IMM_CARR`` replaces the carrier increment and
   ``IMM_RATE`` the code increment, from the sample after the command is
   taken.
3. **Counts and flags.** The blanked count saturates at 65,535. The
   saturation flag of a dump is set when any accumulator clipped during the
   integration. The overrun flag is set by a dropped dump and cleared by the
   next dump that is written, and a start or stop does not clear it.
4. **Idle channels.** From a stop, or from a start until its sample, the NCOs
   hold and the engine reports no event. The snapshot of such a channel has
   zero chip, fraction, phase and cycle count, ``running`` clear and the
   current generation.
5. **Holding register.** The dump of sample ``n`` is dropped when the holding
   register is full in clock ``T0 + 1`` and no read of that channel is
   presented in that clock. A read presented in clock ``t`` empties the
   register at the end of ``t`` and returns its content of clock ``t + 1``. A
   dump written at the end of ``t`` is therefore returned by that read, and
   the register is left empty.
6. **Window miss.** An arm whose window word is missing gets a zero replica,
   and the channel sample is counted as a miss. A late arm blocked after a
   start or commit is not a miss. The word stays missing until every arm
   has passed it, and it is requested again on the next pass.
7. **Pulses.** The overrun pulse marks a dropped dump and the saturation
   pulse the close of an integration with the saturation flag set, written
   or dropped. Engines that fire in the same clock give one pulse.
8. **Missing channels.** A command for a channel the build lacks is taken
   and dropped. An update for it is answered with ``written`` clear.
9. **Event flags.** ``overrun`` in the event of sample ``n`` is set when the
   dump of that sample was dropped on a full holding register. ``saturated``
   is set when the dump written in sample ``n`` carries the saturation flag.
   Both are clear in a sample in which no integration closes, and ``dump``
   and ``overrun`` are never set together.
10. **Snapshot increments.** ``carr_inc`` and ``code_inc`` of the snapshot of
    sample ``n`` are the increments the channel runs sample ``n + 1`` with.
    They include a start or commit applied in sample ``n`` and an immediate
    write or loop update taken in the slot clock of sample ``n``. Like the
    phases, they are zero when ``running`` is clear.
11. **Offsets.** Arm offsets above 4,096 (one chip) are handled the same way
    up to 8,191 on every code length.
12. **Code rate.** A code increment above ``0x6000_0000`` (0.375 chip a
    sample) is outside this specification. The chip window and the word
    service of ``svr_code`` are sized for that increment with the largest
    slew step (1/16 chip a sample) on top, which covers BPSK(10) with any
    Doppler and slew.

Code words
~~~~~~~~~~

Each engine keeps the chip windows of its three channels and asks
``svr_code`` for the words they lack. The ports are arrays over the engines.

==========================  ===  ============================================
port                        dir  meaning
==========================  ===  ============================================
``word_req_valid_o``        out  the engine's presented request
``word_req_ready_i``        in   the request is taken
``word_req_o``              out  slot, component, word index, bank and stamp
``word_valid_i``            in   one returned word with its request's tag,
                                 no ready
``word_i``                  in   the word, bit ``k`` is chip ``32 index + k``
``word_credit_o``           out  one pulse per landing entry freed
``armed_valid_i``           in   notice of a start or arm, no ready
``armed_i``                 in   slot, stamp, code length and the
                                 single-component flag
==========================  ===  ============================================

The rules the engine keeps are these.

* **Stamps.** A channel has a stamp for its current code and one for its
  pending code. The pending stamp, length and single-component flag come
  from the latest armed notice of the slot. A newer notice replaces an older
  one that the engine has not yet taken. At the commit epoch, or at the
  first epoch after a start, the pending code and its stamp become current.
* **Requests.** On a notice the engine wants words 0 and 1 of each
  component of the pending code (the pilot alone for a single-component
  code) under the pending bank. A newer notice, a start or a stop withdraws
  the wanted words that have not been requested. While tracking, when the
  earliest arm enters word ``k`` the engine queues a request for word
  ``k + 2`` modulo the code's word count under the current bank, also when
  the window still holds that word from the previous pass. Each component
  therefore asks for every word of every pass in order, as a Gold stream of
  ``svr_code`` requires. The entry waits while the latest arm is still two
  words behind (at the wrap of a code whose last word holds two or three
  chips) and while a request of the previous entry has not yet been queued.
  A channel queues at most one request per sample, into a queue of 12
  (half of ``WordQueueDepth`` = 24, which counts the 12 wanted words of the
  three channels as well). A request that finds the queue full waits in
  the window.
* **Held starts.** The wanted words of a start are held while its start
  sample is more than ``StartLead`` (64) samples ahead, because until then
  the host can replace the start. They are released in the sample that
  brings the start sample within 64 samples, at once for a start at the
  least lead.
* **Due times.** A start's wanted word 0 is due 120 clocks after its notice
  was taken or its words were released, whichever is later. An arm's word
  0 is due 390 clocks after its notice was taken. A wanted word 1 is due
  218 clocks after the word 0 of its notice. A current word is due 205
  clocks after the entry that asks for it, for both components. A notice
  is an arm's when the channel's current code is live as it is taken. The
  due times are counted modulo 2,048. The engine presents the wanted or
  queued request that is due first, a wanted word ahead of a queued one
  when both are due together, so the requests of one engine need not
  leave in the order they were made. A channel's words 0 always leave
  before its words 1, and a rest word (below) before both.
* **Commit.** At the commit epoch, or at the first epoch after a start, a
  word 1 that is still wanted stays wanted, with its due time, as the
  channel's rest word, a word of the now current code under the current
  bank. A later notice does not
  withdraw it, and the channel's queued words are not presented until it
  has been requested. A word 0 that is still wanted at that epoch is late
  (``a_first_asked`` fires), and the component's words 0 and 1 are
  withdrawn.
* **Stale requests.** A queued request whose stamp is not the current stamp
  of its channel, or whose channel has no live current code, is dropped
  when it reaches the head of the queue and is never presented. A wanted
  or rest word can be presented in the clock in which a notice, start or
  stop of its channel is applied, and is then stale.
* **Landing.** A returned word waits in a landing entry (two per engine)
  until the channel's next stage-2 clock. It is written into the pending
  words while a pending code is known (from its notice to its commit or
  first epoch), when its bank is pending, its stamp is the pending stamp
  and its index is 0 or 1. Otherwise it is written into the current ring
  when its stamp is the current stamp, into the entry that holds the same word or
  else into an entry that holds none of the kept words. The kept words run
  from the latest arm's word through two ahead of the earliest arm's word,
  leaving out the word two ahead while the latest arm is two words behind.
  Every other word is dropped as stale. Either
  way the entry is freed and ``word_credit_o`` pulses the clock after.
  ``svr_code`` must hold a credit for every word it sends
  (``a_landing_room``).
* **Single-component codes.** The data arm reads the pilot ring.
* **Order.** The engine never requests a tag that is still outstanding, so
  the words of one engine can be returned in any order.
