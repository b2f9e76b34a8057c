svr_code unit note
==================

``svr_code`` holds the spreading codes and hands each correlator engine the
chips its arms read. It contains the code SRAM (16,384 words of 32 chips),
the code slot table, the secondary-code RAM, one Gold generator per engine, a
spare generator for the replica port, and a chip window per channel and
component. A window is a ring of four 32-chip words tagged by their word
index in the code. The rings are refilled from the code SRAM for memory codes
and from the engine's generator for Gold codes.

Design
------

Files
~~~~~

=========================  ==================================================
file                       contents
=========================  ==================================================
``svr_code.sv``            top level, command loader, event registers, miss counter
``svr_code_chan.sv``       rings, pending prefetch and refill state of one channel
``svr_code_view.sv``       window presentation and miss check of one engine
``svr_code_lfsr.sv``       Gold generator of one engine and its six stream contexts
``svr_code_fetch.sv``      code SRAM port: arbitration and read pipeline
``svr_code_regs.sv``       register port and the slot-table RAM with its shared port
``svr_code_sec.sv``        secondary-code copies and their two read ports
``svr_code_replica.sv``    replica stream for the search engine
``svr_code_pkg.sv``        internal types and the generator step functions
=========================  ==================================================

Ports
~~~~~

Every struct is a type parameter whose default comes from ``svr_pkg``.

=====================  ===  ======================  ============================================
port                   dir  type                    meaning
=====================  ===  ======================  ============================================
``time_i``             in   ``svr_time_t``          sample index and slot of this clock
``reg_req_*``          in   ``svr_reg_req_t``       register access, full 20-bit byte address
``reg_rsp_*``          out  ``svr_reg_rsp_t``       register response, ``error`` is SLVERR
``cmd_*``              in   ``svr_chcmd_t``         channel commands from ``svr_ctx``
``event_i[e]``         in   ``svr_eng_event_t``     one per engine and clock from ``svr_corr``
``window_o[e]``        out  ``svr_window_t``        windows of the channel in the current slot
``sec_req_i[2]``       in   ``svr_sec_req_t``       secondary lookups, one per clock each
``sec_rsp_o[2]``       out  ``svr_sec_rsp_t``       answers two clocks after the request
``rep_req_*``          in   ``svr_replica_req_t``   replica request (slot, component)
``rep_*``              out  ``svr_replica_rsp_t``   replica beats of 32 chips from chip 0
``window_miss_o``      out  16 bits                 saturating count of missed window words
=====================  ===  ======================  ============================================

The parameter ``MissW`` sets the width of ``window_miss_o``. No ready is high
while ``rst_n`` is low or in the first clock after it rises.

Storage
~~~~~~~

===================  ================  ==========================================
store                size              notes
===================  ================  ==========================================
code SRAM            16,384 x 32       ``svr_ram_1p``, whole-word writes
slot table           1,536 x 32        ``svr_ram_1p`` with byte mask, also holds a
                                       readable copy of the secondary chips
secondary chips      2 x 512 x 32      ``svr_ram_2p``, one copy per read port
secondary lengths    128 x 8 flops     read by both ports in the same clock
windows              464 bits/channel  two rings and the two pending words per component
generator contexts   about 930 bits    per engine, six streams
===================  ================  ==========================================

Registers
---------

The unit answers three windows of the register map. An access to any other
address, or to an unlisted word of a slot, answers SLVERR and changes
nothing. Reserved bits read as zero. The RAM contents are undefined after
reset, so software writes every word of a slot before a channel uses it.

Code slot table
~~~~~~~~~~~~~~~

Slot ``s`` has its registers at ``0x5000 + 0x40 x s``. Each component has a
SOURCE word and four generator words. The generator words are used only when
SOURCE selects a Gold code.

==========  =================  ====  ==============================================
offset      name               acc   fields
==========  =================  ====  ==============================================
``0x00``    ``CODE``           RW    [13:0] length in chips, 0 means 16,384, [16] single component
``0x04``    ``PILOT_SEC``      RW    [7:0] pilot secondary length, 0 to 128
``0x08``    ``DATA_SEC``       RW    [7:0] data secondary length, 0 to 128
``0x10``    ``PILOT_SOURCE``   RW    [13:0] first code SRAM word, [16] Gold code
``0x14``    ``PILOT_A_TAPS``   RW    [13:0] feedback taps of register A
``0x18``    ``PILOT_A_INIT``   RW    [13:0] initial state of A, [29:16] short cycle of A
``0x1C``    ``PILOT_B_TAPS``   RW    [13:0] feedback taps of register B
``0x20``    ``PILOT_B_INIT``   RW    [13:0] initial state of B, [29:16] short cycle of B
``0x24``    ``DATA_SOURCE``    RW    as ``PILOT_SOURCE``
``0x28``    ``DATA_A_TAPS``    RW    as ``PILOT_A_TAPS``
``0x2C``    ``DATA_A_INIT``    RW    as ``PILOT_A_INIT``
``0x30``    ``DATA_B_TAPS``    RW    as ``PILOT_B_TAPS``
``0x34``    ``DATA_B_INIT``    RW    as ``PILOT_B_INIT``
==========  =================  ====  ==============================================

Offsets ``0x0C``, ``0x38`` and ``0x3C`` are unmapped. Both components share
the length in ``CODE``. With ``CODE[16]`` set the data arm reads the pilot
code and the data SOURCE and generator words are ignored. The flag does not
change the secondary codes, which are looked up by the component asked for.
A code must have at least 128 chips.

Secondary codes
~~~~~~~~~~~~~~~

The chips of slot ``s`` and component ``k`` (0 pilot, 1 data) sit at
``0x6000 + 0x20 x s + 0x10 x k``, four words per component. Secondary chip
``i`` is bit ``i mod 32`` of word ``i / 32``, and a set bit means -1.

Code memory
~~~~~~~~~~~

Word ``w`` of the code SRAM is at ``0x10000 + 4 x w`` and can be read and
written. Chip ``j`` of a memory code with first word ``B`` is bit ``j mod
32`` of word ``B + j / 32``, and a set bit means -1. The bits of the last word
beyond the code length are not used.

Gold codes
~~~~~~~~~~

Each register has 14 stages. Stage ``k`` is bit ``k - 1`` of its TAPS and INIT
fields. A register of ``n`` stages uses stages 1 to ``n`` and has stage ``n``
set in its taps. For chip ``j`` of a code of length ``L``:

1. At ``j = 0`` both registers hold their initial states.
2. A register with a nonzero short cycle ``C`` is reloaded with its initial
   state before every chip ``j`` that is a nonzero multiple of ``C``.
3. The output of a register is its highest tapped stage. A register whose
   taps are zero outputs 0.
4. The chip is the exclusive or of the two outputs, and 1 means -1.
5. Each register then shifts by one stage toward the higher stages. Stage 1
   takes the parity of the stages selected by the taps.
6. After chip ``L - 1`` both registers start again at step 1.

The GPS C/A code of PRN 1 is, for example, A with taps ``0x204`` and initial
state ``0x3FF`` (G1), and B with taps ``0x3A6`` and the G2 state whose stage
10 output equals the phase-selector sum of cells 2 and 6. A register that must
restart on its own, as the first register of the GPS L5 codes does after
8,190 chips, uses its short cycle.

Windows
-------

Timing
~~~~~~

``window_o[e]`` is registered. In the clock with ``time_i.slot == s`` it holds
the windows of channel ``3e + s`` for sample ``time_i.sample``. The
correlator registers it in that same clock.

The event of sample ``n`` in slot ``s`` must arrive one or two clocks after
the clock in which the window of that sample was presented. The correlator's
events arrive two clocks after. A committed event in sample ``n`` makes the
window presented for sample ``n + 1`` the new code. The view module selects
the prefetched words in the clock before that window is presented, so the
switch needs no wait for the channel state, which follows one clock later.
An assertion checks the event lag.

Contents
~~~~~~~~

Each ring word has ``valid``, its code word index and 32 chips, where bit
``k`` is chip ``32 x index + k``. The four words of a ring are in no
particular order. The data ring equals the pilot ring for a single-component
code. ``length`` is the current code length and ``length_next`` the length of
the pending start or commit, or the current length when nothing is pending.
Both use 0 for 16,384, so ``length - 1`` in 14-bit arithmetic is the last
chip.

Refill rule
~~~~~~~~~~~

We steer each ring by the reference chip, which is the chip one behind the
prompt chip of the last event. With ``R`` the word of the reference chip, a
ring holds words ``R - 1`` to ``R + 2`` modulo the number of words. The arms
reach at most one chip from the prompt, so this covers the word of the latest
arm and the one behind it, and the word of the earliest arm and the one beyond
it. When ``R`` moves on, the oldest slot is refetched with the next word of
the code. The word after the last word is word 0, and the last word
is read once per pass even when it is partial.

After a start or commit the prompt is at chip 0 and the chip behind it
belongs to the old code, so ``R`` stays 0 until the prompt leaves chip 0. The
rings then hold words 0 and 1 from the prefetch, and words 2 and 3 follow.

Budget
~~~~~~

The fastest code (BPSK(10) at 0.3125 chip per sample plus a slew of 1/16
chip) moves 0.375 chip per sample, so a word lasts 256 clocks. A word is
requested when ``R`` moves and is first needed 62 chips later, which is 496
clocks.

=========================  =====================================================
resource                   demand at the fastest code on every channel
=========================  =====================================================
code SRAM port             96 streams need 0.375 word per clock of 1
Gold generator             six streams need 0.75 chip per clock of 2
slot-table port            about 10 reads per start or commit
=========================  =====================================================

Commands and prefetch
~~~~~~~~~~~~~~~~~~~~~

``CmdStart`` and ``CmdArm`` read ``CODE`` and both SOURCE words of the slot
(about 6 clocks, during which ``cmd_ready_o`` is low) and load the channel's
pending code. ``CmdStop`` releases the channel at once. Other operations are
accepted and ignored. A start also stops the current code, because the
correlator does not correlate until the first epoch. A second start or arm
replaces the pending code, and words still in flight for the old one are
dropped.

The pending code's words 0 and 1 of both components are prefetched. Memory
prefetches have priority over refills on the SRAM port and take about 10
clocks. A Gold prefetch reads four generator words and runs 64 chips, about
40 clocks per component. An arm has at least 615 clocks before its commit.
A start has at least 192 clocks before its first epoch, which covers two
channels of one engine with Gold codes on both components started together.
A commit whose prefetch is not complete still switches codes, counts a miss,
and refetches the missing words as ordinary refills.

Code SRAM port
~~~~~~~~~~~~~~

One access per clock, in this order of priority:

1. a host access or replica read that has waited 16 clocks;
2. prefetch words, round-robin over channels;
3. refill words, round-robin over channels, pilot before data;
4. replica reads;
5. host accesses.

A channel granted in one clock sits out the next, because its word count is
updated one clock after the grant. A host write with partial strobes reads
the word and writes the merged value. Read data reach a ring five clocks
after the grant.

Gold generators
~~~~~~~~~~~~~~~

The generator of an engine serves its three channels. It produces two chips
per clock and saves the register state of each current stream after every
word. After a commit it reloads the stream's generator words from the slot
table and runs from chip 0. Words 0 and 1 are already in the ring from the
prefetch, so it runs through them without writing. Prefetch jobs come first,
then context loads, then refills, round-robin within each class. A command or
commit of the job's channel aborts the job.

Secondary and replica ports
---------------------------

A secondary request in clock ``t`` is answered in clock ``t + 2`` with the
chip and the component's secondary length. Each port has its own RAM copy,
so it is never delayed. Host reads of the secondary chips come from the copy
in the slot-table RAM.

The replica port takes one request at a time. It reads ``CODE`` and the
SOURCE words, applies the single-component flag, and streams ``ceil(L / 32)``
beats from chip 0. ``count`` is 32 except in the last beat, which has ``last``
set. Memory codes are read at low priority on the SRAM port and Gold codes
come from the spare generator. Eight beats are buffered.

Window misses
-------------

``window_miss_o`` counts, per engine and clock, windows presented for a
running channel in which the word of the prompt chip, of the chip after it or
of the chip before it (except right after a commit) is absent in either ring.
It also counts commits with an incomplete prefetch. An assertion fires on any
miss, because the budget above rules them out.

Rules
-----

* The slot table is read when a command reaches the unit, and a Gold stream
  reads its generator words again after its commit. Software must not change
  a slot that a running channel, a pending start or commit, or the replica
  port uses. The code seen by such a channel is otherwise undefined.
* Each register of a Gold pair has its own short cycle. A single short
  cycle that reloads both registers cannot describe the GPS L5 codes, whose
  second register runs on.
* The output stage of a register is its highest tapped stage, so no stage
  count is stored.
* Codes are 128 to 16,384 chips long.
* A secondary length above 128 is stored as written and is not checked.

Verification
------------

The unit testbench ``dv/unit/code`` loads every code through the register
port, runs behavioral prompt trackers on all channels and checks every
presented window word against reference chips. It uses these codes:

====  ======  ======  ==================================================
slot  length  single  pilot and data
====  ======  ======  ==================================================
0     1,023   no      memory, random chips
1     4,092   no      memory, random chips
2     10,230  no      memory, random chips
3     1,023   yes     Gold pair for GPS C/A PRN 1
4     10,230  no      13-stage Gold pair, A short-cycled at 8,190, and memory
5     10,230  no      two 14-stage Gold pairs, B short-cycled at 5,001 in data
6     16,384  yes     memory (length written as 0)
7     993     no      memory, one chip in the last word
====  ======  ======  ==================================================

The C/A reference comes from the phase-selector form of the GPS interface
specification and is checked against its first ten chips (1440 octal). The
other Gold references follow the definition above.

The trackers advance at BPSK(1) or BPSK(10) rates, many with the full slew of
1/16 chip per sample. They issue starts (most near the end of the code, so
the first epoch comes soon), arms that commit at the first epoch 64 chips
after the arm, stops and restarts. Each window is checked for word chips,
indices, the presence of the prompt, previous and next chips, ``length`` and
``length_next``. The secondary ports are read with random requests every
clock, replica streams are taken with random backpressure, and the host
reads and writes code SRAM words with random strobes, slot registers and
unmapped words while the channels run.

The margin of the refill rule (one word beyond the earliest arm and one
behind the latest) is checked on every window as well, except near the
wrap of a code whose last word holds a single chip. There the arms can span
three words at once and four ring words cannot hold the margin on both sides
(see the known issues). Such windows are counted and printed instead.

The testbench also checks every register read against the values written,
reserved bits, byte strobes on slot registers and code SRAM words, and SLVERR
for unmapped words.

Results
~~~~~~~

The runs below are the targets of ``dv/unit/code/Makefile`` (``make -C
dv/unit/code lint test``), on behavioral RAM models.

==========  =======  ====================================  =======  ==============================
run         engines  channels and codes                    samples  result
==========  =======  ====================================  =======  ==============================
e4_mixed    4        all slots, mixed rates and slews      200,000  pass, 236 starts, 47 commits
e1_mixed    1        all slots, mixed rates and slews      100,000  pass, 54 starts, 2 commits
e16_memory  16       memory codes, BPSK(10) and full slew  60,000   pass, 130 starts, 46 commits
e16_lfsr    16       Gold codes, BPSK(10) and full slew    60,000   pass, 127 starts, 44 commits
==========  =======  ====================================  =======  ==============================

Each run also checked between 70 and 270 replica streams and every clock of
both secondary ports. The longest host access took 40 clocks, in
``e16_memory``. The whole target takes about 11 minutes on 4 threads, most
of it compiling the 16-engine build.

``window_miss_o`` stayed at zero in every run. Verilator ``-Wall`` (with the
package's unused constants waived), slang and Yosys ``read_slang`` with
``check -assert`` are clean on the default build. Verilator ``-Wall`` is also
clean on ``SvrCfgSmall`` and ``SvrCfgLayout``. Two planted faults, each on a
copy of the RTL, were caught: a view that ignores an event of the present
clock (wrong length and missing word 0 after a commit) and a short cycle one
chip late (replica chips wrong from chip 8,190).

The ``e1_mixed`` run also passes on the SRAM macro models (``MACROS=1``).
Not run: the other runs on the macro models, synthesis and timing, the
correlator together with this unit, and any formal proof.

Known issues
------------

* Three channels of one engine with Gold codes on both components, started
  together with their start samples at the minimum lead and start chips just
  before the end of the code, can reach their first epoch before the third
  prefetch is done (about 240 clocks against 192). The commit then counts a
  miss and the missing words are refetched. No test covers this case.
* For a code whose last word holds a single chip (length 1 modulo 32), the
  ring holds every word the arms read but not the margin word beyond
  the earliest arm at the last chip, and for a few clocks after the wrap. No
  standard code length has this geometry.
* A slot changed while a channel or the replica port uses it gives an
  undefined code. Nothing detects it.
