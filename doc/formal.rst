Formal proofs
=============

We prove with SymbiYosys the properties that simulation misses most easily:
that the record path of the host neither loses nor duplicates a record,
that the tracking loop serves every dump within its bound and in arrival
order with exactly one update and one record, that no update is written for
a stale generation, and that the correlator's code phase, slew, commit and
generation rules hold and its engine lands only the code words it may. Every proof runs on the RTL of the product at a
reduced size, set by parameters, against an environment that is free except
for the interface rules listed below.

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
waiting reseed). It states what follows the issue in clock ``i``: the lock
port entry, and one update by ``i + StWrite + 2`` when the dump is live,
hardware, running and closes a block, none otherwise. The bounds from the
dump event are the sums. With 3 channels a dump has at most 2 other dumps
and 8 reseeds ahead of it, so it is issued by ``t + 88``, and a dump into an
empty queue is issued by ``t + 8``. At the 50-clock write-back its update is
then taken by ``t + 140`` and ``t + 60``, against the requirements of 512
and 64.

The pipeline is proved by k-induction (``svr_loop.pipe``) on a reduced
configuration of the same RTL:

* one engine, so 3 channels, the smallest build,
* the queue cut as above,
* the discriminator, filter, record and register outputs cut to free
  values, so the CORDIC, the divider, the multipliers, the filter state and
  the record buffer leave the model,
* the stage numbers of ``svr_loop_pkg`` unchanged, because the package has
  no parameter for a shorter write-back.

A dump stays in the pipeline for 65 clocks, far past any depth that
induction reaches, so the state it carries is restated as invariants
(``h_stages`` and ``h_channels``), proved with the properties:

* the harness keeps its own copy of the issue stream, and the loop's
  stage registers equal it,
* issues are an interval apart and the newest is ``since_issue`` clocks
  old, and the tags of the stages count down from the next tag in issue
  order,
* every dump in the stages has a channel of the build, its busy count is
  ``StWrite + 1`` less its stage, and it is the dump the harness serves,
  with the age, number, verdict, generation and control state noted at its
  issue,
* a dump not marked as reseeded carries the generation and mode of the
  newest reseed issued, and the control RAM (or the reseed word waiting in
  front of it) holds exactly those for every channel,
* per channel, the dumps arrived equal those served, held and in the first
  three stages, and a held dump carries the generation noted at its
  arrival,
* an offered update belongs to a served dump between its offer and the
  last clock it can be taken, and the updates of a served dump plus the one
  offered equal the one expected.

Only this part of the harness names registers inside the loop. The
properties read the ports and the cut queue.

We take the proof to cover the default build because the stage schedule,
the tag ring and the control word are the same RTL at every engine count.
A channel's entries never depend on another channel's except through the
shared stages and the interval between issues, which are proved here. More
channels lengthen only the queue, and the queue proof covers that with the
waiting entries as a parameter. This is an argument, not a proof of the
default build.

The record time (``a_record_issue``) needs the record buffer, which the
induction does not carry. It stays a bounded check (``svr_loop.record``) of
``StLast + 2`` clocks from reset, the clocks a dump issued right after reset
needs to close its update window and form its record.

Both harnesses take ``StLockOut``, ``StWrite`` and ``StLast`` from
``svr_loop_pkg``, and ``svr_loop.sby`` reads the same package to set the
depth of the record task. A longer pipeline therefore needs no edit to the
proofs.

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
``a_service_order``        the dumps of a channel reach the lock port in arrival order
``a_live_verdict``         the verdict on the lock port is live exactly when the dump's
                           generation is that of the newest reseed issued and no reseed of
                           its channel waited at the issue
``a_update_owner``         an update belongs to the channel's latest dump, carries its
                           generation and comes at most once
``a_update_time``          by ``i + StWrite + 2`` the dump has had exactly one update if it is live,
                           in hardware mode, not stopped and runs the filters, else none
``a_no_stale``             no update for a dump whose generation was stale at write-back
``a_record_order``         records of a channel come in arrival order with the dump's
                           channel, generation and number (simulation only)
``a_record_issue``         a record is complete within ``StLast - StLockOut + 57`` clocks
                           (119) of its lock port entry
=========================  ================================================================

The loop harness also carries the bounds from the event as twins for
simulation: ``a_lone_bound`` (64 clocks), ``a_any_bound`` (146 clocks with
spacing, 512 without), ``a_service_time`` (the same bound less the update
window) and ``a_record_time`` (209 clocks with spacing, 640 without).

The record path has no table here, because its properties and invariants
are the RTL's own assertions, listed above.

The helpers ``a_chip_in_code``, ``a_guard_count``, ``a_start_state``,
``a_credit_count``, ``a_notice_length`` and ``a_notice_state`` of the
correlator harness, the ``h_*`` assertions of the queue harness and the
two of the loop harness listed under Tracking loop restate
state the RTL keeps (chip below the code length, the commit guard, the
landing credits, the lengths of waiting and taken notices, the
queue contents entry by entry, the reseeds that each dump waits for and the
readiness of the two head stages), so that induction closes. They are proved
like the others.


Results
-------

The table gives the last run of each proof. The rows of this tree were
run one result file at a time (``make -C formal
build/formal/results/<proof>.result PROOF_TIMEOUT=3600``), three at once
beside other jobs at a load average of 40 to 60 on the 8-core build
machine. The times are those of ``sby`` alone. Under that load ``make``
spent several minutes reading the ``.sby`` files before each proof started.

==========================  ==========================  =================  =====================  ===============  ========  ======
proof                       properties                  unit and size      engine                 reach            result    time
==========================  ==========================  =================  =====================  ===============  ========  ======
``svr_rec.prove``           record path, 116            record writer,     smtbmc bitwuzla,       unbounded        PASS      146 s
                            assertions with the         4 slots, 2 bursts  k-induction, k = 2
                            invariants
``svr_rec.cover``           record path reachability    as above           smtbmc yices           cover depth 24   PASS      12 s
``svr_corr.prove``          phase, slew step, commit    ``svr_corr``,      smtbmc bitwuzla,       unbounded        PASS      56 s
                            guard and arm, generation,  1 engine           k-induction, k = 12
                            landing and notices
``svr_loop_queue.prove``    order, spacing, busy,       queue, 3           smtbmc yices,          unbounded        PASS      237 s
                            issue bound, room           channels, ring     k-induction, k = 4
                                                        of 8
``svr_loop.pipe``           lock port order and         ``svr_loop``,      smtbmc yices,          unbounded        TIMEOUT   3,600 s
                            verdict, update owner and   3 channels, queue  k-induction, k = 6
                            time, stale, with the       and datapath cut
                            invariants
``svr_loop.record``         record time                 ``svr_loop``,      abc bmc3               depth 67         TIMEOUT   1,440 s
                                                        3 channels, queue
                                                        and datapath cut
==========================  ==========================  =================  =====================  ===============  ========  ======

The two record-path rows are from an earlier tree, in a whole run of
``make formal JOBS=2`` at a load near 45. The record-path RTL has not
changed since.

The two loop rows were run on the loop with its write-back at ``i + 50``,
before the filter gained a clock, each on its own with
``PROOF_TIMEOUT=3600`` (1,440 s for the record task) at a load of 10 to
60. The pipeline proof with its invariants did not decide. Its base case
passed to depth 6 in about 14 minutes, and its induction step passed steps
6 to 3 and then stayed in step 2 for 40 minutes, with no counterexample,
until the time-out. ``svr_loop.pipe`` therefore fails ``make formal``. A
smaller induction step would need invariants over the filter stages that
the harness now leaves free, and a counterexample, when one comes, is first
to be read as a missing invariant. Neither task was run on the loop with
its write-back at ``i + 51``.

The record time task reached depth 55 of 67 in about 16 minutes with no
violation and timed out at 1,440 s. Its earlier form, the
whole pipeline with the record path and the register block as one bounded
run, reached depth 30 of 67 in 900 s. With the record path cut, ``abc bmc3`` reached depth 57 in
944 s on the same harness before the invariants were added, which shows
that the record buffer is most of the bounded run's cost.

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

The queue proof, with its ``issue_clear_o`` output, passed in 237 s on
this tree. Earlier runs on a loaded machine took 648 s to 967 s and needed a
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
with every twin, the queue contract and the unit's own assertions active.
On this tree only the loop run at 256-clock spacing was repeated, with the
invariants, by the command of that target (1,124 dumps, 741 updates and
1,124 records, all passed). The other rows are from the tree before the
invariants. All passed:

====================================  =========================================
run                                   traffic
====================================  =========================================
loop, 256-clock spacing               1,124 dumps, 737 updates, 1,124 records
loop, no spacing                      5,418 dumps, 2,856 updates, 5,412 records
queue                                 11,946 issues
correlator                            614 epochs, 38 commits
====================================  =========================================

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
clock, which the RTL allows. In the pipeline tasks the queue's outputs and
the unit's ``reseed_ready_o`` are cut and constrained by the queue contract
above, and ``svr_loop.pipe`` cuts the record block's outputs as well.

Not covered
-----------

* The loop's bounds from the dump event (64 clocks alone, 140 clocks with 3
  channels, 512 required) are the queue proof's issue bound plus the
  pipeline proof's schedule. They are stated as one property only in the
  Verilator twins (``a_lone_bound``, ``a_any_bound``, ``a_service_time``).
* The record time rests on a bounded run from reset, not on induction.
* The loop's record contents through the record buffer RAM are checked only
  in simulation (``a_record_order``).
* The dump spacing of the specification keeps a busy channel from blocking
  the queue, so the wait for a busy channel is proved only not to happen.
  The loop run without spacing in simulation covers it.
* The record path is proved at 4 slots, 2 bursts and 4-bit indices only.
  Record data, the ``LOST`` field inside a record and the register port are
  outside the proof.
* The engine's accumulators, the window lookup and the arms are outside
  every property.
* The unit's own assertions are not part of the correlator proof model.
  Queue room (``a_queue_room``) cannot hold against a server that keeps
  requests waiting, so it rests on the code unit's service rate and is
  checked only in simulation.
* The word contents are free, so the proof does not show that a landed word
  carries the chips of its tag.
* A start's or arm's own notice always comes in the clock after its
  handshake, so a start or commit that finds its notice late is not
  explored.
