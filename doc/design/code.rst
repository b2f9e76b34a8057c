Codes (svr_code)
----------------

``svr_code`` is a word server. It contains the code SRAM (16,384 words of 32
chips), the code slot table, the secondary-code RAM, an assignment RAM with
two entries per channel, one Gold generator per engine and a spare
generator for the replica stream. The chip windows live in the correlator
engines, which ask for the words their arms will read. A start or arm copies
its slot into the channel's assignment, so a request is always served
against the code it was made for. Which entry is current and which are live
is kept by the engines with their channels' state and sent with their word
requests, so the unit holds no per-channel state outside its RAMs.

=========================  ======================================================
file                       contents
=========================  ======================================================
``svr_code.sv``            top level, returned words, miss counter
``svr_code_loader.sv``     command loader and the in-use scan of the engines' entries
``svr_code_lookup.sv``     request arbitration, credits, assignment and stream
                           context RAMs, the serve, wait or drop decision
``svr_code_gold.sv``       Gold generator of one engine
``svr_code_fetch.sv``      code SRAM port: engine read queue, replica and host
``svr_code_regs.sv``       register port and the slot-table RAM with its shared port
``svr_code_guard.sv``      in-use check of host writes
``svr_code_sec.sv``        secondary chips and lengths, one read port
``svr_code_replica.sv``    replica stream for the search engine
``svr_code_pkg.sv``        internal types and the generator step functions
=========================  ======================================================

Storage
~~~~~~~

======================  =================  ===========================================
store                   size               notes
======================  =================  ===========================================
code SRAM               16,384 x 32        two ``svr_ram_1p`` banks of 8,192 words,
                                           whole-word writes
slot table              1,536 x 32         ``svr_ram_1p`` with byte mask, also holds a
                                           readable copy of the secondary chips
secondary chips         512 x 32           ``svr_ram_2p``, one per reader
secondary lengths       128 x 8            flops with a decoded read select
assignment rows         48 x 470           ``svr_ram_1p`` with bit mask, one row per
                                           channel: two entries of 231 bits and the
                                           latest stamp
stream contexts         96 x 146           ``svr_ram_2p`` with a mask per entry, one
                                           row per channel and component
channel entry state     15 bits/channel    current bit, two live bits and two slots,
                                           in the engine's window state
generator               about 580 flops    per engine: one waiting job, its start
                                           plan, the running word and the last
                                           context written
job copies              4 x 195 flops      one decided job per group of four
                                           generators
slot memory map         64 x 40 flops      last word, single flag and both sources of
                                           every slot, for the in-use check
======================  =================  ===========================================

An entry holds the stamp, slot, length and single flag, and per component
the source and the decoded generator words, so a Gold word never reads the
slot table. A stream context holds the two register states, their
short-cycle counts, the next word index and the stamp it was made under.

Command loader
~~~~~~~~~~~~~~

A start or arm reads ``CODE`` and both SOURCE words, then the four generator
words of each Gold component, on the slot-table port, where the loader goes
before the replica stream and the host. Beside them it reads the channel's
assignment row for the latest stamp. The entry is chosen in the first clock
after the last read in which the channel is at stage 0 of its engine, where
the engine shows the channel's current bit. That costs up to two clocks. A
commit falls only in the channel's stage-2 clock, so the bit the choice reads
holds until the engine takes the notice. In the clock of the choice the
engine's armed notice is asserted and the new entry and latest stamp go to
the lookup under a bit mask of that entry. Both entry fields of the write
data carry the new entry, so only the mask depends on the choice.

The RAM write lands one clock after the choice. The engine's event reaches
the choice late in the clock, and the bit-mask pins of the SRAM macros need
about 4 ns of setup, so the mask is registered first. A lookup whose row was
read in the two clocks before the write is decided against the new live
bits, so a request under the old stamp of the rewritten entry can still be
served from the old code then. The engine drops such a word by its stamp.
An engine request made on the notice reaches the RAM in the clock after the
write. A start or arm takes 8 to 10 clocks with memory codes and 19 to 21
clocks with two Gold components.

Channel entry state
~~~~~~~~~~~~~~~~~~~

Each engine keeps the entry state of its channels in their window state,
which travels around the engine's ring of three registers with the rest of
the channel. It holds the current bit, a live bit and the code slot of each
entry. The window updates it in the channel's stage-2 clock:

* a commit or first epoch flips the current bit and clears the live bit of
  the entry it leaves;
* a start or stop clears both live bits;
* the armed notice sets the live bit and slot of the entry that is not
  current, which is the entry the loader wrote.

The engine sends two views of this state with its request port, and the
request's own fields stay stable while the state changes under them:

* the live bits of the channel that the request head names, taken from the
  stage that holds the channel, after this clock's commit, start or stop;
* the whole state of the channel at stage 0, which steps through the three
  slots one clock each.

The lookup takes the first, the loader's choice and the in-use scan the
second. A start now releases the current entry when the engine applies the
command, not when the loader writes the new entry, and a stop when the
engine applies it. svr_ctx sends both to the engine before svr_code, so the
only change is that requests under the old stamp are dropped a few clocks
earlier.

The hazards against the engines' commits are these:

* A commit in the clock before a lookup's decision is seen by the
  decision, because the live bits are taken in step 3 after that clock's
  commit. A commit in the decision clock is not seen, so a request under
  the stamp the commit retires can still be served when it is accepted at
  most one clock after the commit reached the unit. The engine drops that
  word by its stamp. A request under the committed pending stamp is served
  in every case, because the commit never clears the entry it makes
  current. Unit case ``e1_w7_lookup_commit`` takes requests under both
  stamps from one clock before to three clocks after the unit sees the
  commit and checks each outcome.
* A commit in the channel's stage-2 clock before the choice has already
  moved the current bit that the choice reads. The engine takes the notice
  in the channel's next stage-2 clock and marks the entry that was not
  current before that clock's commit, which is the entry the loader wrote.
  A commit in that same clock would commit the entry the notice replaces,
  and the engine's commit guard rules it out (assertion
  ``a_notice_apart`` of the window). Unit cases ``e1_w6_rearm_commit``
  (arm) and ``e1_w8_start_commit`` (start) have the engine model take the
  command 7 clocks late and commit the channel's pending arm 0 to 8 clocks
  after the unit takes the command.

Lookup
~~~~~~

An engine is eligible when its request is valid, it holds a credit, no
lookup of its own is in flight, it is not parked, its generator has room
for a job and the read queue has room for every lookup in flight. Two
round-robin arbiters over the engines pick one request per clock, the one of
pending-bank heads first. The pipeline is:

1. grant, credit taken, channel number formed;
2. assignment row read;
3. row registered, because the macros' data arrive late, the stream
   context row read, and the head's live bits taken from the engine's
   request port;
4. stamp compare against the two live entries and the wait test against
   the latest stamp, with the component of each entry picked;
5. ``word_req_ready_o`` for a served or dropped request, the credit handed
   back if nothing was served, and the entry selected from registers into
   the memory address or into the Gold job of the engine's group of four
   generators;
6. the read queued or the job loaded.

The head of an engine's queue stays where it is until step 5, so the lookup
reads the request from the port until then. An engine's next lookup can
start in step 6 of the one before, unless that one loads a Gold job. A
request that waits parks its engine for 15 clocks. The loader takes the
assignment RAM in the clock after it asks, and no lookup starts in the
clock it asks.

The decision registers the stamp match, so the entry select of step 5
starts from a register. It is kept as two registers, one for the memory
address and one for the job, which differ in logic and so are not merged.
The row register of step 3 and the context register of step 4 load in
every clock with no enable, because the data arrive late and a wide enable
would need a buffer tree of its own. A job copy loads for every lookup of
its group, whatever the outcome, and the distinct enables keep synthesis
from merging the four copies into one register that drives 16 generators.

Memory reads enter an 8-deep queue in front of the code SRAM port. The port
takes one access per clock, and a host access or replica read that has
waited 16 clocks goes first. The SRAM is built as two banks of one macro
each, selected by the top address bit. Both banks' outputs are registered
in every clock with no logic in front of the registers, because a macro's
data arrive about 9.4 ns after the clock at the slow corner. The bank is
picked behind the registers, and an engine's word moves into its output
register in the next clock. The replica stream and the host take their
reads from the same registers, which hold a read for one clock. A memory
word takes as many clocks as it did with one read register behind a
single wrapper.

Gold generators
~~~~~~~~~~~~~~~

A generator holds one waiting job and runs one word at a time at two chips
per clock, 16 clocks for a whole word and 19 with its start and finish. The
start is planned a clock ahead: the job is checked against the stream
context read with the request, and the start state is registered. Word 0
starts from the initial states, the stream's next word continues from the
context, and any other word is a miss, which gives the credit back. A plan
is good once the job and the generator's last context have held for a
clock. That costs a clock only for a job that finds the generator idle,
because a job waiting behind a running word is planned during the word's
finish. The replica stream steps its generator with the same two-chip
function. The generator writes the context back through a round-robin
port of the context RAM and keeps a copy of the last context it wrote. A
job for the same stream as the word before takes that copy, because the
job's own read can be older than the write. Every other job was read after
the last write of its stream, since its lookup starts only once the job
before it has left the waiting register.

A finished word waits for a clock in which the code SRAM sends its engine
no word, at most two clocks, because the engine holds two credits. The
extra read register of the SRAM does not change this bound.

Budget
~~~~~~

The fastest code that the correlator's code rate rule allows (0.375 chip a
sample plus a slew of 1/16 chip) moves 0.4375 chip per sample, so a chip
lasts about 6.9 clocks and a word about 219. An engine asks for word
``k + 2`` when its earliest arm enters word ``k``, and that word is first
read at least 34 chips later (at the wrap of a code whose last word holds
2 chips), which is about 233 clocks.

=================================  ==================================  ===========
demand                             service                             clocks
=================================  ==================================  ===========
current words, 96 memory streams   96 words every 219 clocks, about    96 of 219
                                   0.44 word per clock on the SRAM
                                   port of 1
current words, 6 Gold streams of   6 x 19 clocks every 219 clocks      114 of 219
an engine
start or arm, memory, one engine   4 words through lookup and port     about 41
start, three channels of one       12 words on one generator, word 0   230
engine, Gold in both components    of every component first
arm, three channels of one         12 pending words by 658 clocks and  572 of 658
engine, Gold in both components    6 current words every 219
arms of all 48 channels, memory    192 pending words, one lookup per   about 291
                                   clock, plus the current words
=================================  ==================================  ===========

The SRAM read register and step 6 of the lookup delay every memory word by
two clocks, which the memory rows of the table do not yet include. The
lead of 34 chips (about 233 clocks) is still met. With all 96 current words
asked for at once, the last waits about 96 clocks for the port and is
returned about 11 clocks after that, plus the two clocks above. That is
about 109 clocks in all, so more than half of the lead is spare.

The commit guard G is the time from arming to the earliest epoch that may
commit. Its worst case is the three-channel Gold arm of the table, whose
words 1 need 572 of the 658 clocks before they are read at the fastest
code. Its words 0 need about 342 of the 439 clocks before they are read.
Gold words do not pass through the SRAM read register.
The job's own clock in step 6 and the start plan add at most two clocks to
a Gold word that finds its generator idle, which the figures do not yet
include.
``CommitGuardChips`` = 64 (about 439 clocks) therefore holds with about 86
clocks to spare before words 1 and about 97 before words 0, and two chips
per clock are enough. The start lead
``StartLead`` = 64 samples gives the first epoch 192 clocks after the start
is taken, and the three-channel Gold start fits only because the third
command is taken 38 to 42 clocks after the first and an engine asks for
word 0 of each component of a channel before its word 1. Word 1 is first read 31 chips
after the first epoch, about 213 clocks later.

Secondary and replica ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each secondary reader has its own chip RAM, so it is never delayed. The
chip RAM is read in the request clock, and the chip bit is selected one
clock later. The lengths are 128 flops of 8 bits shared by the readers. Each
reader registers the slot and component of its request, decodes the copy
into eight and sixteen select lines, and reads the length through an
AND-OR select into a register, which is the answer. The request port drives
only the chip RAM's address and the read compare of its write buffer. A
read mux tree with the registered code as its select would load each bit of
the copy with up to 512 selects, which was the worst path before repair. A
length that was never written reads as whatever the flops hold, as every
other slot-table word does.

The request cannot be registered in front of the chip RAM as well. The
macro's data arrive about 6.5 ns after the clock at the slow corner, so a
registered address would move the answer to the third clock, while
``svr_lock`` takes it in the second.

Host reads of the secondary chips come from the copy in the
slot-table RAM. The replica port takes one request at a time
and buffers eight beats. Memory codes are read at low priority on the SRAM
port, and Gold codes come from the spare generator.

In-use check
~~~~~~~~~~~~

Every host write to the slot table, the secondary codes or the code memory
is checked before it is done. The check holds commands and replica requests
off, lets a start or arm already being taken finish until its engine shows
the new entry, and then watches the stage-0 state of every engine for six
clocks. In each clock every engine's entry named by the scan step's parity
is compared with the slot written, or its slot is looked up in a 64-bit map
of the slots whose memory code holds the word written. Six clocks of
alternating entries over three slots cover all six entries. The map comes from
the copy of every slot's memory components, which the guard keeps from the
slot-table writes as they are done. A slot in use cannot be written, so the
copy of a slot in use matches what its channels copied. The replica stream
is checked beside the scan, against its component once it has read
``CODE`` and against both before. The check takes 13 clocks with nothing
to wait for.

Ports
~~~~~

Every struct is a type parameter whose default comes from ``svr_pkg``.

========================  ===  ======================  ============================================
port                      dir  type                    meaning
========================  ===  ======================  ============================================
``reg_req_*``             in   ``svr_reg_req_t``       register access, full 20-bit byte address
``reg_rsp_*``             out  ``svr_reg_rsp_t``       register response, ``error`` is SLVERR
``cmd_*``                 in   ``svr_chcmd_t``         channel commands from ``svr_ctx``
``event_i[e]``            in   ``svr_eng_event_t``     one per engine and clock from ``svr_corr``
``word_req_*[e]``         in   ``svr_word_tag_t``      word requests of engine ``e``
``word_valid_o[e]``,      out  ``svr_word_t``          returned words
``word_o[e]``
``word_credit_i[e]``      in   bit                     landing entry freed
``armed_*[e]``            out  ``svr_code_armed_t``    pending assignment written
``sec_req_i``             in   ``svr_sec_req_t``       secondary lookup of ``svr_lock``
``sec_rsp_o``             out  ``svr_sec_rsp_t``       answer two clocks after the request
``sec_held_i``            in   ``svr_sec_held_t``      secondary slots held by ``svr_lock``
``rep_req_*``             in   ``svr_replica_req_t``   replica request (slot, component)
``rep_*``                 out  ``svr_replica_rsp_t``   replica beats of 32 chips from chip 0
``gold_miss_o``           out  16 bits                 saturating count of Gold misses
========================  ===  ======================  ============================================

The parameter ``MissW`` sets the width of ``gold_miss_o``. No ready is high
while ``rst_n`` is low or in the first clock after it rises.

Timing and area
~~~~~~~~~~~~~~~

We timed the unit at the slow corner (10.182 ns) with ``make -C syn synth
UNITS=code`` on ``24f8395``, and its RTL has not changed since. ``plain`` is
the mapped netlist, and ``repaired`` is the same netlist after
``remove_buffers`` and ``repair_design`` without placement. The cells are
counted after the repair, without the SRAM macros.

================  ================================
figure            value
================  ================================
plain slack       +0.358 ns, no failing endpoint
repaired slack    -4.399 ns, 605 failing endpoints
cells             89,334 (guide 100,000)
cell area         1,718,995 um2
flops             19,076
SRAM macros       18
================  ================================

The worst plain path runs from a code SRAM macro into the fetch read
register (``u_fetch.read_q``), which has no logic in front of it. Three
structures keep other paths short:

* The in-use guard's word goes down a chain of two more registers, and each
  copy serves a third of the slots, so no single register drives the compare
  with the memory of all 128 components. The compare needs its result only
  once the check has settled.
* An engine stays busy through its Gold job load, so the load strobe does
  not reach the lookup's credit count.
* The two-port RAM takes its bypass word only on a read hit, so the read
  enable of the stream contexts drives only the macros and the group flags.

The unit is within its guide and misses the clock by 4.399 ns after repair.
The worst repaired paths run from the lookup's step-2 request, the context
read address, through the wrapper's compare with its buffered write address
into the bit mask of the context macros (146 endpoints). The read hit and
the commit select each drive about 150 loads there, and ``repair_design``
leaves them unbuffered. Next come the waiting-job registers of the Gold
generators at -4.394 ns (54 endpoints). The repaired figure is only an
estimate, because ``repair_design`` without placement leaves nets of 150 to
600 loads unbuffered. The repair of the layout flow after placement
(``make pnr``) gives the real figure.

These steps are still open:

* give the stream contexts a one-port RAM written only in clocks the lookup
  leaves free, or register the read address compare of the two-port wrapper
  in front of the macros, which is the worst path after repair;
* find which units of logic carry the cells, since the netlist is flattened
  and the count per module has not been taken.

Verification
~~~~~~~~~~~~

``make -C dv/unit/code test`` loads every code through the register port and
runs a behavioral model of the engines against the unit. The model tracks
the prompt of every channel, asks for word ``k + 2`` when the earliest arm
enters word ``k`` and for words 0 and 1 of each component when an armed
notice arrives (word 0 of each component first), returns credits in the
channel's next slot clock and drops words whose stamp is neither current
nor pending. It checks:

* every returned word against an outstanding request with the same tag,
  and its chips against the reference chips of the slot its stamp was armed
  with (memory words and the Gold recurrence of the specification);
* that no word is taken more than 4 clocks after its stamp went stale,
  which covers the two clocks of event delay and the decision clock;
* that every chip the arms read (the prompt chip and one chip on either
  side) is in the current window, on every sample of every tracking
  channel;
* the stamp sequence and the length and single flag of every armed notice;
* the landing buffer and the request queue against ``LandingWords`` and
  ``WordQueueDepth``, and ``gold_miss_o`` against the misses it forced.

The codes are:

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

The C/A reference comes from the phase-selector form of the GPS interface
specification and is checked against its first ten chips (1440 octal). The
register, length refusal, replica, secondary port and in-use checks of the
window unit are kept: refused lengths and partial length writes, writes to
a slot and to memory words that a stalled replica stream reads, writes to
the secondary codes of a slot that ``svr_lock`` holds, and writes to the
codes of tracking channels while host traffic, replica streams and random
secondary reads run.

The random runs start the three channels of engine 0 on Gold pairs at the
minimum lead on their last chip, and then arm, restart and stop random
channels. The named cases are:

=======================  ==========================================================
case                     what it does
=======================  ==========================================================
``e1_w2_credit``         a start on an idle engine (four words back to back), then
                         Gold starts of the other two channels while the generator
                         is busy
``e1_w3_gold_arm``       a Gold start of three channels at the minimum lead, then
                         all three re-armed on consecutive commands, the first
                         exactly the guard ahead of its epoch
``e1_w4_staging``        a request under the next stamp is queued before the arm
                         and held 60 clocks, the arm is held off 20 more clocks,
                         and the request is then served from the new code, while
                         writes to the slots and memory of both codes are refused
``e2_w5_stale_gold``     after a Gold-to-Gold commit, requests of the old code
                         for words 0 and 9 must never be served, and a request for
                         a word that is not its stream's next must count one miss
``e1_w6_rearm_commit``   channel 0 has a memory-code arm pending and is re-armed
                         on another memory code, while the engine model takes the
                         re-arm 7 clocks late and commits the first arm at its
                         epoch, which reaches the unit 0 to 8 clocks after the
                         re-arm is taken (one trial per offset)
``e1_w7_lookup_commit``  requests of channel 0 under its current and its pending
                         stamp are accepted from 1 clock before to 3 clocks after
                         its commit reaches the unit, the first of each pair at
                         the offset and the other 5 clocks behind it. A pending
                         request must be served, and an old one served exactly
                         when accepted at most 1 clock after the commit
``e1_w8_start_commit``   as ``e1_w6_rearm_commit``, with a restart in place of
                         the re-arm
``e16_arm_all``          all 48 channels tracking at BPSK(10) with full slew, then
                         re-armed on consecutive commands
=======================  ==========================================================

A copy of the unit in which stale requests are served instead of dropped
fails ``e2_w5_stale_gold`` (the old code's word 0 is served 96 clocks after
its stamp went stale, and three misses are counted for one). That copy
was run before the SRAM read register and the job copies were added, and
not since.
The unit as it was before the entry was chosen in the write clock fails
``e1_w6_rearm_commit`` at offset 8, where word 2 of the committed code is
never served. A copy whose lookup takes the live bits from their registers
instead of their next state, so a clock late, fails
``e1_w7_lookup_commit``: a request under the old stamp accepted 2 clocks
after the commit is served.

=======================  =======  =================================  =======  ==========================================
run                      engines  codes and rates                    samples  result
=======================  =======  =================================  =======  ==========================================
``e4_mixed``             4        all slots, mixed rates             200,000  pass, 218 starts, 30 commits, 24,349 words
``e1_mixed``             1        all slots, mixed rates             100,000  pass, 65 starts, 2,345 words
``e4_memory``            4        memory, BPSK(10), full slew        100,000  pass, 124 starts, 31 commits
``e4_lfsr``              4        Gold, BPSK(10), full slew          100,000  pass, 117 starts, 24 commits
``e16_long``             16       10,230 chips, BPSK(10), full slew  40,000   pass, 81 starts, 22,124 words
``e1_w2_credit``         1        slots 1 and 5                      20,000   pass
``e1_w3_gold_arm``       1        slot 5                             40,000   pass, 3 commits
``e1_w4_staging``        1        slots 1 and 2                      30,000   pass, 1 commit
``e2_w5_stale_gold``     2        slot 5                             40,000   pass, 1 commit, 1 Gold miss
``e1_w6_rearm_commit``   1        slots 0 and 7                      40,000   pass, 18 commits, offsets 0 to 8
``e1_w7_lookup_commit``  1        slots 0 and 7                      50,000   pass, 10 commits, offsets -1 to 3
``e1_w8_start_commit``   1        slots 0 and 7                      50,000   pass, 10 commits, offsets 0 to 8
``e16_arm_all``          16       1,023 and 1,024 chips, BPSK(10)    40,000   pass, 48 starts, 45 commits
=======================  =======  =================================  =======  ==========================================

Every row is from the RTL with the entry state in the engines
(``make -C dv/unit/code test``, 14 passed with the lint). The engine model
keeps the entry state as the window does, changes it in the clock the unit
sees a commit, a notice or the engine's command, and sends it with the
requests. It checks that every notice arrives in the channel's stage-0 clock
and carries the slot's code slot.

No window miss, no stale word and no assertion occurred in these runs. The
deepest request queue was 13 entries (``e1_w3_gold_arm``), and every engine
held at most two words. The runs refused between 10 and 250 writes to codes
in use. The codes are programmed before the channels start and take the
first 16,500 samples of every run, so ``e16_long`` reaches no commit. The
runs on the SRAM macro models (``MACROS=1``) passed as well. On the RTL
before the in-use check's word copies the top-level runs
``small:win_commit_inflight:78``, ``small:win_gold_arm3:79``,
``small:win_gold_commit:80``, ``small:win_slot_rewrite:81``,
``small:track_bpsk1:8``, ``small:long_code:30`` and
``small:code_refusals:29`` passed, and so did the secondary-port runs
``small:sync_sec_e1:53``, ``small:sync_sec_l5:54`` and
``small:sec_held_write:65``, whose records the reference model checks
bit for bit. On the RTL of the current timing figures
``full:win_all_armed:82``, ``two:track_all:23``, ``small:win_code_wrap:97``
and ``small:win_gold_wrap:98`` passed beside those runs. No formal proof of
this unit exists.
