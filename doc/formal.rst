Formal proofs
=============

We prove with SymbiYosys the properties that simulation misses most easily:
that the record path of the host neither loses nor duplicates a record,
that the tracking loop serves every dump within its bound and in arrival
order with exactly one update and one record, that no update is written for
a stale generation, and that the correlator's code phase, slew, commit and
generation rules hold and its engine lands only the code words it may, and
that the code unit answers every word request with its own tag and keeps
stale requests away from the Gold streams. Every proof runs on the RTL of
the product at a reduced size, set by parameters, against an environment
that is free except for the interface rules listed below.

``make formal`` runs every ``.sby`` file under ``formal/``, one proof per
task, in parallel, each in ``build/formal/<file>/<task>``. It prints one line
per proof with its verdict, its reach (a depth, or unbounded) and its run
time, then ``N passed, N failed``, and fails if any proof failed, was
undecided or ran past ``PROOF_TIMEOUT`` (900 s). ``make -C formal sva`` runs
the concurrent twin of every property in Verilator on random stimulus.

Harnesses
---------

========================================  ============================================
file                                      contents
========================================  ============================================
``formal/host/svr_rec_formal.sv``         ``svr_rec_writer`` with its rings and AXI
                                          master, free record streams, ring control
                                          and AXI slave
``formal/corr/svr_corr_formal.sv``        ``svr_corr`` at one engine, free commands,
                                          updates and samples, a word server and
                                          armed notices
``formal/loop/svr_loop_queue_formal.sv``  the loop's dump and reseed queue alone
``formal/loop/svr_loop_formal.sv``        ``svr_loop`` with a free correlator, context
                                          unit, lock unit and record writer
``formal/code/svr_code_formal.sv``        ``svr_code`` at one engine, free requests,
                                          credits and assignment rows
``formal/*/*_tb.sv``                      random stimulus for the Verilator twins
========================================  ============================================

Each property is an immediate assertion for the proof and a concurrent
assertion of the same expression for simulation. Properties that span
clocks use auxiliary registers in the harness (ages, counts, the numbers of
dumps per channel). The record path is the exception: its properties are the
concurrent assertions at the end of ``svr_rec_writer``, ``svr_rec_ring`` and
``svr_rec_axi``, each a clocked ``assert property`` of one expression, so the
proof and every simulation of the host run the same text.

Record path
-----------

The harness drives three record streams that hold a beat until it is
taken, free ``CTRL`` writes, a free upstream drop of zero or one record per
ring and clock, and a software read index that lags the write index by no
entries or by two, one or no entries short of the ring. The AXI slave is
free apart from the protocol: a response comes only after the address and
the last data beat of its burst, is held until taken, carries ID 0 and is
OKAY or an error. The record buffer reads as zero, because no property
depends on record data.

The properties that carry the requirement are:

* every record a ring accepts is held, published or counted lost
  (accepted = published + lost + held),
* ``LOST`` equals the records dropped in the writer and upstream plus the
  accepted records counted lost, until it saturates,
* a ring publishes its records in production order, none twice and none
  skipped unless an error doomed it,
* ``WR_INDEX`` moves only on an OKAY response, by one,
* a slot is never taken twice or released when not held, and the AXI and
  stream handshake and burst rules hold.

Induction needs the state restated as invariants. They are asserted in the
same RTL files under ``INVARIANTS`` and run in every simulation as well:

* the next free slot is the lowest set bit of the free bitmap,
* every slot is in exactly one place: free, released in the last clock, in
  the intake, in a ring queue or in the burst table,
* a ring queue holds exactly the slots marked queued for it, its records are
  numbered consecutively from the head to the intake, and every link points
  to the next number,
* the live bursts of a ring in the table are numbered just ahead of its
  queue head, and its doomed bursts are the oldest,
* per ring, held = in the table + queued + in the intake, bursts in flight
  (live and doomed) = table entries, doomed queued + live = issued + queued
  + intake, no live burst is in flight beside doomed queued records, and the
  next number to publish is accepted less live,
* the ring counts together never exceed the buffer,
* the table pointers, the issue credit, the bursts whose address or last
  data beat has gone out, the buffer read position and the word queue agree
  with the counts.

The harness adds two of its own, which only the proof checks: the slave's
outstanding counts equal the master's, and each stream's beat count equals
the intake's.

The proof runs at the size below. At this size ``svr_rec.cover`` reaches an
error stop with a doomed burst behind it, a flush, a second publish, a full
buffer and a record dropped by a full ring within 15 clocks.

==============================  =========================  ======================
parameter                       proof                      default build
==============================  =========================  ======================
record buffer slots             4                          128
bursts in flight                2                          8
record beats (dump, meas, acq)  2, 1, 1                    8, 4, 4
ring indices and counters       4 bits                     32 bits
ring size                       128 bytes (4, 8 and 8      4 KB to 16 MB
                                records)
==============================  =========================  ======================

The ring size is below the 4 KB minimum of ``SIZE``. The writer takes the
size as a port, so this only shortens the ring.

We take the result to cover the default build for these reasons:

* The logic is the same RTL. Every slot, ring and table entry has the same
  logic, the free-slot search is a tree over the bitmap, and indices and
  counters are compared modulo their width, so no rule depends on the size.
* The induction covers every state that meets the invariants, not only the
  states reached from reset, and the boundaries that the properties depend
  on (full buffer, full table, full ring, index wrap) exist at this size.
* The invariants are written for any parameters and run in every
  simulation of the host, at 128 slots and 8 bursts, so a state that breaks
  them only at the default size fails there.

This is an argument, not a proof of the default build. A fault that needs
more than 4 held records, 2 bursts or a counter wider than 4 bits to show is
outside the proof and is left to simulation. The same proof at 8 slots, 4
bursts and 5-bit indices was not decided in 10 minutes (``smtbmc
bitwuzla``, k = 2) and is not part of ``make formal``.

A copy of ``svr_rec_ring`` that leaves flushed records out of ``LOST`` fails
the proof in its induction step, on the writer's lost-count assertion.

Tracking loop
-------------

The loop is split in two proofs, because neither PDR nor bounded model
checking got far on the whole unit. The queue proof states the issue
stream. A dump leaves as the oldest dump, once the reseeds of its own
channel that arrived before it have left. A reseed leaves as the oldest
reseed and never ahead of a dump of its channel that arrived before it.
Issues are at least 8 clocks apart, a dump never issues while its channel is
busy, and a dump that finds ``n`` entries waiting is issued within
``8 + 8n`` clocks. The harness gives the queue a ring of 8 entries, because
3 channels never have more than 3 dumps waiting.

The pipeline proof cuts the queue's outputs and the unit's ``reseed_ready_o``
and assumes a looser stream (spacing, a waiting dump of an idle channel, a
waiting reseed). It states the pipeline one stage at a time. The harness
shifts its own copy of every issue down 66 stages, with the channel, the tag
the issue should hold, the generation read with the dump's data, the verdict
on the lock port and the mode in the control word read for the dump. Each
property compares one stage of the loop with this copy:

* every stage's valid and tag are those of the stage before a clock
  earlier, and the tags count issues in order,
* the lock port shows exactly one entry per issue, ``StLockOut`` clocks
  after it, with the dump's channel and generation, or marked as a reseed,
* a dump offers exactly one update, ``StWrite`` clocks after its issue,
  when the lock port called it live and its control word was in hardware
  mode and not stopped, and none otherwise, with its channel and generation,
* an offered update is taken by its channel's slot clock, within 2 clocks,
* the record a dump closes at ``StLast`` carries the dump's channel.

Because a stage depends only on the stage before it, the induction closes
at k = 3 once the fields a dump keeps under its tag are restated
against the copy (``h_stage_order`` and ``h_stage_entry``): issues an
interval apart with the newest ``since_issue`` clocks old, a dump's channel
under its tag until the tag is taken again 64 stages later, its verdict,
mode and generation until the write-back reads them, the write-back
operands, and the record's channel copy. These helpers name the stage
registers, the tag arrays, the write-back operands and the recorder's
channel copy inside the loop. Every other line of the harness reads ports
of the loop and of its control RAM, recorder and queue.

The bounds from the dump event are the sums. With 3 channels a dump has at
most 2 other dumps and 8 reseeds ahead of it, so it is issued by ``t + 88``,
and a dump into an empty queue is issued by ``t + 8``. The update is offered
``StWrite`` (51) clocks after the issue and taken within 2 more, so by
``t + 141`` and ``t + 61``, against the requirements of 512 and 64.

The proof (``svr_loop.stages``) runs on a reduced configuration of the same
RTL:

* one engine, so 3 channels, the smallest build,
* the queue cut as above,
* the discriminator, filter, register and record buffer outputs cut to free
  values, so the CORDIC, the divider, the multipliers, the filter state and
  the record buffer leave the model,
* the stage numbers of ``svr_loop_pkg`` unchanged.

We take the proof to cover the default build because the stage schedule,
the tag ring and the control word are the same RTL at every engine count.
A channel's entries never depend on another channel's except through the
shared stages and the interval between issues, which are proved here. More
channels lengthen only the queue, and the queue proof covers that with the
waiting entries as a parameter. This is an argument, not a proof of the
default build.

The harness takes the stage numbers from ``svr_loop_pkg``, so a longer
pipeline needs no edit to the proof.

The earlier end-to-end properties (``a_update_time``, ``a_live_verdict``,
``a_record_issue`` and the bounds from the event) stay in the harness as
simulation twins and are no longer part of any proof. Their invariants
(``h_stages``, ``h_channels``) were removed with the proof that needed
them, because they held only with the dump spacing and named the control
RAM's internals.

Code unit
---------

The word service of ``svr_code`` is checked at one engine
(``svr_code.words``). The loader, the register block, the replica stream,
the guard and the secondary codes are cut, so the assignment rows are
written freely, and the code SRAM's read data are free. The channel state
that the engine sends with each request (``chan``) is a free input in every
clock, apart from the stage-0 rule under Assumptions, so the live bits of
the request head are free as well. The
lookup, the context RAM, the Gold generator, the SRAM read path and the
miss counter are the product RTL. The harness keeps the entry stamps of
each row as the free loader wrote them over the last 8 clocks, and follows
the Gold generator at its own ports.

The properties are:

* a word returned to the engine carries the tag (channel, component, word
  index, bank and stamp) of a request the engine made and that has not yet
  been answered by a word. The harness follows one tag, chosen freely at
  reset, from every take to the word that answers it. Tags are compared
  without ``chan``, which changes while a request waits,
* a returned word has ``chan`` at zero,
* a Gold job reaches the generator only with the stamp that its entry held
  in the row within the last 8 clocks, so a request whose stamp is older
  than the assignment never touches a Gold stream,
* a Gold stream serves word 0, or the word after the last it served under
  the same stamp, and its saved context carries the word's stamp,
* the Gold jobs given, less the words and misses made, never exceed 2,
  and ``gold_miss_o`` counts every miss within 4 clocks.

Stamps and word indices are kept to four values each, in the requests and
in the rows. That still gives every order of two stamps (older, equal,
newer, by the unit's modulo rule) and every index step, and it keeps the
bounded run within minutes. The run is bounded, from reset, to depth 34.
Induction was not tried, because the Gold streams keep their state in the
context RAM and the generator, and it would need invariants over both. A
full Gold word takes the generator 16 clocks, so the second word of a
stream comes late. ``svr_code.reach`` shows what the depth reaches: a
memory word answering the watched tag by step 12, a counted miss by step
14, a stale take by step 6 and a Gold word above index 0 by step 29.

Properties
----------

=========================  ================================================================
property                   meaning
=========================  ================================================================
``a_phase_forward``        over every sample of a running channel the code phase, modulo
                           the code length of that sample, moves forward by at most
                           1 1/16 chip
``a_slew_step``            that move is at most ``code_inc + 2^28``, so the slew step is in
                           ``[-code_inc, +2^28]``
``a_commit_guard``         a commit epoch comes at least 64 prompt chips after the arm,
                           counted from the sample after the arm reached the channel
``a_commit_armed``         a commit needs an arm since the last start, stop or commit
``a_gen_change``           the generation changes only at a start or stop (to the
                           command's value) or at a commit epoch (by one)
``a_landing_room``         a code word is returned only while a landing entry is free
``a_word_match``           a landed word is written into the pending words only with the
                           pending bank and stamp and an index of 0 or 1, into the ring
                           only with the current stamp, and only into its own channel
``a_start_notice``         a start sample finds the armed notice of its code taken
``a_commit_notice``        a commit epoch finds the armed notice of its code taken
``a_order``                a dump leaves as the oldest dump after the reseeds of its channel
                           that arrived before it, a reseed as the oldest reseed and never
                           ahead of an earlier dump of its channel
``a_spacing``              issues are at least 8 clocks apart
``a_not_busy``             a dump never issues while its channel's previous dump is in flight
``a_in_time``              a dump is issued within ``8 + 8n`` clocks, ``n`` being the entries
                           waiting at its arrival
``a_room``                 at most 10 entries wait ahead of a dump
``a_stage_move``           every loop stage holds the valid and tag of the stage before a
                           clock earlier, and the tags count issues in order
``a_lock_once``            one lock port entry per issue at ``StLockOut``, with the dump's
                           channel and generation, or marked as a reseed
``a_update_once``          one update per dump at ``StWrite`` exactly when the lock port
                           called it live and its control word was in hardware mode and
                           not stopped, with its channel and generation
``a_update_wait``          an offered update is taken within 2 clocks
``a_record_once``          the record closed at ``StLast`` carries the dump's channel
``a_word_tag``             a word returned to the engine answers a request of its own tag
                           that no word has answered yet
``a_word_slot``            a returned word names a channel of the engine
``a_word_chan``            a returned word carries no channel state
``a_stale_job``            a Gold job carries the stamp its entry held within 8 clocks
``a_gold_next``            a Gold word is word 0 or its stream's next word under the same
                           stamp, and the context saved with it has that stamp
``a_gold_jobs``            the Gold jobs given less the words and misses made never exceed 2
``a_gold_miss``            ``gold_miss_o`` counts every miss within 4 clocks
=========================  ================================================================

The loop harness also carries end-to-end properties as twins for
simulation only: ``a_service_order``, ``a_live_verdict``,
``a_update_owner``, ``a_update_time``, ``a_no_stale``, ``a_record_order``,
``a_record_issue`` and the bounds from the event, ``a_lone_bound`` (64
clocks), ``a_any_bound`` (146 clocks with spacing, 512 without),
``a_service_time`` (the same bound less the update window) and
``a_record_time`` (209 clocks with spacing, 640 without).

The record path has no table here, because its properties and invariants
are the RTL's own assertions, listed above.

The helpers ``a_chip_in_code``, ``a_guard_count``, ``a_start_state``,
``a_credit_count``, ``a_notice_length`` and ``a_notice_state`` of the
correlator harness, the ``h_*`` assertions of the queue harness and the
two of the loop harness listed under Tracking loop restate
state the RTL keeps (chip below the code length, the commit guard, the
landing credits, the lengths of waiting and taken notices, the
queue contents entry by entry, the reseeds that each dump waits for, the
readiness of the two head stages and the fields each loop stage keeps under
its tag), so that induction closes. They are proved like the others.


Results
-------

The table gives the last whole run of ``make formal JOBS=2`` on this tree,
two proofs at a time beside other jobs at a load average near 10 on the
8-core build machine. All 7 passed, and the run took 5 minutes 15 seconds
of wall-clock time. The times are those the target prints. Before the
request carried ``chan``, a whole run took 8 minutes 48 seconds at a load
near 19. Two whole runs before that were made while the loop harness was
being finished. The first, with the code proof at depth 40, took 16 minutes
23 seconds and failed ``svr_code.words`` at the 900 s time-out, so the
depth was set to 34. The second passed all 7 in 6 minutes 51 seconds. The
code task at depth 40 passed in 604 s on its own at a load near 30.

==========================  ==========================  =================  =====================  ===============  ========  ======
proof                       properties                  unit and size      engine                 reach            result    time
==========================  ==========================  =================  =====================  ===============  ========  ======
``svr_rec.prove``           record path, 116            record writer,     smtbmc bitwuzla,       unbounded        PASS      15 s
                            assertions with the         4 slots, 2 bursts  k-induction, k = 2
                            invariants
``svr_rec.cover``           record path reachability    as above           smtbmc yices           cover depth 24   PASS      6 s
``svr_corr.prove``          phase, slew step, commit    ``svr_corr``,      smtbmc bitwuzla,       unbounded        PASS      40 s
                            guard and arm, generation,  1 engine           k-induction, k = 12
                            landing and notices
``svr_loop_queue.prove``    order, spacing, busy,       queue, 3           smtbmc yices,          unbounded        PASS      183 s
                            issue bound, room           channels, ring     k-induction, k = 4
                                                        of 8
``svr_loop.stages``         stage move, lock port,      ``svr_loop``,      smtbmc yices,          unbounded        PASS      40 s
                            update once and wait,       3 channels, queue  k-induction, k = 3
                            record channel, with the    and datapath cut
                            helpers
``svr_code.words``          word tag and channel        ``svr_code``,      abc bmc3               depth 34         PASS      129 s
                            state, stale job, Gold      1 engine, loader
                            next word, jobs and misses  and SRAM data cut
``svr_code.reach``          memory word, Gold word      as above           smtbmc yices           cover depth 34   PASS      63 s
                            above index 0, miss, stale
                            take
==========================  ==========================  =================  =====================  ===============  ========  ======

``svr_loop.stages`` ran on the loop with its write-back at ``i + 51``.

The stage proof replaces two loop tasks that did not decide. The first,
``svr_loop.pipe``, stated the whole service of a dump from issue to the end
of its update window and restated the pipeline's state as invariants over
every stage and channel (``h_stages``, ``h_channels``). With the write-back
at ``i + 50`` its base case passed to depth 6 in about 14 minutes, and its
induction step (k = 6) stayed in step 2 for 40 minutes until the 3,600 s
time-out. The second, ``svr_loop.record``, ran the record time as a bounded
check to depth 67 with the record buffer in the model and reached depth 55
in about 16 minutes before its 1,440 s time-out. In the stage proof each
property looks back one stage, so the induction step is small. Its first
run, at k = 5 without the write-back helpers and with the tag arrays kept as
memories, was stopped after 8 minutes in its last induction step. With the
helpers, the arrays mapped to flops and k = 3, the induction step failed
once, on an unreachable state (a dump at a stage without an issue there),
and the helper that excludes it was added.

The stage and code proofs were run against the deliberate test bugs below,
each planted in a copy of the RTL outside the source tree:

=========================================  =====================================
deliberate test bug                        result
=========================================  =====================================
``svr_loop`` sends an update for a live    ``svr_loop.stages`` fails its
dump without checking the hardware mode    induction step on ``a_update_once``
``svr_code_lookup`` matches an entry       ``svr_code.words`` (depth 16) fails at
without comparing stamps                   step 7 on ``a_stale_job``
``svr_code_gold`` follows a stream's       ``svr_code.words`` (depth 34) fails at
context without comparing the index        step 19 on ``a_gold_next``
``svr_code_lookup`` passes the request's   ``svr_code.words`` (depth 16) fails at
channel state on into the returned word    step 12 on ``a_word_chan``
=========================================  =====================================

Before the invariants, the pipeline with the record path cut did not
converge under ``abc pdr``. It ran 11 minutes over all five properties, and
about 18 minutes each on ``a_live_verdict`` and ``a_update_time`` alone,
without proving one. Each invariant was first run as a concurrent assertion in the
loop twin of ``make -C formal sva`` (100,000 clocks at 256-clock spacing,
1,124 dumps and 741 updates), which caught one wrong form: counting the
younger entries from the loop's own reseed stages, which end at the lock
port. The harness therefore keeps its own copy of the issue stream.

The record-path proof was checked against a planted fault on a copy of the
RTL, as stated above. Before the invariants were complete, its induction
step failed on five unreachable states in turn (a ring number of 3, a word
queue pointer of 3, ring counts past the buffer, an address register valid
with an empty table, and a gap in the record numbers left by a flush), and
each gave the invariant that excludes it.

The queue proof passed in 161 s to 303 s in the whole runs above.
Earlier runs on a more loaded machine took 648 s to 967 s and needed a
``PROOF_TIMEOUT`` above the default.

Earlier runs of the loop, outside ``make formal``, gave the following. PDR
on the whole unit, one property at a time, did not converge in 10 minutes
for any property. Bounded model checking of the whole unit slowed to
minutes per clock near depth 25, and the queue alone near depth 20. With
the queue cut, the record check through the buffer RAM slowed the pipeline
to the same degree, so ``a_record_order`` was taken out of the proof.
The queue proof's induction step failed on missing helpers three times
before it passed. Each counterexample was unreachable, and the helpers were
added.

The correlator proof was checked against planted faults on copies of the
RTL. With the upper slew clamp raised by one, its induction step fails on
``a_slew_step`` (run before the engines gained the word path). With the
stamp check of a ring write removed from ``svr_corr_window``, the base case
fails at step 11 on ``a_word_match``.

``make -C formal sva`` ran 100,000 clocks of random stimulus per harness
with every twin, the queue contract and the unit's own assertions active,
on this tree. All passed:

====================================  =========================================
run                                   traffic
====================================  =========================================
loop, 256-clock spacing               1,124 dumps, 741 updates, 1,124 records
loop, no spacing                      5,321 dumps, 2,782 updates, 5,314 records
queue                                 11,946 issues
correlator                            553 epochs, 34 commits
code unit                             3,459 takes, 856 words, 591 Gold jobs,
                                      354 misses
====================================  =========================================

The code run forces the loader's row port and the code SRAM data to random
values, as its proof cuts them, and sends random channel state with every
request. Stamps, indices and code lengths are kept small so that requests
meet the assignments.

The loop twin first failed ``h_stage_entry`` in the twelfth clock. The
harness shifted its flag vectors one bit at a time in a loop of nonblocking
assignments, and Verilator dropped bits of it, while the proof read the same
lines correctly. The vectors are now shifted whole. The run without spacing
then failed the old invariant ``h_stages``, which was written for spaced
dumps, and the old invariants were removed.

The record path's assertions and invariants ran in ``make -C dv/unit/host
test`` (all tests, seeds 1 to 5, on the small and the default build), where
the default build has 128 slots and 8 bursts. All 10 runs and the unit lint
passed. The top-level tests were not run with the invariants.

Assumptions
-----------

Correlator:

* Commands and updates are held until taken, for a channel of the build.
  That is the handshake rule of the interface.
* A start leads its handshake by at least 65 samples. The context unit
  refuses a start with less than 64 samples of lead, and a command may wait
  up to one sample period for its slot.
* No commit is armed from a start's handshake to its first epoch, because
  the context unit refuses it. The engine needs this rule, since the first
  epoch makes the pending code current and clears its notice, so an arm
  taken before it would commit without a notice.
* The word server takes requests at will while it holds fewer than two,
  returns a word only for a request it holds and only while it holds a
  landing credit, and returns the words it holds in any order. Its credits
  start at 2 and come back with ``word_credit_o``.
* Armed notices come at will for any slot, and every start and arm gets
  one in the clock after its handshake.
* A notice never gives a length of 1, and the length of a notice sent while
  a start waits contains the start chip. The specification allows codes of
  two chips or more and requires the start chip to be inside the code.

Loop:

* A channel dumps only into an empty holding register, in the clock two
  after its slot clock. The engine drops a dump onto a full register.
* Two dumps of one channel are at least 256 clocks apart. One code period
  is over 30,000 clocks for every code of the specification, even at the
  largest slew step. The queue's wait for a busy channel (a dump less than
  49 clocks after the last one was issued) is therefore out of reach, as the
  loop interface (Tracking loops, Issue) states.
* Every reseed carries its channel's generation plus one, and a dump carries
  its channel's current generation or one of the 127 before it. The context
  unit increments the generation at every start, stop and commit and hands
  the reseed over before the engine can dump under the new generation, at
  least one code period later. A dump of a generation whose reseed has not
  arrived is therefore not covered here. The unit testbench covers it.
* The update of a channel is taken in its slot clock and answered three
  clocks later. The lock unit answers every entry 16 clocks later, with free
  results. The record writer holds ready low for at most 4 clocks before a
  record and keeps it high inside one.
* Register accesses, samples, times and all data fields are free.

Abstractions. The outputs of the discriminators, the loop filters and the
register block are cut to free values, since no property reads the data
they compute. A free register block can also read the control RAM at any
clock, which the RTL allows. In the stage proof the queue's outputs and
the unit's ``reseed_ready_o`` are cut and constrained by the queue contract
above, and the record buffer's outputs are cut as well.

Code unit:

* The engine holds a request until it is taken, names a channel of the
  engine in it, and returns a credit only for a word it holds. It never
  offers the watched tag while three takes of it are unanswered.
* The engine requests a channel only after its row has been written whole
  since reset, because the row RAM starts with unknown contents.
* The loader never reads and writes a row in one clock and writes only
  rows of the engine's channels.
* The slot at stage 0 (``chan.turn_slot``) steps through the three slots,
  one each clock, from a free start. While the request head's channel is
  at stage 0, its live bits are those of stage 0, as ``svr_corr_window``
  forms them. Every other field of ``chan`` is free in every clock.
* Stamps and word indices take four values each, as stated above.

Abstractions. The loader, the register block, the replica stream, the
guard and the secondary codes are cut to free outputs, and so are the code
SRAM banks' read data. The assignment rows are therefore free, apart from
the rules above.

Not covered
-----------

* The loop's bounds from the dump event (64 clocks alone, 141 clocks with 3
  channels, 512 required) are the queue proof's issue bound plus the stage
  proof's schedule. They are stated as one property only in the Verilator
  twins (``a_lone_bound``, ``a_any_bound``, ``a_service_time``).
* The loop's live verdict is proved to reach the update, but not to equal
  the rule on the reseed stream (the dump's generation is that of the newest
  reseed issued and no reseed of its channel waited). That rule is checked
  only in simulation (``a_live_verdict``, ``a_no_stale``).
* The loop's records are proved to close once per dump with the dump's
  channel. Their order and contents through the record buffer RAM and the
  record time are checked only in simulation (``a_record_order``,
  ``a_record_issue``, ``a_record_time``).
* The code unit's word service is a bounded check from reset to depth 34,
  with stamps and indices kept to four values. The loader's rows, the live
  bits and the commits are free, so the proof does not show that the loader
  writes the right rows. The word chips are free, so it does not show that
  a word carries the chips of its tag.
* The loader is cut, so its use of the stage-0 fields of ``chan`` (the
  entry it writes and the in-use scan) is outside the proof. The engine's
  forming of ``chan`` is outside it too.
* The dump spacing of the specification keeps a busy channel from blocking
  the queue, so the wait for a busy channel is proved only not to happen.
  The loop run without spacing in simulation covers it.
* The record path is proved at 4 slots, 2 bursts and 4-bit indices only.
  Record data, the ``LOST`` field inside a record and the register port are
  outside the proof.
* The engine's accumulators, the window lookup and the arms are outside
  every property.
* The unit's own assertions are not part of the correlator proof model.
* The word contents are free, so the proof does not show that a landed word
  carries the chips of its tag.
* A start's or arm's own notice always comes in the clock after its
  handshake, so a start or commit that finds its notice late is not
  explored.
