Timebase and channel registers
------------------------------

``svr_ctx`` owns the timebase block at ``0x01000`` and offsets ``0x00`` to
``0x7F`` of every channel block. It takes one request at a time, from the
register port or from the search handoff, and a handoff waiting in the same
clock as a register access goes first. Below, sample ``n`` of a request is
``time.sample`` in the clock in which ``svr_ctx`` takes it. That clock comes
at least four clocks after the clock in which the AXI4-Lite access completes
its phases, and later while ``svr_ctx`` serves another request.

After reset the stage registers are cleared one word per clock, and the
register and handoff ports of ``svr_ctx`` stay closed until that is done,
16 clocks per channel (768 clocks in the default build). An access to these
blocks in that time is held by the host port and completes afterwards.

Timebase and TIC
~~~~~~~~~~~~~~~~

==========  ==================  ====  ========  ===========================================
offset      name                acc   reset     fields
==========  ==================  ====  ========  ===========================================
``0x000``   ``SAMPLE_LO``       RO    --        sample counter [31:0], latches [47:32]
``0x004``   ``SAMPLE_HI``       RO    --        [15:0] sample counter [47:32] latched by the
                                                last ``SAMPLE_LO`` read
``0x008``   ``TIC_PERIOD``      RW    32,736    samples between TICs, 1,024 or more
``0x00C``   ``TIC_CTRL``        RW    0         [0] enable
``0x010``   ``TIC_SEQ``         RO    0         TICs since the last enable
``0x014``   ``MEAS_EN_LO``      RW    0         measurement records of channels 0 to 31
``0x018``   ``MEAS_EN_HI``      RW    0         [15:0] channels 32 to 47
``0x01C``   ``SLEW_DROPS``      RO    0         loop slews dropped as stale, wrapping
``0x028``   ``OVERRUNS``        RO    0         holding register overruns of all channels,
                                                saturating
==========  ==================  ====  ========  ===========================================

Offsets ``0x020``, ``0x024`` and ``0x02C`` to ``0xFFC`` answer SLVERR.

The slot counter runs 0, 1, 2 and the sample counter advances when slot 2
ends. Both are zero in the first clock after the reset synchronizer
releases, as the Time section gives.

* A ``TIC_CTRL`` write that sets the enable while it is clear makes the
  first TIC the sample ``n + TIC_PERIOD`` and clears ``TIC_SEQ``. Each TIC
  adds one to ``TIC_SEQ``, so the first TIC after an enable carries sequence
  1. Writing the enable while it is set does nothing.
* A ``TIC_PERIOD`` below 1,024 answers SLVERR and the register keeps its
  value. A period written while the generator runs leaves the next TIC
  where it was, and the TIC after it comes the new period later.
* ``MEAS_EN`` is sampled at the TIC. Bits of channels the build lacks read
  as zero.

Channel registers
~~~~~~~~~~~~~~~~~

Channel ``c`` has its registers at ``0x08000 + 0x100 x c``. The stage
registers are read-write, read as zero until written, and hold the words of
the next start or commit. Nothing in them acts until ``CONTROL`` is
written.

==========  ====================  ====  =============================================
offset      name                  acc   fields
==========  ====================  ====  =============================================
``0x00``    ``STAGE_CODE``        RW    [5:0] code slot, [9:8] modulation, [12] band,
                                        [13] SinBOC replica
``0x04``    ``STAGE_CARR``        RW    carrier increment, fs / 2^32 per LSB
``0x08``    ``STAGE_RATE``        RW    code increment, chips / 2^32 per sample
``0x0C``    ``STAGE_ARMS``        RW    [12:0] E and L offset, [28:16] VE and VL
                                        offset, 2^-12 chip per LSB
``0x10``    ``STAGE_LOOP``        RW    [0] hardware loops, [5:4] coefficient set,
                                        [9:8] lock set
``0x14``    ``STAGE_EPOCH``       RW    [7:0] primary modulus M1, [15:8] secondary
                                        modulus M2
``0x18``    ``START_SAMPLE_LO``   RW    start sample [31:0]
``0x1C``    ``START_SAMPLE_HI``   RW    [15:0] start sample [47:32]
``0x20``    ``START_CHIP``        RW    [13:0] initial code chip
``0x24``    ``START_FRAC``        RW    initial code fraction, 2^-32 chip
``0x28``    ``CONTROL``           WO    [0] start, [1] arm commit, [2] stop
``0x2C``    ``STATUS``            RO    see below
``0x30``    ``SLEW``              WO    signed, 2^-20 chip per LSB
``0x34``    ``CMD_GEN``           RW    [7:0] generation carried by slews and
                                        immediate writes
``0x38``    ``IMM_CARR``          WO    immediate carrier increment
``0x3C``    ``IMM_RATE``          WO    immediate code increment
``0x40``    ``EPOCH``             RO    [7:0] primary count, [15:8] secondary count
``0x44``    ``FLAGS``             W1C   [0] holding register overrun, [1] accumulator
                                        saturation, [2] stale host write
==========  ====================  ====  =============================================

Modulation codes are 0 BPSK(1), 1 BPSK(10), 2 SinBOC(1,1) and 3
CBOC(6,1,1/11). Offsets ``0x48`` to ``0x7F`` answer SLVERR.

====  ============================================================
bit   ``STATUS``
====  ============================================================
0     running: set when a start is applied, cleared by a stop
1     commit pending: set by an arm, cleared when ``svr_loop`` takes
      the reseed that carries the commit's generation
2     start pending: set when a start is applied, cleared by the
      start's first epoch
15:8  generation
16    hardware loops in force
17    phase lock
18    code lock
19    bit sync, from the lock unit or from its last sync message
20    secondary sync, from the lock unit or from its last sync message
====  ============================================================

Bits 17 to 20 are those of the channel's last live dump in the lock unit.
The sync message bits are cleared at every generation change.

Register access
~~~~~~~~~~~~~~~

* Timebase registers are answered two clocks after the request is taken.
  A stage register takes one staging RAM access. ``STATUS``, ``EPOCH`` and
  ``FLAGS`` are answered three clocks after the request is taken, with the
  channel's state of the clock before the answer.
* ``CONTROL`` with exactly one of bits 0 to 2 set acts. With none set it
  answers OKAY and does nothing, and with more than one set it answers
  SLVERR and does nothing.
* The response to ``CONTROL``, ``SLEW``, ``IMM_CARR`` and ``IMM_RATE`` is
  sent only after the resulting command has left for the engines, so a
  later read sees its effect. A start is applied to the channel 14 clocks
  after the request is taken, a stop 2 clocks after, and a handoff start 4
  clocks after. A start or stop that falls in the clocks around the start
  of a TIC sample is applied later (see the epoch counters).
* Write-only registers ignore the byte strobes and read as zero.
* ``SLEW`` is converted to the 2^-32 chip units of the slew by a left shift
  of 12 bits, keeping the sign in 44 bits.
* A host slew or immediate write whose ``CMD_GEN`` differs from the
  generation at the time of the check answers SLVERR, sets ``FLAGS[2]``,
  ``ERROR[2]`` and ``IRQ_STATUS[10]``. An immediate write with a current
  generation on a channel with hardware loops answers SLVERR and sets no
  flag.
* ``FLAGS[0]`` is set by every holding register overrun of the channel, and
  ``FLAGS[1]`` by every dump of the channel that saturated an accumulator.
  Each overrun also adds one to ``OVERRUNS``. These are counted whatever the
  channel's generation, also in the 32 samples after a start.
* A ``FLAGS`` bit is cleared by a write with that bit and byte strobe 0 set.
  An event in the clock of the clearing write keeps its bit set.

Search handoff
~~~~~~~~~~~~~~

A handoff start follows the start rules of the channel operation section,
with the sample ``n`` at which ``svr_ctx`` takes it. The answer comes five
clocks later with ``now`` equal to ``n``, ``accepted`` set when the start
was accepted, and the new generation (or the current one when the start was
refused). A start held for a TIC (see the epoch counters) is answered in the
clock after it is applied, up to nine clocks later. The handoff takes
its epoch moduli from the channel's ``STAGE_EPOCH`` and its loop settings
from the search registers. It does not change the stage registers.

Epoch counters
~~~~~~~~~~~~~~

Each channel counts its prompt epochs. The primary count wraps at M1, and
the secondary count advances when the primary count wraps and wraps at M2. A
count wraps to zero at an epoch that brings it to its modulus or above. A
modulus of zero counts 256 states. The moduli come from ``STAGE_EPOCH`` at
a start or arm, and take force when the start is applied or at the commit
epoch.

* The first epoch after a start sets both counts to zero.
* At a commit epoch the counts advance under the old moduli, and the new
  moduli apply from the next epoch. The counts continue through a commit,
  because the code phase is continuous there.
* A sync message from the lock unit applies when its generation is current
  and the generation does not change in the same clock. It sets the primary
  count and the sync bits of ``STATUS``.
* At the TIC sample each channel keeps a copy of its counts. Epochs of
  samples up to and including the TIC sample update the copy, so it is the
  count after every epoch up to the TIC sample.
* A start or a sync does not change the copy. The channels take their copy
  in clocks ``X + 1`` to ``X + 4``, where ``X`` is the first clock of the
  TIC sample. The sync port is not ready in clocks ``X`` to ``X + 3``, and a
  sync applied before ``X`` is in the copy of every channel.
* A start or stop that would be applied in clocks ``X - 5`` to ``X + 3`` is
  held and applied in ``X + 4``. One applied before ``X - 5`` shows in the
  measurement record of every channel, in its counts and in the engine's
  snapshot (generation, running flag and NCO words), and one applied in
  ``X + 4`` or later shows in none. The hold starts before the TIC sample
  because the engine takes a start or stop only in its channel's slot
  clock, two to five clocks after it is applied.

Measurement records
~~~~~~~~~~~~~~~~~~~

Snapshots are read 48 clocks (``SnapDelay``) after the first clock of the
TIC sample, and the engines must have written every snapshot and reported
every epoch of that sample by then. The enabled channels are sent in
ascending order, one record every four clocks while the ring stream does not
stall, so the 48 records of a TIC leave about 250 clocks after it.

If a TIC arrives while the records of the last one are still being sent, the
record in progress is completed and the new TIC is drained. The records of
the old TIC that are not sent are counted in the measurement ring's
``LOST`` and raise ``IRQ_STATUS[7]``, in the clocks just after the new TIC.
With the shortest period this takes more than 2,800 clocks of stall on the
record stream, which the record writer does not cause.

Reseeds
~~~~~~~

Every start, stop and commit sends one reseed to ``svr_loop`` with the new
generation, the loop mode and sets of the new use and, for a stop, the stop
flag. Each channel has one reseed request, which is raised at the end of
the clock in which a start or stop is applied to the channel, and at the end
of clock ``t + 1`` for a commit epoch whose engine event is on ``event_i``
in clock ``t``. The messages then pass two registers.

1. In every clock in which the pick register is empty or passes its message
   on, the arbiter picks one raised request. It takes the first channel in
   ascending order after the channel it picked last, wrapping from the last
   channel to channel 0, and starts at channel 0 after reset. A channel in
   the pick register is not picked again.
2. The pick register passes the message to the output register in the next
   clock in which the output is empty or completes its handshake. The
   message carries the channel's generation, loop mode and sets as they
   stand at the start of that clock, and the stop flag when the channel is
   not running then. The request is cleared at the end of that clock,
   unless it is raised again in that clock.
3. The handshake completes in the first clock with ``reseed_ready_o`` high.

A start, stop or commit applied before the clock in which its channel's
message enters the output register goes out in that message, and one
applied in that clock or later gets a message of its own. With ``reseed_ready_o`` high and
no other request raised, the reseed of a commit epoch whose engine event is
on ``event_i`` in clock ``t`` completes its handshake in clock ``t + 4``,
and that of a start or stop applied in clock ``a`` in clock ``a + 3``. The ``CONTROL``
response of a start or stop waits for the engine's slot clock, so its
distance from the reseed handshake depends on the channel's slot and the
clock of the request. While
``reseed_ready_o`` stays high, the handshake of a start or stop completes
within 64 clocks after the end of the sample in which its ``CONTROL``
response is sent, that of a handoff start within 64 clocks after the end of
the sample in which ``svr_ctx`` takes the handoff, and that of a commit
within 64 clocks after the engine event of the commit epoch.

Loop slews
~~~~~~~~~~

Slews from the lock unit wait in a four-entry queue. At its head each is
checked against the channel's generation, and a stale one is dropped and
counted in ``SLEW_DROPS``. A current slew at the head enters the engine
output in the first clock in which the output is free (empty, or taken by
the engine in that clock), no host command enters it and no start or stop is
about to issue. A host command that is ready to enter the engine output goes
ahead of the slew.

Only starts and stops hold a loop slew for their own sake. With ``h`` the
clock in which ``svr_ctx`` takes the request, no loop slew enters the engine
output in these clocks:

=================  ======================  ==================================
request            held clocks             command enters the engine output
=================  ======================  ==================================
host start         ``h + 13``, ``h + 14``  ``h + 15``
stop               ``h + 1``, ``h + 2``    ``h + 3``
handoff start      ``h + 4``, ``h + 5``    ``h + 6``
=================  ======================  ==================================

A start refused for its lead or for a waiting start holds the same clocks. A
start or stop that waits for a TIC (see the epoch counters) also holds loop
slews in every clock of that wait, at most nine, so its command enters the
engine output correspondingly later. Every other access holds no loop slew.
Reads, stage and timebase writes, ``FLAGS`` writes, arms, host slews,
immediate writes and refused requests only take the engine output ahead of
a waiting slew, in the clock they enter it and until the engine takes them
in the channel's slot clock, three clocks at most.

A loop slew or sync message that leaves the lock unit in clock ``t`` is
taken by the channel by clock ``t + 72`` (24 samples) while no host command
waits. Each host command that meets it adds at most three clocks, and each
start or stop at most five, or fourteen when it waits for a TIC. Only the
bound is specified, so where an epoch or a generation change of the channel
falls between ``t`` and the bound, the result may be either of the two.

Dump information
~~~~~~~~~~~~~~~~

For every dump that the engine writes into a channel's holding register,
``svr_ctx`` keeps the epoch counts after the dump's epoch and a stale write
flag, and ``svr_loop`` reads them beside the holding register for the dump
record.

* The stale write flag of a dump is set when a stale host slew or immediate
  write of the channel was refused after the previous dump and before this
  one. A refusal in the clock in which ``svr_ctx`` takes the dump's engine
  event counts for the next dump.
* ``svr_ctx`` takes an engine event one clock after it appears on
  ``event_i``, and a dump read must come at least one clock after its dump's
  event. The answer comes two clocks after the read, like the holding
  register, and a later dump of the channel cannot change it.
* The counts of a dump made by the previous use of a channel within the 32
  samples after a start are those the start left, which are zero.
