Codes (svr_code)
----------------

``svr_code`` contains the code SRAM (16,384 words of 32 chips), the code slot
table, the secondary-code RAM, one Gold generator per engine, a spare
generator for the replica stream, and a chip window per channel and
component. A window is a ring of four 32-chip words tagged by their word
index in the code, refilled from the code SRAM for memory codes and from the
engine's generator for Gold codes.

=========================  ==================================================
file                       contents
=========================  ==================================================
``svr_code.sv``            top level, command loader, event registers, miss counter
``svr_code_chan.sv``       rings, pending prefetch and refill state of one channel
``svr_code_view.sv``       window presentation and miss check of one engine
``svr_code_lfsr.sv``       Gold generator of one engine and its six stream contexts
``svr_code_fetch.sv``      code SRAM port: engine request registers, arbitration, read pipeline
``svr_code_regs.sv``       register port and the slot-table RAM with its shared port
``svr_code_guard.sv``      in-use check of host writes
``svr_code_sec.sv``        secondary-code copies and their two read ports
``svr_code_replica.sv``    replica stream for the search engine
``svr_code_pkg.sv``        internal types and the generator step functions
=========================  ==================================================

===================  ================  ==========================================
store                size              notes
===================  ================  ==========================================
code SRAM            16,384 x 32       ``svr_ram_1p``, whole-word writes
slot table           1,536 x 32        ``svr_ram_1p`` with byte mask, also holds a
                                       readable copy of the secondary chips
secondary chips      2 x 512 x 32      ``svr_ram_2p``, one copy per read port
secondary lengths    128 x 8 flops     read by both ports in the same clock
windows              464 bits/channel  two rings and two pending words per component
generator contexts   about 930 bits    per engine, six streams
===================  ================  ==========================================

Windows
~~~~~~~

The windows of an engine are registered and presented in the slot clock of
each channel. In the clock before a window is presented, the view module
registers both the current ring and the prefetched words of the next slot,
together with a flag that is set when an event of that slot commits in this
clock or the last one. The flag picks one of the two registered views at the
output, so the switch after a committed event needs no wait for the channel
state, which follows one clock later. The next slot is the slot of the clock
before last, so its select comes from a register. An assertion checks the
event lag.

Each ring is steered by the reference chip, the chip one behind the prompt
chip of the last event. With ``R`` the word of the reference chip, a ring
holds words ``R - 1`` to ``R + 2`` modulo the number of words. The arms reach
at most one chip from the prompt, so this covers the word of the latest arm
and the one behind it, and the word of the earliest arm and the one beyond
it. When ``R`` moves on, the oldest slot is refetched with the next word of
the code. The word after the last word is word 0, and the last word is read
once per pass even when it is partial. When the last word holds a single
chip, the arms at that chip span three words, and the ring would need five
words to keep one on either side, so such lengths are refused when ``CODE``
is written. So are lengths below 128 chips, whose few words would appear
more than once in a ring. After a start or commit the chip
behind the prompt belongs to the old code, so ``R`` stays 0 until the prompt
leaves chip 0. The rings then hold words 0 and 1 from the prefetch, and words
2 and 3 follow.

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

The slot-table port serves the command loader, the replica stream, the
host and the generators, one read per clock. Reads for a command or a
prefetch go before the others, round-robin among themselves.

Commands and prefetch
~~~~~~~~~~~~~~~~~~~~~

A start or arm reads ``CODE`` and both SOURCE words of the slot (about 6
clocks, during which the command port is not ready) and loads the channel's
pending code. A start also stops the current code, because the correlator
does not correlate until the first epoch. Memory prefetches of words 0 and 1
have priority over refills on the SRAM port and take about 10 clocks.

A Gold prefetch reads four generator words from the slot table and then
runs the generator at two chips per clock. An arm prefetches words 0 and 1
in one job of about 40 clocks, and has at least its guard of 64 chips (512
clocks at the fastest code) before its commit. A start has only the lead of
64 samples (192 clocks), and three channels of one engine with Gold codes on
both components need six prefetches. Each would take 40 clocks, 240 in all,
so the first epoch could come before the third channel's prefetch. A start
therefore leaves the stream's generator context free, and its prefetch
writes word 0 in about 24 clocks and saves the generator state there. Word 1
follows from the saved state in about 17 clocks, after the word 0 of every
start of the engine. When the three channels of an engine start together,
a job already running belongs to one of them and is aborted by its start,
so the six word-0 jobs end within about 160 clocks of the first command, and
a single start waits at most for one job of 48 clocks. The
saved state becomes the current context at the commit, so the generator
neither rereads the slot nor runs through words 0 and 1 again. A word 1
still missing at the first epoch follows as an ordinary refill, well before
the arms reach chip 31, 248 clocks later at the fastest code.

Code SRAM port
~~~~~~~~~~~~~~

Every channel has a request register for one word. The channel fills it when
it is empty, prefetches first and pilot before data, and counts the word as
taken in that clock. No word is taken in the clock of a commit or command,
and these drop a request of the code they replace, because its word would be
discarded by its epoch anyway. Each engine has a request register of its own.
When it is empty the engine takes one of the registered requests of its three
channels, prefetches first and round-robin within each class, and the grant
empties the channel's register. The port takes one access per clock, in this
order of priority:

1. a host access or replica read that has waited 16 clocks;
2. engine registers holding a prefetch word, round-robin over engines;
3. engine registers holding a refill word, round-robin over engines;
4. replica reads;
5. host accesses.

An engine sends at most one word every two clocks, which is far above the
demand of its six streams. The read carries its channel as a one-hot engine
and slot. In the clock before the word leaves the read pipeline, every
channel registers a one-hot select of the ring or pending word it writes,
and every engine registers its own copy of the word, its index and epoch.
The channel then only checks the epoch before it writes. Read data reach a
ring four clocks after the grant at the port and at least six clocks after
the channel took the word.

Gold generators
~~~~~~~~~~~~~~~

The generator of an engine serves its three channels. It produces two chips
per clock and saves the register state of each current stream after every
word. Jobs are taken in this order of priority, round-robin within each
class:

1. word 0 of a start, from the slot table, saving the state after it;
2. word 1 of a start, from the saved state;
3. words 0 and 1 of an arm, from the slot table;
4. context loads of current streams after an arm's commit;
5. refills of current streams.

The job picked is registered and granted to its channel one clock later, so
the channel counts the word from flops and every job takes one clock more
than the figures above. A command or commit of the channel in the clock of
the pick makes the pick stale, and it is dropped without a grant. The
grant is a flop per slot, and the slot and stream of the picked and the
running job are kept one-hot, because they select among three descriptors
and six contexts. A finished word goes out with a registered one-hot
select per slot, as a fill of the code SRAM does.

After an arm's commit the generator reloads the stream's generator words
from the slot table and runs from chip 0 through words 0 and 1, which are
already in the ring, without writing them. A command or commit of the job's
channel aborts the job. A prefetched word that reaches the channel in the
clock of the commit is taken into the ring.

In-use check
~~~~~~~~~~~~

Every host write to the slot table, the secondary codes or the code memory
is checked before it is done (``svr_code_guard.sv``). A slot write compares
the slot with the current and pending slots of all channels, the command
being loaded and the replica slot in one clock, and commands and replica
requests are held off until the write is done. A write to a slot's
secondary words, ``PILOT_SEC`` or ``DATA_SEC`` also looks up the slot in
the mask of slots that ``svr_lock`` holds (``sec_held_i``). A code memory write scans
the channels one per clock through a registered AND-OR selected by a
one-hot shift register, because comparing the word with the 192 code ranges
at once would cost about 16,000 cells. A start must not wait behind the
scan, so commands are still taken during it,
and the code the loader hands to a channel is compared as it goes out. The
scan then waits for the loader to finish its command and for the replica
stream to know its source, compares the replica's range, and holds commands
and replica requests off until the write is done. The scan of the default
build adds about 52 clocks to a code memory write. It is skipped while no
channel, command or replica stream uses any code, as when the codes are
loaded after reset.

Secondary and replica ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each secondary read port has its own RAM copy, so it is never delayed. The
chip bit and the secondary length are selected one clock after the request
by registered copies of its fields, because the length is a 128-way mux. Host
reads of the secondary chips come from the copy in the slot-table RAM. The
replica port takes one request at a time and buffers eight beats. Memory
codes are read at low priority on the SRAM port, and Gold codes come from the
spare generator.

Window misses
~~~~~~~~~~~~~

``window_miss_o`` counts, per engine and clock, windows presented for a
running channel in which the word of the prompt chip, of the chip after it or
of the chip before it (except right after a commit) is absent in either ring.
It also counts commits with an incomplete prefetch, where word 1 of a Gold
component after a start is not required. Assertions fire on an empty window
word in the clock it is presented and on an incomplete commit, because the
budget above rules both out. The view checks a window one clock after it is
presented, on registered copies of its word tags, and the count is summed
over two pipeline stages, so ``window_miss_o`` counts a miss six clocks
after its window was presented.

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
``sec_held_i``         in   ``svr_sec_held_t``      secondary slots held by ``svr_lock``
``rep_req_*``          in   ``svr_replica_req_t``   replica request (slot, component)
``rep_*``              out  ``svr_replica_rsp_t``   replica beats of 32 chips from chip 0
``window_miss_o``      out  16 bits                 saturating count of missed window words
=====================  ===  ======================  ============================================

The parameter ``MissW`` sets the width of ``window_miss_o``. No ready is high
while ``rst_n`` is low or in the first clock after it rises.

Timing
~~~~~~

Before this work, ``make -C syn synth UNITS=code`` gave -778.3 ns of plain
slack, -52.0 ns register to register and -29.9 ns after fanout repair. The
paths of that run were not kept, and a new baseline run of the unchanged
unit ended inside ABC without a netlist, so the paths below were found by
reading the RTL. They are listed with what each crosses.

=====================================  ==============================================  =================================
path                                   crosses                                         what it costs
=====================================  ==============================================  =================================
event register to ``miss_q``           slot compare of 48 channels, commit and         64 adders of 7 bits in one chain,
                                       prefetch state, 16 view misses and 48 commit    long enough to explain the
                                       misses summed one after the other               -29.9 ns after repair
loader state to 48 channels            ``chan_load`` into the pending code, need       thousands of loads on one flop,
                                       bits, epochs and the generator resets of        the plain -778 ns, which repair
                                       every channel                                   buffers
code SRAM grant to ``ram_addr_q``      two 48-bit round-robin arbiters, a busy mask,   deep and wide, and every channel
                                       then a 48-way AND-OR of addresses formed in     on the grant net
                                       each channel (base plus word) after the grant
slot-table and code SRAM read data     the macro's 7.25 ns clock-to-output, then       2.7 ns left for that logic at
                                       field masks, generator decode or the host       the slow corner
                                       merge in the same clock
=====================================  ==============================================  =================================

We restructured the three logic paths:

* Each engine registers its view miss and a commit miss of its channels (an
  engine has one event per clock). The bits are counted in groups of four
  and the groups summed, each step behind a register.
* Each engine picks one word request of its three channels into a request
  register, and the port arbitrates between 16 registers, prefetches first.
  The address, destination and channel all come from flops, and the busy
  mask is gone, because an engine refills its register only once it is
  empty.
* The read data of the slot-table RAM and of the code SRAM go into a
  register before any logic. Table readers get their word one clock later,
  and a partial host write takes its merged word from the fill register.

The unit does not meet timing yet. ``make -C syn synth UNITS=code`` was run
once, on the first two changes. The registered read data, the priority of
command and prefetch reads on the slot-table port and the in-use check as
it now stands came later and were not in that run. It gave:

==========================  ==========  ==========
figure                      before      after
==========================  ==========  ==========
worst slack, plain          -778.3 ns   -1046.6 ns
register to register        -52.0 ns    -56.1 ns
worst slack, repaired       -29.9 ns    -35.0 ns
register to register,       not kept    -13.9 ns
repaired
failing endpoints, plain    42,058      49,740
cells                       not kept    744,023
==========================  ==========  ==========

The worst paths after the change cross:

* ``time_i`` and ``event_i`` to the window register of every engine (-35.0
  ns repaired, all of the 20 worst repaired paths). The slot after the
  current one and the commit of a late event are decoded from the ports in
  the same clock and select among four views of 392 bits. One select net of
  445 loads stays on a single ``o21ai_1`` after repair, with 29.7 ns of
  delay.
* The scan index of the in-use check to its registered mux (all of the 20
  worst plain register paths, -56.1 ns). The six index bits select 104 bits
  from 48 channels. Repair buffers this net, and it is not among the
  repaired failures.
* A channel's descriptor to its request, the engine's three-way arbiter and
  the grant back into the channel's word count (-13.9 ns repaired). The
  grant drives a node of 353 loads that repair leaves unbuffered.

We then made the changes these paths call for:

* The slot after the current one is the slot of the clock before last,
  which is registered once at the top. The view registers both the current
  and the prefetched view of that slot and a commit flag, and the flag
  picks one of the two at the output. Only the commit flag, a hit flag and
  the event chip are decoded from ``event_i`` in the clock it arrives, each
  straight into a flop.
* The one-hot select of the next slot and the commit flag are kept in four
  copies per engine, because synthesis merges identical flops even when
  they are kept. A select copy is a ring of three flops that turns with the
  slot, and the flag copies differ in polarity and reset value. A select
  bit gates about 200 of the 784 view bits of its channel, and a flag copy
  drives at most 196 of the 392 output muxes. The miss check moved one
  clock later, onto registered copies of the word tags.
* The in-use scan selects its channel by a 48-bit one-hot shift register,
  so every flop drives the AND gates of one channel's 104 bits and no index
  is decoded.
* Every channel registers its code SRAM request with its destination and
  epoch, and counts the word when it fills that register. The engine's
  three-way arbiter reads these flops, and its grant only empties the
  register. The generator registers the job it picks and grants the channel
  one clock later, and drops a pick whose channel took a command or commit
  in between.
* The secondary length, a 128-way mux of 8 bits, is selected by a
  registered copy of the request's code instead of by the port.
* Every channel has a load strobe and event flags of its own, registered
  from the loader's next state and from ``event_i``, instead of decoding
  the loader's channel and the engine's event slot. The strobe and the
  commit flag steer the whole pending and ring state of the channel.

The loader's descriptor and the code SRAM fill are broadcast to the 48
channels from flops, and we left them to fanout repair.

``make -C syn synth UNITS=code JOBS=1`` was run on the first five changes,
on the RTL before its formatting, two renames and a comment, none of which
changes logic. In that RTL the select copies were decoded from the
registered slot, two of them inverted and each pair with its own reset
value. It gave:

==========================  ============  ============
figure                      first         second
                            restructure   restructure
==========================  ============  ============
worst slack, plain          -1046.6 ns    -51.7 ns
register to register        -56.1 ns      -51.7 ns
worst slack, repaired       -35.0 ns      -21.7 ns
register to register,       -13.9 ns      -21.7 ns
repaired
failing endpoints, plain    49,740        52,899
failing endpoints,          not kept      21,824
repaired
cells                       744,023       770,694
==========================  ============  ============

No port path is among the worst any more. The 200 worst repaired endpoints
are all view registers of engine 0, reached from one select flop with 2,867
loads (22.7 ns). Synthesis merged the select copies of all 16 engines,
because every engine decoded the same registered slot, so each copy became
one set of flops for the whole unit, with inverters driving up to 3,063
loads. Repair leaves nets of this size unbuffered. The same holds, at
a smaller scale, for the fill data of the code SRAM (577 loads per bit) and
for the job slot of each generator (about 370 loads).

We then replaced the decoded select of every copy by the ring. It is
reloaded from the registered slot only in the clock after it was found out
of step, which happens only after reset, so every copy depends on its own
flops and cannot be merged. An assertion
checks that the rings stay in step from the third clock after reset. The
load strobes and event flags of the last change and these rings are not in
the run above. A second run of ``make -C syn synth UNITS=code JOBS=1`` on
the RTL with both gave -18.6 ns plain and register to register, with 41,980
failing endpoints, and -8.0 ns after repair, with 8,159, in 785,235 cells.
Its worst plain path runs from the job slot of a generator into a
channel's fetch word. Its worst repaired path runs from the destination of
the code SRAM fill through the channel decode, a node of 738 loads, into
the ring words of a channel.

We then removed the two nets behind these paths:

* The code SRAM read carries its channel as a one-hot engine and slot
  instead of a channel number. In the clock before the word leaves the
  read pipeline, each channel registers a one-hot select of the 12 words
  it can write (four ring words and two pending words per component), and
  each engine registers its own copy of the word with its index and epoch.
  A select bit gates the 41 bits of one ring word, and a chip bit of an
  engine copy reaches 3 channels instead of 48. The copies are loaded only
  when a word for their engine arrives, so each has logic of its own and
  synthesis cannot merge them. The replica stream and the host read a
  register of their own.
* The Gold generator registers its grant per slot in the clock of the
  pick, so a channel counts a granted word from a flop of its own. The
  slot and stream of the picked and of the running job are one-hot and
  select the descriptors, the generator's destination and the six stream
  contexts through AND-OR trees. A finished word is sent with a
  registered one-hot select per slot.

No latency changed, and ``e1_mixed`` gave the same counts of window
checks, starts, commits, refused writes, replica streams and host reads
before and after the change. ``make -C syn synth UNITS=code`` on this RTL
gave:

==========================  ============  ============
figure                      unchanged     this change
                            RTL
==========================  ============  ============
worst slack, plain          -18.518 ns    -6.689 ns
register to register        -18.518 ns    -6.689 ns
failing endpoints, plain    42,674        12,775
worst slack, repaired       not finished  -1.700 ns
failing endpoints,          not finished  632
repaired
cells                       772,816       793,399
==========================  ============  ============

The unchanged RTL was synthesized again for this comparison, and its
repaired run was stopped before it ended to free the machine for the
second run. Its worst plain path again ran from the slot of the
generator's picked job (``grant_slot_q``), a flop of 316 loads, through a
decode of 317 loads into the generator's ``last_chip_q``, and the
generators and the channels' fetch state held all of its 200 worst
endpoints.

After the change no path of the code SRAM fill or the Gold grant is among
the 200 worst plain endpoints. They are:

* the secondary length of a read port (-6.7 ns), a 128-way mux selected by
  the registered code of the request, whose bits drive 256 loads without
  a buffer in the plain netlist;
* ``ctx_pend_q`` of the generators (-4.7 ns), from ``loader_op_q`` (99
  loads) through a node of 234 loads and one of 78 loads, all unbuffered;
* the generator's finished word and its select per slot (-3.8 ns), whose
  paths the report does not list in detail.

After repair the worst paths (-1.7 ns) start at a channel's commit flag,
whose AND with the event flag drives 339 loads of the channel's state, and
run through the generator's abort of the job on that channel, a node of 83
loads, into the finished word, its select and ``ctx_pend_q``. Repair left
both nodes unbuffered. The next change is to feed the generator resets
from flops of their own, decoded from the event port beside the channel's
flags, and to register the abort ahead of the word's write enables. It was
not made or timed.

Verification
~~~~~~~~~~~~

``make -C dv/unit/code test`` loads every code through the register port,
runs behavioral prompt trackers on all channels and checks every presented
window word against reference chips. The codes are:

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
7     1,024   no      memory, a whole last word
====  ======  ======  ==================================================

The lengths are 0, 28, 22 and 31 modulo 32. Lengths of 1, 127, 129, 993 and
16,353 chips, and a write of one byte of the length, are written to a free
slot and must be refused and leave it unchanged. The C/A reference comes
from the phase-selector form of the GPS interface specification and is
checked against its first ten chips (1440 octal). The other Gold references
follow the definition in the specification.

The trackers advance at BPSK(1) or BPSK(10) rates, many with the full slew of
1/16 chip per sample. Every run opens with the worst start: the three
channels of engine 0 start on slot 5 with the minimum lead of 64 samples on
the last chip, so all three reach their first epoch one sample after the
start sample while six Gold prefetches are due. The trackers then issue
starts (most near the end of the code, so the first epoch comes soon), arms
that commit at the first epoch 64 chips after the arm, stops and restarts.
Each window is checked for word chips, indices, the presence of the prompt,
previous and next chips, the word beyond the earliest arm and the word
behind the latest, ``length`` and ``length_next``. The word beyond is not
required during the first 64 samples after a start on a Gold code. The
secondary ports are read with random requests every clock, replica streams
are taken with random backpressure, and the host reads and writes code SRAM
words with random strobes, slot registers and unmapped words while the
channels run.

Writes to codes in use are made two ways, each with data that differ from
the contents and must be refused. Before the channels start, a replica
stream of slot 0 is held stalled while its slot words, a secondary word and
two code memory words of its pilot are written, and the data component's
word and another slot are written and accepted. While the channels run, the
host writes a slot word, a secondary word or a code memory word of a channel
that tracks with nothing pending.

==========  =======  =================================================  =======  ===========================
run         engines  channels and codes                                 samples  result
==========  =======  =================================================  =======  ===========================
e4_mixed    4        all slots, mixed rates and slews                   200,000  pass, 249 starts, 33 commits
e1_mixed    1        all slots, mixed rates and slews                   100,000  pass, 66 starts, 2 commits
e4_memory   4        memory codes, BPSK(10) and full slew               100,000  pass, 144 starts, 30 commits
e4_lfsr     4        Gold codes, BPSK(10) and full slew                 100,000  pass, 146 starts, 21 commits
e16_long    16       10,230-chip codes from memory and Gold pairs,      40,000   pass, 86 starts, 8 commits
                     BPSK(10) and full slew on every channel
==========  =======  =================================================  =======  ===========================

The runs refused between 64 and 240 writes to codes in use and checked
between 49 and 241 replica streams and every clock of both secondary ports.
The longest host access took 97 clocks, in ``e16_long``.
``window_miss_o`` stayed at zero and no assertion fired. Only
``e16_long`` uses the 16-engine build, because the contention of all 48
channels on the SRAM port and the slot-table port is what it adds, and the
memory and Gold cases run on the 4-engine build. The testbench keeps its
engine loop rolled, which cut the largest generated C++ file of the
16-engine build from 17 MB to under 2 MB. ``time make -C dv/unit/code
test`` took 8.1 minutes of wall time and 6.5 minutes of user CPU, building
all three configurations once, on 2 threads of a loaded machine.

The tests of the three bugs fixed here were run against the unit as it was
before the fixes: the first epochs of the worst start came with incomplete
prefetches and fired the commit assertion, and every refused length and
every write to a code in use answered OKAY. Verilator ``-Wall``, slang and
Yosys ``read_slang`` with ``check -assert`` are clean on the unit
(``make -C dv/unit/code lint``). The runs on the SRAM macro models, the
correlator together with this unit, and any formal proof were not run.
