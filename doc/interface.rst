Sevres-GNSS interface specification
===================================

``svr_top`` is a dual-band GNSS acquisition and tracking baseband. It takes
two complex sample streams, tracks up to 48 channels on 16 time-shared
correlator engines with loops closed in hardware, searches code phase and
Doppler with an FFT engine, and writes dump, measurement and search records
into rings in system memory. This specification gives what is seen at its
ports and registers, so that the block can be verified from it alone.

Builds
------

The block has one configuration struct, ``svr_cfg_t``. Three builds are
linted and tested.

=================  =======  =====  ==========  ===================
build              engines  bands  FFT points  use
=================  =======  =====  ==========  ===================
``SvrCfgDefault``  16       2      32,768      the shipped build
``SvrCfgSmall``    1        1      8,192       most tests
``SvrCfgLayout``   2        1      8,192       ``make pnr``
=================  =======  =====  ==========  ===================

A build has ``3 x Engines`` channels. Channel ``c`` runs on engine ``c / 3``
in slot ``c % 3``.

Ports
-----

=====================  ===  ===================  ==========================================
port                   dir  width                meaning
=====================  ===  ===================  ==========================================
``clk``                in   1                    98.208 MHz, the only clock
``rst_n``              in   1                    asynchronous assert, synchronous release
``smp_valid_i``        in   ``Bands``            one strobe per band and sample
``smp_i_i``            in   ``Bands`` x 4        I, two's complement
``smp_q_i``            in   ``Bands`` x 4        Q, two's complement
``agc_gain_o``         out  ``Bands`` x 6        gain code, 32 after reset
``s_axil_*``           --   20-bit address       AXI4-Lite slave, 32-bit data
``m_axi_aw*``          out  32-bit address       AXI4 write address, 4-bit ID
``m_axi_w*``           out  64-bit data          AXI4 write data
``m_axi_b*``           in   --                   AXI4 write response
``irq_o``              out  1                    level interrupt, active high
=====================  ===  ===================  ==========================================

The AXI4 master is write-only and has no read channels. It issues INCR bursts
of 64-bit beats (``awsize`` = 3, every strobe set) with ID 0,
``awcache`` = 4'b0011 and ``awprot`` = 3'b000. A burst never crosses a 4 KB
boundary.

The sample ports are synchronous to ``clk``. Each band delivers one sample
every three clocks. The strobe of a band may sit at any fixed phase of the
three-clock period, and each band may use its own phase.

Time
----

Three clocks make a sample period. The timebase numbers the clocks of a
period slot 0, 1 and 2 and counts periods in a 48-bit sample counter that
never stops. Because ``rst_n`` passes through a two-stage synchronizer, slot
0 of sample 0 is the clock between the second and the third rising edges of
``clk`` that see ``rst_n`` high. Every time in this specification is a
sample index of that counter.

* A sample taken at a port during period ``k`` is presented to the
  correlators and to the search as sample ``k + 4`` (``DfeLatency``).
* A band whose strobe pattern breaks has a slip. A period with no strobe
  produces a blanked zero sample, and a second strobe in one period is
  dropped. Both are counted in the band's ``SLIP_COUNT`` and raise the slip
  interrupt.
* The TIC is a sample chosen by the TIC generator. Its sequence number and
  sample index are carried by every measurement record.

Register map
------------

The AXI4-Lite port decodes a 1 MB window. The host port registers the
decode for one clock and forwards each access with its full 20-bit address
to the unit that owns it, one access at a time, holding it until the unit
takes it. An access reaches its unit four clocks after the clock in which
its address and data phases complete, or later while an earlier access is
still served, and ``s_axil_bvalid`` or ``s_axil_rvalid`` rises in the clock
after the unit answers. Every register is 32 bits wide and word aligned. A
byte-strobed write updates only the strobed bytes of a read-write register.
Write address and write data may arrive in either order or together. Reads
and writes are served one at a time in the order they complete their
address and data phases, and a read returns every write whose response was
already sent.

=================  ==================  ==========  =============================
offset             size                unit        contents
=================  ==================  ==========  =============================
``0x00000``        256 B               host        identity, interrupts, errors
``0x00100``        3 x 64 B            host        rings 0 to 2
``0x01000``        4 KB                ctx         timebase and TIC
``0x02000``        4 KB                dfe         sample front end, 256 B per band
``0x03000``        4 KB                acq         search
``0x04000``        2 KB                loop        loop filter coefficient sets
``0x04800``        2 KB                lock        lock detector settings
``0x05000``        4 KB                code        code slot table, 64 B per slot
``0x06000``        2 KB                code        secondary codes, 32 B per slot
``0x08000``        16 KB               ctx         channels, 256 B per channel
                                       loop        channel offsets ``0x80`` to ``0xBF``
                                       lock        channel offsets ``0xC0`` to ``0xFF``
``0x10000``        64 KB               code        code memory
=================  ==================  ==========  =============================

An address outside these blocks, or an offset a block does not list, answers
SLVERR and changes nothing. Registers of channels and bands that the build
lacks read as zero, and a write to them answers SLVERR. Addresses outside the
blocks and absent channels and bands are answered by the host port without
reaching a unit. A write to a read-only register is ignored and answers
OKAY, in every block.

.. include:: interface/host.rst

.. include:: interface/ctx.rst

.. include:: interface/dfe.rst

.. include:: interface/acq.rst

.. include:: interface/rsmp.rst

.. include:: interface/fft.rst

.. include:: interface/loop.rst

.. include:: interface/lock.rst

.. include:: interface/code.rst

Channel operation
-----------------

A channel is started from its stage registers, may later commit a new
configuration at one of its code epochs, and runs until it is stopped or
started again. The loops correct its NCOs after every dump, and slews move
its code.

Generation
~~~~~~~~~~

Every channel has an 8-bit generation. It is incremented when a start is
applied, when a stop is applied and at a commit epoch. Slews, immediate
writes and loop updates carry the generation they were issued under, and one
whose generation differs from the channel's generation when the engine takes
it is dropped. A slew or update taken in sample ``n`` is compared with the
generation after step 5 of sample ``n`` (see the order below), so one issued
under the old generation and taken in the sample of a commit epoch is
dropped. When a commit epoch of the channel is reported between the request
of a start and its application, the commit and the start each raise the
generation, by two in all.

``svr_ctx`` applies a start or stop two to five clocks before the engine
takes it, and it takes the engine event of a commit epoch three clocks after
the epoch's slot clock. When the engine takes a start or stop in the sample
of a commit epoch or up to two samples later, ``svr_ctx`` may already have
dropped the armed commit, although the engine applied the commit at the
epoch. The generation then rises once for both, no reseed is sent for the
commit, and the reseed of a stop carries the loop mode and sets from before
the commit. The dump of that epoch, served after the stop's reseed,
therefore shows the channel stopped with the old coefficient set.

Start
~~~~~

A write of ``CONTROL[0]`` starts the channel from the stage registers at
``START_SAMPLE``. The start is accepted when ``START_SAMPLE >= n + 64``
(``StartLead``), where ``n`` is the sample in which ``svr_ctx`` takes the
request. A late start answers SLVERR and changes nothing. An accepted start:

* increments the generation, clears the accumulators, the slew remainder,
  the pending slew and any armed commit, and reseeds the channel's loop and
  lock state;
* holds the channel idle until ``START_SAMPLE``;
* in sample ``START_SAMPLE`` only loads the channel: carrier phase 0,
  carrier cycle count 0, the code phase ``START_CHIP.START_FRAC``, the staged
  words, the code length and the noise seed. A TIC snapshot of that sample
  shows the loaded state with ``running`` set;
* advances from the next sample and runs the NCOs with correlation off until
  the first prompt epoch (the dry-run epoch). That epoch gives no dump and
  does not move the pending slew;
* correlates from the sample after the dry-run epoch.

At the dry-run epoch and at a commit epoch the code phase is not reset: the
phase left by the wrap (chip 0 or 1 and the fraction) continues as the phase
of the code that starts there. From such an epoch until the next one, an arm
whose phase (prompt minus offset) falls below chip 0 has a zero replica and
reads no window word. In the sample of a commit epoch the early arms still
read the old code, modulo its length.

A start that is accepted while an earlier start of the channel still waits
for its ``START_SAMPLE`` replaces it. The earlier start never loads the
channel, each of the two starts increments the generation, and ``STATUS[2]``
stays set until the first epoch of the later start. A start is refused with
SLVERR when the channel's last accepted start, if no stop has followed it,
has its ``START_SAMPLE`` in ``n`` to ``n + 63``. The engine therefore always
takes the later start before the earlier start sample. When the earlier
start sample is below ``n``, the channel is already loaded and the later
start is a start onto a live channel.

Engine events of the channel are ignored by ``svr_ctx`` for 32 samples after a
start is applied, because they belong to the previous use. A dump of the
previous use still in the holding register is served under its old
generation, so its loop update is not written and its record is flagged
stale. A search handoff is a start with the same rules.

Commit
~~~~~~

A write of ``CONTROL[1]`` arms a commit of the stage registers. It is refused
with SLVERR while ``STATUS[1]`` or ``STATUS[2]`` is set and while the channel
is not running. The armed commit takes effect at the first prompt epoch at
which the commit guard has reached 64 (``CommitGuardChips``). The guard
counts the chip boundaries that the prompt crosses in the samples after the
one in which the engine took the arm, two in a sample that crosses two, and
the crossings of the epoch's own sample count.

The dump of a commit epoch closes the old configuration and carries the old
generation and words. The new code, words, generation and loop state apply
from the next sample. The carrier phase, the carrier cycle count and the
noise generator continue. The commit clears the slew remainder and the
pending slew.

Stop
~~~~

A write of ``CONTROL[2]`` stops the channel once the engine takes the
command: correlation ends, no further dump is produced, the generation is
incremented, an armed commit is dropped and ``STATUS[0]`` is cleared. A
commit epoch that the engine meets shortly before it takes the stop is
treated as the Generation section gives. A dump already held is served under
its old generation.

Slew
~~~~

A slew adds a signed amount of code phase in units of 2^-32 chip. Slews from
the host (``SLEW``) and from bump-jumping accumulate in the channel's 44-bit
pending slew, which saturates. Host and loop slews that reach the channel
close together add in either order, since only a sum at the 44-bit limit
depends on it. At every epoch of a tracking channel that
does not commit, including an epoch whose dump is dropped, the pending slew
is added into the 44-bit slew remainder, which also saturates. Every sample
takes a step from the remainder:

* ``step = clamp(remainder, -code_inc, +2^28)``;
* ``remainder = remainder - step``;
* the code phase advances by ``code_inc + step``.

The phase therefore never runs backward, every epoch is crossed exactly
once, and a slew across an epoch moves the dump.

Immediate writes
~~~~~~~~~~~~~~~~

A channel in software-loop mode takes new carrier and code increments from
``IMM_CARR`` and ``IMM_RATE``. A channel with hardware loops refuses them with
SLVERR. An accepted write applies from the sample after the engine takes it.

Order within one sample
~~~~~~~~~~~~~~~~~~~~~~~

For channel ``c`` and sample ``n`` the events are applied in this order:

1. a start whose ``START_SAMPLE`` is ``n`` loads the channel, and nothing
   else of this list happens;
2. sample ``n`` is wiped and correlated with the phases of sample ``n``;
3. the phases advance by the increments and the slew step;
4. if the prompt crossed its epoch, the integration closes and is dumped;
5. at that epoch, a due commit takes effect, else the pending slew moves into
   the remainder;
6. at a TIC sample, the snapshot takes the state after steps 1 to 5.

A command, loop update or immediate write that the engine takes in the slot
clock of sample ``n`` applies from sample ``n + 1``, and a command and an
update taken in the same clock are applied in that order. The loop unit
records that sample with the update.

Correlator arithmetic
---------------------

Samples
~~~~~~~

A requantized sample carries 3-bit two's complement codes ``i`` and ``q``
with levels ``2i+1`` and ``2q+1`` (odd levels from -7 to +7), and a blank
flag.

Carrier
~~~~~~~

The carrier phase is a 32-bit word ``phi``. Sample ``n`` is wiped with
``k = phi(n)[31:28]`` and then ``phi(n+1) = phi(n) + carr_inc`` modulo 2^32.
The carrier cycle count is a 32-bit signed count of wraps of ``phi``
(incremented on a wrap upward, decremented on a wrap downward).

==  ====  ====      ==  ====  ====
k   cos   sin       k   cos   sin
==  ====  ====      ==  ====  ====
0   8     0         8   -8    0
1   7     3         9   -7    -3
2   6     6         10  -6    -6
3   3     7         11  -3    -7
4   0     8         12  0     -8
5   -3    7         13  3     -7
6   -6    6         14  6     -6
7   -7    3         15  7     -3
==  ====  ====      ==  ====  ====

The wiped sample is ``I' = I cos + Q sin`` and ``Q' = Q cos - I sin``.

Code
~~~~

The prompt code phase is a chip index ``chip`` (0 to L-1, where L is the code
length) and a 32-bit fraction. An arm with offset ``d`` (in 2^-12 chip)
reads the chip at the prompt phase plus ``d x 2^20`` (early arms) or minus
it (late arms), modulo L. VE and VL use the very offset, E and L the
early-late offset. P, the data prompt and the noise arm use the prompt phase.
The pilot arms read the pilot code and the data prompt reads the data code of
the channel's code slot. A signal with one component uses the same code for
both.

Replica
~~~~~~~

A chip ``c`` is +1 or -1. For an arm whose phase fraction is ``f``:

* BPSK(1) and BPSK(10): ``r = c``;
* SinBOC(1,1): ``r = c`` when ``f[31]`` is 0, else ``-c``;
* CBOC: ``s1`` as for SinBOC(1,1), ``s6 = +1`` when ``(12 f) >> 32`` is even,
  else -1. The data prompt uses CBOC(+) ``r = c (19 s1 + 6 s6)`` and every
  pilot arm uses CBOC(-) ``r = c (19 s1 - 6 s6)``. With the SinBOC replica
  option set, CBOC channels use ``r = 19 c s1`` on every arm.

Noise arm
~~~~~~~~~

The noise arm uses the pilot prompt replica multiplied by a pseudo-random
chip ``p``. A 15-bit state ``g`` is seeded with ``channel + 1`` at the start
sample. The chip of a sample is ``g[14]``, where 1 means -1. After every
sample whose advance crosses one or more chip boundaries, the dry run
included, ``g`` becomes ``{g[13:0], g[14] ^ g[13]}`` (x^15 + x^14 + 1).

Accumulation and dumps
~~~~~~~~~~~~~~~~~~~~~~

Each arm adds ``r I'`` and ``r Q'`` into 26-bit signed accumulators that
saturate. A blanked sample adds nothing and is counted. The dump of an epoch
holds the 14 accumulators, the blanked count, a saturation flag, an overrun
flag, the generation and the words in force. It is written into the
channel's holding register, and accumulation restarts with the next sample.
A dump that finds the holding register still full is an overrun: the new
dump is dropped, ``ERROR[1]`` and the channel error interrupt are raised, and
the next dump written carries the overrun flag.

.. include:: interface/corr.rst

Records
-------

Records are little-endian. Word ``w`` of a record sits at byte ``4w``. Word 0
and word 1 are common to every record.

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
0      [3:0]      type: 1 dump, 2 measurement, 3 search
0      [11:4]     channel (search: search tag)
0      [19:12]    generation
0      [31:20]    flags of the record type
1      [15:0]     lost: the ring's ``LOST`` counter, low 16 bits, filled in
                  by the record writer
1      [31:16]    sequence of the record type
=====  =========  ===========================================================

The search record is given in the search section.

Dump record, 128 bytes
~~~~~~~~~~~~~~~~~~~~~~

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
0      [20]       no NCO update was written for this dump: a stale dump, a
                  software-loop or stopped channel, or an update the engine
                  answered with ``written`` clear
0      [21]       saturation in this integration
0      [22]       overrun before this dump
0      [23]       software loop mode
0      [24]       phase lock
0      [25]       code lock
0      [26]       bit sync
0      [27]       secondary sync
0      [28]       a stale host slew or immediate write of the channel was
                  refused since the previous dump
0      [29]       the dump was live and ran the loop filters
1      [31:16]    dump count of the channel since its last reseed
2      [31:0]     sample of the epoch, bits 31:0
3      [15:0]     sample of the epoch, bits 47:32
3      [23:16]    primary epoch count after the dump's epoch
3      [31:24]    secondary epoch count after the dump's epoch
4      [15:0]     blanked samples
5-18              accumulators VE I, VE Q, E I, E Q, P I, P Q, L I, L Q,
                  VL I, VL Q, DP I, DP Q, N I, N Q, sign extended
19-31             loop words, given in the tracking loop section
=====  =========  ===========================================================

Bits 24 to 27 are the lock result of this dump. The channel generation is
the generation of the dump, which is the old one for a dump of a commit
epoch. Bit 28 and word 3 come from ``svr_ctx`` as given in its dump
information rules.

Measurement record, 64 bytes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TIC gives one measurement record per channel enabled in ``MEAS_EN``, in
ascending channel order.

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
0      [19:12]    generation in the snapshot
0      [20]       channel running
1      [31:16]    TIC sequence, low 16 bits
2      [31:0]     TIC sample, bits 31:0
3      [15:0]     TIC sample, bits 47:32
3      [23:16]    primary epoch count
3      [31:24]    secondary epoch count
4      [13:0]     code chip
5      [31:0]     code fraction
6      [31:0]     carrier phase
7      [31:0]     carrier cycles
8      [31:0]     carrier increment in force after the TIC sample
9      [31:0]     code increment in force after the TIC sample
10     [31:0]     TIC sequence
11-15             zero
=====  =========  ===========================================================

Words 8 and 9 are the NCO words that the channel runs with from the sample
after the TIC sample, with every start, commit, immediate write and loop
update that the engine took up to the TIC sample. A channel that is not
running shows zero words.

Record writer
-------------

The loop unit, ``svr_ctx`` and the search engine hand their records to the
record writer, which stores them in an on-chip buffer of 128 record slots of
128 bytes and writes them to memory. No unit waits on the AXI4 master.

* A record for a disabled ring, a full ring or a full buffer is dropped.
  The ring's ``LOST`` counter is incremented, ``IRQ_STATUS[7]`` is set, and
  the ring's next published record carries the new count.
* A ring is full for a new record when its published and in-flight records
  leave no free entry behind ``RD_INDEX``.
* Each record is written as one INCR burst of ``REC_SIZE / 8`` beats. Up to
  eight bursts are outstanding. Records of one ring are issued in the order
  they were produced, and records of different rings may be issued in any
  order.
* ``WR_INDEX`` advances by one for each OKAY response, in issue order.
* An error response (SLVERR or DECERR) for a record of ring ``r`` stops
  ``WR_INDEX`` of ring ``r`` at the failed slot, clears ``CTRL[0]``, and sets
  ``STATUS[0]``, ``ERROR[0]`` and ``IRQ_STATUS[6]``. The failed record, the
  records of ring ``r`` already in flight behind it, those still queued and
  those dropped while the ring is disabled are each added to ``LOST``.
  Writing ``CTRL[0]`` with 1 clears ``STATUS[0]`` and resumes at
  ``WR_INDEX``, so the next record is written into the failed slot.
* A producer that drops records before they reach the record writer reports
  their number in that clock. It is added to the ring's ``LOST``, which shows
  it two clocks later, and sets ``IRQ_STATUS[7]`` like a drop in the record
  writer. The loop unit reports the dump records that find its record buffer
  full, and ``svr_ctx`` the measurement records of a TIC cut short by the
  next TIC.

Every record of a ring is therefore either published once or counted once in
that ring's ``LOST``. A dump record that finds the loop unit's record buffer
full is counted in the dump ring's ``LOST`` (and in ``LOOP_DROPPED``), and
the measurement records of a TIC cut short by the next TIC in the
measurement ring's ``LOST``.

Reset
-----

``rst_n`` resets the whole block through a two-stage synchronizer. While it
is low and until the fourth rising edge of ``clk`` that sees it high, no port
accepts a transfer (every ready is low) and ``m_axi_awvalid``, ``m_axi_wvalid``,
``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq_o`` are low. An AXI4-Lite
transfer may start in the first cycle in which the ready signals can rise
and will complete normally. An access to the timebase or channel blocks in
the first 16 clocks per channel after reset waits until ``svr_ctx`` has
cleared its stage registers. A reset drops every search, queued or running,
and every record not yet published.

A burst in flight is lost by a reset. AXI requires the master and its
interconnect to be reset together, so the integration must either reset the
memory port with the block, or quiesce the writer first: disable every ring
and wait until each ring's ``STATUS[1]`` (idle) is set before the block alone
is reset.

Error cases
-----------

======================================  ========================================================
case                                    outcome
======================================  ========================================================
unmapped register address               SLVERR, no effect
late start (host or handoff)            SLVERR or a refused handoff, no effect
start while the channel's last start    SLVERR or a refused handoff, no effect
waits for a sample in ``n`` to
``n + 63``
arm while a commit or start is          SLVERR, no effect
pending, or on a stopped channel
``CONTROL`` with more than one bit      SLVERR, no effect
stale host slew or immediate write      SLVERR, ``FLAGS[2]``, ``ERROR[2]``, channel error
                                        interrupt
immediate write in hardware mode        SLVERR, no effect
``TIC_PERIOD`` below 1,024              SLVERR, no effect
``SIZE`` out of range, ``BASE`` or      SLVERR, no effect
``SIZE`` while the ring is enabled or
busy
refused search submit                   SLVERR, ``REFUSALS``, ``REASON``, ``ERROR[3]``
full ring or record buffer              record dropped, ``LOST`` incremented, interrupt
AXI error response                      ring stopped at the failed slot, records counted lost
full loop record buffer                 record dropped, ``LOOP_DROPPED``, ``LOST`` of the dump
                                        ring, ``IRQ_STATUS[7]``
TIC while measurement records of the    rest of the old TIC not sent, counted in ``LOST`` of
last one are still being sent           the measurement ring, ``IRQ_STATUS[7]``
full slew or sync FIFO of the lock      entry dropped, ``LOCK_LOST``, assertion
unit
stale loop slew                         dropped, ``SLEW_DROPS``
sample slip                             ``SLIP_COUNT``, blanked zero or dropped sample, interrupt
accumulator saturation                  saturated value, flag in the dump record, ``FLAGS[1]``,
                                        ``ERROR[4]``, channel error interrupt
holding register overrun                newer dump dropped, flag in the next dump record,
                                        ``FLAGS[0]``, ``OVERRUNS``, ``ERROR[1]``, channel error
                                        interrupt
second start while a start waits for    the later start replaces the earlier one
a sample at ``n + 64`` or later
write to a read-only register           ignored, OKAY
======================================  ========================================================
