Codes (svr_code)
----------------

``svr_code`` is a word server. It contains the code SRAM (16,384 words of 32
chips), the code slot table, the secondary-code RAM, an assignment RAM with
two entries per channel, one Gold generator per engine and a spare
generator for the replica stream. The chip windows live in the correlator
engines, which ask for the words their arms will read. A start or arm copies
its slot into the channel's assignment, so a request is always served
against the code it was made for.

=========================  ======================================================
file                       contents
=========================  ======================================================
``svr_code.sv``            top level, command loader, channel entry state, returned
                           words, miss counter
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
code SRAM               16,384 x 32        ``svr_ram_1p``, whole-word writes
slot table              1,536 x 32         ``svr_ram_1p`` with byte mask, also holds a
                                           readable copy of the secondary chips
secondary chips         512 x 32           ``svr_ram_2p``
assignment rows         48 x 470           ``svr_ram_1p`` with bit mask, one row per
                                           channel: two entries of 231 bits and the
                                           latest stamp
stream contexts         96 x 146           ``svr_ram_2p`` with a mask per entry, one
                                           row per channel and component
channel entry state     15 bits/channel    current bit, two live bits and two slots,
                                           in the channel's engine
generator               about 510 flops    per engine: one waiting job, the running
                                           word and the last context written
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
assignment row for the latest stamp. In its last clock it picks the entry
that is not current, using the current bit after any committed event of the
same clock, and writes that entry and the new latest stamp under a bit mask.
The engine's armed notice and the channel's entry state are registered in
the same clock. The RAM write lands one clock later, and an engine request
made on the notice reaches the RAM two clocks after that. A start or arm
takes 8 clocks with memory codes and 19 clocks with two Gold components.

Each engine keeps the entry state of its own three channels: the current
bit, a live bit and the slot of each entry. The engine's committed event
flips the current bit and clears the live bit of the entry it leaves, and
the loader's strobe sets the live bit of the entry it wrote. These bits are
read by the lookup through a 48-way select of two bits, and by the in-use
scan one entry per clock.

Lookup
~~~~~~

An engine is eligible when its request is valid, it holds a credit, no
lookup of its own is in flight, it is not parked, its generator has room
for a job and the read queue has room for every lookup in flight. Two
round-robin arbiters over the engines pick one request per clock, the one of
pending-bank heads first. The pipeline is:

1. grant, credit taken, channel number formed;
2. assignment row and stream context row read;
3. both read words registered, because the macros' data arrive late;
4. stamp compare against the two live entries, the wait test against the
   latest stamp, and the memory address or Gold job formed;
5. ``word_req_ready_o`` for a served or dropped request, the read queued or
   the job loaded, and the credit handed back if nothing was served.

The head of an engine's queue stays where it is until step 5, so the lookup
reads the request from the port at every step. A request that waits parks
its engine for 15 clocks. The loader takes the assignment RAM in the clock
after it asks, and no lookup starts in the clock it asks.

Memory reads enter an 8-deep queue in front of the code SRAM port. The port
takes one access per clock, and a host access or replica read that has
waited 16 clocks goes first. The word leaves the port with the macro's read
data straight into the engine's output register.

Gold generators
~~~~~~~~~~~~~~~

A generator holds one waiting job and runs one word at a time at two chips
per clock, 16 clocks for a whole word and 19 with its start and finish. At
its start the job is checked against the stream context read with the
request: word 0 starts from the initial states, the stream's next word
continues from the context, and any other word is a miss, which gives the
credit back. The generator writes the context back through a round-robin
port of the context RAM and keeps a copy of the last context it wrote. A
job for the same stream as the word before takes that copy, because the
job's own read can be older than the write. Every other job was read after
the last write of its stream, since its lookup starts only once the job
before it has left the waiting register.

A finished word waits for a clock in which the code SRAM sends its engine
no word, at most two clocks, because the engine holds two credits.

Budget
~~~~~~

The fastest code (BPSK(10) at 0.3125 chip per sample plus a slew of 1/16
chip) moves 0.375 chip per sample, so a chip lasts 8 clocks and a word 256.
An engine asks for word ``k + 2`` when its earliest arm enters word ``k``,
and that word is first read at least 34 chips later (at the wrap of a code
whose last word holds 2 chips), which is 272 clocks.

=================================  ==================================  ===========
demand                             service                             clocks
=================================  ==================================  ===========
current words, 96 memory streams   0.375 word per clock on the SRAM    
                                   port of 1
current words, 6 Gold streams of   6 x 19 clocks every 256 clocks      114 of 256
an engine
start or arm, memory, one engine   4 words through lookup and port     about 40
start, three channels of one       12 words on one generator, word 0   230
engine, Gold in both components    of every component first
arm, three channels of one         12 pending and 6 current words on   342
engine, Gold in both components    one generator
arms of all 48 channels, memory    192 pending words, one lookup per   about 290
                                   clock, plus the current words
=================================  ==================================  ===========

The commit guard G is the time from arming to the earliest epoch that may
commit. Its worst case is the three-channel Gold arm, 342 clocks or 43 chips
at the fastest code, so ``CommitGuardChips`` = 64 (512 clocks) holds with a
third to spare, and two chips per clock are enough. The start lead
``StartLead`` = 64 samples gives the first epoch 192 clocks after the start
is taken, and the three-channel Gold start fits only because the third
command is taken about 38 clocks after the first and an engine asks for
word 0 of each component of a channel before its word 1. Word 1 is first read 31 chips
after the first epoch, 248 clocks later.

Secondary and replica ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The secondary read port has its own RAM, so it is never delayed. The chip
bit and the secondary length are selected one clock after the request by
registered copies of its fields. Host reads of the secondary chips come from
the copy in the slot-table RAM. The replica port takes one request at a time
and buffers eight beats. Memory codes are read at low priority on the SRAM
port, and Gold codes come from the spare generator.

In-use check
~~~~~~~~~~~~

Every host write to the slot table, the secondary codes or the code memory
is checked before it is done. The check holds commands and replica requests
off, lets a start or arm already being taken finish, and then scans the six
entries of every engine at once, one entry per clock. Each engine compares
the entry's slot with the slot written, or looks the slot up in a 64-bit map
of the slots whose memory code holds the word written. The map comes from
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
