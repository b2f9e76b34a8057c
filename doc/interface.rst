Sevres-GNSS interface specification
===================================

This note specifies what is seen at the ports and registers of ``svr_top``.
It is written so that the block can be verified from it alone. Every number
that a test or the reference model needs is given here once.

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
in slot ``c % 3``. Registers of channels, bands or searches that the build
lacks read as zero, and a write to them answers SLVERR.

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
``agc_gain_o``         out  ``Bands`` x 6        gain code, 1 dB per step, 32 nominal
``s_axil_*``           --   20-bit address       AXI4-Lite slave, 32-bit data
``m_axi_aw*``          out  32-bit address       AXI4 write address, 4-bit ID
``m_axi_w*``           out  64-bit data          AXI4 write data
``m_axi_b*``           in   --                   AXI4 write response
``irq_o``              out  1                    level interrupt, active high
=====================  ===  ===================  ==========================================

The AXI4 master is write-only and has no read channels. It issues INCR
bursts of 64-bit beats (``awsize`` = 3, every strobe set) with ID 0,
``awcache`` = 4'b0011 and ``awprot`` = 3'b000. A burst never crosses a 4 KB
boundary.

The sample ports are synchronous to ``clk``. Each band delivers one sample
every three clocks. The strobe of a band may sit at any fixed phase of the
three-clock period and each band may use its own phase.

Time
----

Three clocks make a sample period. The timebase numbers the clocks of a
period slot 0, 1 and 2 and counts periods in a 48-bit sample counter that
starts at zero when reset ends and never stops. Every time in this note is
a sample index of that counter.

* A sample taken at a port during period ``k`` is presented to the
  correlators and to the search as sample ``k + 4`` (``DfeLatency``).
* A band whose strobe pattern breaks has a slip. A period with no strobe
  produces a blanked zero sample. A second strobe in one period is dropped.
  Both are counted in the band's slip counter and raise the slip interrupt.
* The TIC is a sample chosen by the TIC generator. Its sequence number and
  sample index are carried by every measurement record.

Register map
------------

The AXI4-Lite port decodes a 1 MB window. Inside the block the host port
forwards each access with its full 20-bit address to the unit that owns it
(``svr_reg_req_t``), one access at a time. Every register is 32 bits wide
and word aligned. A byte-strobed write updates only the strobed bytes of a
read-write register. An access to an address that is not listed answers
SLVERR and changes nothing. Write address and write data may arrive in
either order or together. Reads and writes are served one at a time in the
order they complete their address and data phases, and a read of a register
returns every write whose response was already sent.

=================  ==================  =================================
offset             size                contents
=================  ==================  =================================
``0x00000``        256 B               identity, interrupts, errors
``0x00100``        3 x 64 B            rings 0 to 2
``0x01000``        4 KB                timebase and TIC
``0x02000``        4 KB                sample front end, 256 B per band
``0x03000``        4 KB                search
``0x04000``        2 KB                loop filter coefficient sets
``0x04800``        2 KB                lock detector settings
``0x05000``        4 KB                code slot table, 64 B per slot
``0x06000``        2 KB                secondary codes
``0x08000``        16 KB               channels, 256 B per channel
``0x10000``        64 KB               code memory
=================  ==================  =================================

Identity, interrupts and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  ================  ====  =========================================
offset      name              acc   fields
==========  ================  ====  =========================================
``0x000``   ``ID``            RO    ``0x5356_524E``
``0x004``   ``VERSION``       RO    ``0x0001_0000``
``0x008``   ``BUILD``         RO    [4:0] engines, [9:8] bands, [19:16] log2 FFT points
``0x010``   ``IRQ_STATUS``    W1C   one sticky bit per source
``0x014``   ``IRQ_ENABLE``    RW    one bit per source
``0x018``   ``IRQ_RAW``       RO    the current level of each source
``0x020``   ``ERROR``         W1C   [0] ring AXI error, [1] holding overrun, [2] stale write, [3] refused search, [4] accumulator saturation
==========  ================  ====  =========================================

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A
status bit is set in the cycle its source fires and stays set until a write
of one clears it. A source that fires in the cycle of the clearing write
leaves the bit set.

===  =======================  ==============================================
bit  source                   fires when
===  =======================  ==============================================
0-2  ring threshold 0 to 2    a record is published and the ring holds at
                              least ``THRESHOLD`` unread records
3-5  ring timeout 0 to 2      the ring holds unread records and none was
                              published for ``TIMEOUT`` x 1,024 clocks
6    ring error               a ring received an error response
7    record lost              any ring or the record buffer dropped a record
8    search done              a search record was produced
9    slip                     a band slipped
10   channel error            holding overrun, stale write or saturation
11   TIC                      a TIC sample passed
===  =======================  ==============================================

Rings
~~~~~

Ring ``r`` (0 dump, 1 measurement, 2 search) has its registers at
``0x100 + 0x40 x r``.

==========  ==============  ====  ===========================================
offset      name            acc   fields
==========  ==============  ====  ===========================================
``0x00``    ``BASE``        RW    byte address, aligned to the ring size
``0x04``    ``SIZE``        RW    [4:0] log2 of the ring size in bytes, 12 to 24
``0x08``    ``REC_SIZE``    RO    record size in bytes (128, 64, 64)
``0x0C``    ``CTRL``        RW    [0] enable
``0x10``    ``WR_INDEX``    RO    records published, free running
``0x14``    ``RD_INDEX``    RW    records read by software, free running
``0x18``    ``THRESHOLD``   RW    [15:0] unread records that raise the interrupt
``0x1C``    ``TIMEOUT``     RW    [15:0] in units of 1,024 clocks, 0 disables
``0x20``    ``LOST``        RO    records lost, cumulative, saturating
``0x24``    ``STATUS``      RO    [0] error stop, [1] idle, [2] full
==========  ==============  ====  ===========================================

The ring holds ``2^SIZE / REC_SIZE`` records. Record ``k`` is written at
``BASE + (k mod entries) x REC_SIZE``. The ring is full when ``WR_INDEX -
RD_INDEX`` equals the number of entries. ``BASE``, ``SIZE`` and
``WR_INDEX`` may be written only while the ring is disabled and idle. A
write of ``WR_INDEX`` is not allowed. Software makes ``RD_INDEX`` equal to
``WR_INDEX`` when it sets a ring up.

Timebase and TIC
~~~~~~~~~~~~~~~~

==========  ==================  ====  ==========================================
offset      name                acc   fields
==========  ==================  ====  ==========================================
``0x000``   ``SAMPLE_LO``       RO    sample counter [31:0], latches [47:32]
``0x004``   ``SAMPLE_HI``       RO    [15:0] sample counter [47:32] latched by the last ``SAMPLE_LO`` read
``0x008``   ``TIC_PERIOD``      RW    samples between TICs, reset 32,736
``0x00C``   ``TIC_CTRL``        RW    [0] enable
``0x010``   ``TIC_SEQ``         RO    TICs since enable
``0x014``   ``MEAS_EN_LO``      RW    measurement record enable, channels 0 to 31
``0x018``   ``MEAS_EN_HI``      RW    [15:0] channels 32 to 47
==========  ==================  ====  ==========================================

When ``TIC_CTRL`` is written from 0 to 1 the first TIC is the sample
``TIC_PERIOD`` samples after the write reaches the timebase. Later TICs
follow every ``TIC_PERIOD`` samples.

Channels
~~~~~~~~

Channel ``c`` has its registers at ``0x8000 + 0x100 x c``. The stage
registers are read-write and hold the words of the next start or commit.
Nothing in them acts until ``CONTROL`` is written.

==========  ====================  ====  =============================================
offset      name                  acc   fields
==========  ====================  ====  =============================================
``0x00``    ``STAGE_CODE``        RW    [5:0] code slot, [9:8] modulation, [12] band, [13] SinBOC replica
``0x04``    ``STAGE_CARR``        RW    carrier increment, signed, fs / 2^32 per LSB
``0x08``    ``STAGE_RATE``        RW    code increment, chips / 2^32 per sample
``0x0C``    ``STAGE_ARMS``        RW    [12:0] E and L offset, [28:16] VE and VL offset, 2^-12 chip per LSB
``0x10``    ``STAGE_LOOP``        RW    [0] hardware loops, [5:4] coefficient set, [9:8] lock set
``0x14``    ``STAGE_EPOCH``       RW    [7:0] primary modulus M1, [15:8] secondary modulus M2
``0x18``    ``START_SAMPLE_LO``   RW    start sample [31:0]
``0x1C``    ``START_SAMPLE_HI``   RW    [15:0] start sample [47:32]
``0x20``    ``START_CHIP``        RW    [13:0] initial code chip
``0x24``    ``START_FRAC``        RW    initial code fraction, 2^-32 chip
``0x28``    ``CONTROL``           WO    [0] start, [1] arm commit, [2] stop
``0x2C``    ``STATUS``            RO    see below
``0x30``    ``SLEW``              WO    signed, 2^-20 chip per LSB
``0x34``    ``CMD_GEN``           RW    [7:0] generation carried by slews and immediate writes
``0x38``    ``IMM_CARR``          WO    immediate carrier increment
``0x3C``    ``IMM_RATE``          WO    immediate code increment
``0x40``    ``EPOCH``             RO    [7:0] primary count, [15:8] secondary count
``0x44``    ``FLAGS``             W1C   [0] overrun, [1] saturation, [2] stale write
==========  ====================  ====  =============================================

Modulation codes are 0 BPSK(1), 1 BPSK(10), 2 SinBOC(1,1) and 3
CBOC(6,1,1/11). ``STATUS`` holds [0] running, [1] commit pending, [2] start
pending, [15:8] generation, [16] hardware loops, [17] phase lock, [18] code
lock, [19] bit sync, [20] secondary sync.

Offsets ``0x80`` to ``0xBF`` of a channel block read loop state and offsets
``0xC0`` to ``0xFF`` read lock state (see the loop and lock sections).

Channel operation
-----------------

Generation
~~~~~~~~~~

Every channel has an 8-bit generation. It is incremented when a start is
accepted and when a commit takes effect. Slews, immediate writes and loop
updates carry the generation they were issued under. One whose generation
differs from the channel's current generation is dropped. A host slew or
immediate write whose ``CMD_GEN`` differs from the current generation
answers SLVERR, sets ``FLAGS[2]`` and is flagged in the channel's next
dump record.

Start
~~~~~

A write of ``CONTROL[0]`` starts the channel from the stage registers at
``START_SAMPLE``. The start is accepted only if ``START_SAMPLE`` is at least
64 samples (``StartLead``) after the sample at which the write reaches the
channel logic. A late start answers SLVERR and changes nothing. An accepted
start:

* increments the generation, clears the accumulators, the slew remainder,
  the pending slew and any pending commit, and reseeds the channel's loop
  and lock state;
* holds the channel idle until ``START_SAMPLE``;
* at ``START_SAMPLE`` loads carrier phase 0, the code phase
  ``START_CHIP.START_FRAC`` and the staged increments;
* runs the NCOs with correlation off until the first prompt epoch, which
  produces no dump;
* correlates from the sample after that epoch, with the code at chip 0.

Arms behind the prompt see no chips until their own phase reaches chip 0 of
the new code. A dump of the previous use that is still held is processed
under its old generation, so its loop update is not written and its record
says so. A search handoff is a start with the same rules. A late handoff is
returned to the search engine, which computes a new start sample and phase.

Commit
~~~~~~

A write of ``CONTROL[1]`` arms a commit of the stage registers. It is
refused with SLVERR while a commit or start of the channel is pending
(``STATUS[1]`` or ``STATUS[2]``). An armed commit takes effect at the first
prompt epoch that is at least 64 chips (``CommitGuardChips``) of prompt code
after the arm reached the channel. ``STATUS[1]`` stays set until the commit
has taken effect in every unit.

At a commit epoch the dump of that epoch closes the old configuration. The
new code starts at chip 0 and the new words, generation and loop state
apply from the next sample. The commit clears the slew remainder and the
pending slew.

Stop
~~~~

A write of ``CONTROL[2]`` stops the channel at once: correlation ends, no
further dump is produced, the generation is incremented and a pending
commit is dropped. A dump already held is processed under its old
generation.

Slew
~~~~

A slew adds a signed amount of code phase. Slews from the host (``SLEW``)
and from bump-jumping accumulate in the channel's pending slew. At the
channel's next dump the pending slew is moved into the slew remainder, from
which every sample takes a step:

* ``step = clamp(remainder, -code_inc, +2^28)`` in units of 2^-32 chip;
* ``remainder = remainder - step``;
* the code phase advances by ``code_inc + step``.

The phase therefore never runs backward, every epoch is crossed exactly
once, and a slew across an epoch moves the dump.

Order within one sample
~~~~~~~~~~~~~~~~~~~~~~~

For channel ``c`` and sample ``n`` the events are applied in this order:

1. a start whose ``START_SAMPLE`` is ``n`` replaces all state, and nothing
   else of this list happens;
2. sample ``n`` is wiped and correlated with the phases of sample ``n``;
3. the phases advance by the increments and the slew step;
4. if the prompt crossed its epoch, the integration closes and is dumped;
5. at that epoch, a due commit takes effect, else the pending slew moves
   into the remainder;
6. at a TIC sample, the snapshot takes the state after steps 1 to 5.

A loop update or immediate write that reaches the channel applies from the
first sample whose step 2 starts after it arrived. Its record carries that
sample.

Correlator arithmetic
---------------------

Samples
~~~~~~~

A requantized sample carries 3-bit two's complement codes ``i`` and ``q``
with levels ``2i+1`` and ``2q+1`` (odd levels from -7 to +7).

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

The prompt code phase is a chip index ``chip`` (0 to L-1, where L is the
code length) and a 32-bit fraction. An arm with offset ``d`` (in 2^-12 chip)
reads the chip at the prompt phase plus ``d x 2^20`` (early arms) or minus
it (late arms), modulo L. VE and VL use the very offset, E and L the
early-late offset. P, the data prompt and the noise arm use the prompt
phase. The pilot arms read the pilot code and the data prompt reads the
data code of the channel's code slot. A signal with one component uses the
same code for both.

Replica
~~~~~~~

A chip ``c`` is +1 or -1. For an arm whose phase fraction is ``f``:

* BPSK(1) and BPSK(10): ``r = c``;
* SinBOC(1,1): ``r = c`` when ``f[31]`` is 0, else ``-c``;
* CBOC: ``s1`` as for SinBOC(1,1), ``s6 = +1`` when ``(12 f) >> 32`` is even,
  else -1. The data prompt uses CBOC(+) ``r = c (19 s1 + 6 s6)`` and every
  pilot arm uses CBOC(-) ``r = c (19 s1 - 6 s6)``. With the SinBOC replica
  option set, CBOC channels use ``r = 19 c s1`` on every arm.

The noise arm uses the prompt replica multiplied by a pseudo-random chip
``p``. ``p`` is the output of a 15-stage maximal-length generator
(x^15 + x^14 + 1) that is seeded with ``channel + 1`` at a start and steps
once each time the prompt chip index changes.

Accumulation and dumps
~~~~~~~~~~~~~~~~~~~~~~

Each arm adds ``r I'`` and ``r Q'`` into 26-bit signed accumulators that
saturate. A blanked sample adds nothing and is counted. The dump of an
epoch holds the 14 accumulators, the blanked count, a saturation flag and
the words in force. It is written into the channel's holding register and
accumulation restarts with the next sample. A dump that finds the holding
register still full is an overrun: the new dump is dropped, counted in
``FLAGS[0]`` and flagged in the next record.

Records
-------

Records are little-endian. Word ``w`` of a record sits at byte ``4w``. Word
0 and word 1 are common to every record.

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
0      [3:0]      type: 1 dump, 2 measurement, 3 search
0      [11:4]     channel (search: search tag)
0      [19:12]    generation
0      [31:20]    flags
1      [15:0]     lost: the ring's ``LOST`` counter, low 16 bits, when the
                  record's burst was issued
1      [31:16]    sequence
=====  =========  ===========================================================

Dump record, 128 bytes
~~~~~~~~~~~~~~~~~~~~~~

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
0      [20]       update not written (stale generation or software loop)
0      [21]       saturation in this integration
0      [22]       overrun before this dump
0      [23]       software loop mode
0      [24]       phase lock
0      [25]       code lock
0      [26]       bit sync
0      [27]       secondary sync
0      [28]       stale host write since the last record
0      [29]       loop filters ran on this dump
1      [31:16]    dump count of the channel since its start, low 16 bits
2      [31:0]     sample of the epoch, bits 31:0
3      [15:0]     sample of the epoch, bits 47:32
3      [23:16]    primary epoch count after the epoch
3      [31:24]    secondary epoch count after the epoch
4      [15:0]     blanked samples
5-18              accumulators VE I, VE Q, E I, E Q, P I, P Q, L I, L Q,
                  VL I, VL Q, DP I, DP Q, N I, N Q, sign extended
19-31             loop fields (see the loop section)
=====  =========  ===========================================================

Measurement record, 64 bytes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  =========  ===========================================================
word   bits       field
=====  =========  ===========================================================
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
8      [31:0]     carrier increment in force
9      [31:0]     code increment in force
10     [31:0]     TIC sequence
11-15             zero
=====  =========  ===========================================================

Record writer
-------------

Each unit hands its records to the record writer, which stores them in an
on-chip buffer of 128 record slots of 128 bytes and writes them to memory.
No unit ever waits on the AXI4 master.

* A record for a disabled ring, a full ring or a full buffer is dropped.
  The ring's ``LOST`` counter is incremented, ``IRQ_STATUS[7]`` is set, and
  the ring's next published record carries the new count.
* A ring is full for a new record when its published and in-flight records
  leave no free entry behind ``RD_INDEX``.
* Each record is written as one INCR burst of ``REC_SIZE / 8`` beats. Up to
  eight bursts are outstanding. Records of one ring are issued in the order
  they were produced. Records of different rings may be issued in any
  order.
* ``WR_INDEX`` advances by one for each OKAY response, in issue order.
* An error response (SLVERR or DECERR) for a record of ring ``r`` stops
  ``WR_INDEX`` of ring ``r`` at the failed slot, clears ``CTRL[0]``, sets
  ``STATUS[0]``, ``ERROR[0]`` and ``IRQ_STATUS[6]``. The failed record, the
  records of ring ``r`` already in flight behind it and the records dropped
  while the ring is disabled are each added to ``LOST``. Writing ``CTRL[0]``
  to 1 clears ``STATUS[0]`` and resumes at ``WR_INDEX``.

Every record is therefore either published once or counted once in
``LOST``.

Reset
-----

``rst_n`` resets the whole block. While it is low and for the two clocks
after it rises, no port accepts a transfer (every ready is low) and
``m_axi_awvalid``, ``m_axi_wvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``
and ``irq_o`` are low. An AXI4-Lite transfer may start in the first cycle
in which the ready signals can rise and will complete normally.

A burst in flight is lost by a reset. AXI requires the master and its
interconnect to be reset together, so the integration must either reset
the memory port with the block, or quiesce the writer first: disable every
ring and wait until each ring's ``STATUS[1]`` (idle) is set before the
block alone is reset.

Error cases
-----------

==================================  ========================================================
case                                outcome
==================================  ========================================================
unmapped register address           SLVERR, no effect
late start                          SLVERR, no effect
arm while a commit is pending       SLVERR, no effect
stale slew or immediate write       SLVERR, ``FLAGS[2]``, flagged in the next dump record
immediate write in hardware mode    SLVERR, no effect
full ring or record buffer          record dropped, ``LOST`` incremented, interrupt
AXI error response                  ring stopped at the failed slot, records counted lost
sample slip                         slip counter, blanked zero or dropped sample, interrupt
accumulator saturation              saturated value, flag in the dump record and ``FLAGS[1]``
holding register overrun            newer dump dropped, ``FLAGS[0]``, flag in the next record
==================================  ========================================================
