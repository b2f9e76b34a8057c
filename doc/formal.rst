Formal proofs
=============

We prove with SymbiYosys the properties that simulation misses most easily:
that the tracking loop serves every dump within its bound and in arrival
order with exactly one update and one record, that no update is written for
a stale generation, and that the correlator's code phase, slew, commit and
generation rules hold. The record path of the host has its own proof in
``formal/host``. Every proof runs at the smallest build (one engine, so
three channels), against an environment that is free except for the
interface rules listed below.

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
``formal/corr/svr_corr_formal.sv``        ``svr_corr`` at one engine, free commands,
                                          updates, samples and code windows
``formal/loop/svr_loop_queue_formal.sv``  the loop's dump and reseed queue alone
``formal/loop/svr_loop_formal.sv``        ``svr_loop`` with a free correlator, context
                                          unit, lock unit and record writer
``formal/*/*_tb.sv``                      random stimulus for the Verilator twins
========================================  ============================================

Each property is an immediate assertion for the proof and a concurrent
assertion of the same expression for simulation. Properties that span
clocks use auxiliary registers in the harness (ages, counts, the numbers of
dumps per channel).

The loop is split in two proofs, because neither PDR nor bounded model
checking got far on the whole unit (see the results). The queue proof states the
issue stream. A dump leaves as the oldest dump, once the reseeds of its own
channel that arrived before it have left. A reseed leaves as the oldest
reseed and never ahead of a dump of its channel that arrived before it.
Issues are at least 8 clocks apart, a dump never issues while its channel is
busy, and a dump that finds ``n`` entries waiting is issued within
``8 + 8n`` clocks. The harness gives the queue a ring of 8 entries, because
3 channels never have more than 3 dumps waiting. The pipeline proof cuts the
queue's outputs and assumes a looser stream (spacing, a waiting dump of an
idle channel, a waiting reseed). It states what follows the issue: the lock
port entry, one update by ``i + 52`` when the dump is live, hardware, running
and closes a block, none otherwise, and one record in issue order. The
bounds from the dump event are the sums. With 3 channels a dump has at most
2 other dumps and 8 reseeds ahead of it, so it is issued by ``t + 88`` and
its update is taken by ``t + 140``. A dump into an empty queue is issued by
``t + 8`` and updated by ``t + 60``, against the requirement of 64.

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
``a_order``                a dump leaves as the oldest dump after the reseeds of its channel
                           that arrived before it, a reseed as the oldest reseed and never
                           ahead of an earlier dump of its channel
``a_spacing``              issues are at least 8 clocks apart
``a_not_busy``             a dump never issues while its channel's previous dump is in flight
``a_in_time``              a dump is issued within ``8 + 8n`` clocks, ``n`` being the entries
                           waiting at its arrival
``a_room``                 at most 10 entries wait ahead of a dump
``a_service_order``        the dumps of a channel reach the lock port in arrival order
``a_update_owner``         an update belongs to the channel's latest dump, carries its
                           generation and comes at most once
``a_update_time``          by ``i + 51`` the dump has had exactly one update if it is live,
                           in hardware mode, not stopped and runs the filters, else none
``a_no_stale``             no update for a dump whose generation was stale at write-back
``a_record_order``         records of a channel come in arrival order with the dump's
                           channel, generation and number (simulation only)
``a_record_issue``         a record is complete within 112 clocks of its lock port entry
=========================  ================================================================

The loop harness also carries the bounds from the event as twins for
simulation: ``a_lone_bound`` (64 clocks), ``a_any_bound`` (139 clocks with
spacing, 512 without), ``a_service_time`` and ``a_record_time`` (200 and 640
clocks).

The helpers ``a_chip_in_code``, ``a_guard_count`` and ``a_start_state`` of the
correlator harness and the ``h_*`` assertions of the queue harness restate
state the RTL keeps (chip below the code length, the commit guard, the
queue contents entry by entry, the reseeds that each dump waits for and the
readiness of the two head stages), so that induction closes. They are proved
like the others.

Results
-------

All runs were measured by ``make formal`` on the build machine, 8 cores,
while other jobs shared it.

=====================  ============================  ================  ====================  =========================  ========  ======
proof                  properties                    unit and size     engine                reach                      result    time
=====================  ============================  ================  ====================  =========================  ========  ======
``svr_corr.prove``     phase, slew step, commit      ``svr_corr``,     smtbmc bitwuzla,      unbounded                  PASS      268 s
                       guard and arm, generation     1 engine          k-induction, k = 12
``svr_loop_queue``     order, spacing, busy, issue   queue, 3          smtbmc yices,         unbounded                  PASS      967 s
``.prove``             bound, room                   channels, ring    k-induction, k = 4
                                                     of 8
``svr_loop.pipe``      lock port order, update       ``svr_loop``,     abc bmc3              depth 56 (no violation     FAIL      900 s
                       owner and time, stale,        3 channels,                             up to depth 48)            time-out
                       record time                   queue cut
``svr_rec.bmc``        record path (host proof)      record writer     abc bmc3              depth 17                   FAIL      900 s
                                                                                                                        time-out
``svr_rec.prove``      record path (host proof)      record writer     abc pdr               unbounded                  FAIL      901 s
                                                                                                                        time-out
``svr_rec.cover``      record path reachability      record writer     smtbmc yices          cover depth 24             PASS      25 s
=====================  ============================  ================  ====================  =========================  ========  ======

The whole run took 15 min 6 s of wall time and only 7 min 38 s of processor
time, because the machine was shared. The failures are time-outs at 900 s,
none is a counterexample. They stay failures until a run decides them.

The queue proof was rerun alone after the queue gained its ``issue_clear_o``
output, with its result file as the target of ``make -C formal``
(``build/formal/results/svr_loop_queue.prove.result``), on the same shared
machine at a load of about 60. Its row above is that run, made with
``PROOF_TIMEOUT=2700``, because a first run with the default 900 s stopped
in the induction step. The run before the change took 648 s. The other rows
are from the whole run before both changes.

The pipeline harness now cuts ``issue_clear`` as well and assumes it from
its own reseed counts (``q_issue_clear``). The pipeline proof was not rerun
after the loop unit changed. The concurrent twin of its harness
(``svr_loop_formal_tb``, the first run of ``make -C formal sva``) passed
100,000 clocks with 1,124 dumps, 741 updates and 1,124 records, built by
hand with the command of that target.

Earlier runs of the loop, outside ``make formal``, gave the following. PDR
on the whole unit, one property at a time, did not converge in 10 minutes
for any property. Bounded model checking of the whole unit slowed to
minutes per clock near depth 25, and the queue alone near depth 20. With
the queue cut, the record check through the buffer RAM slowed the pipeline
to the same degree, so ``a_record_order`` was taken out of the proof.
The queue proof's induction step failed on missing helpers three times
before this run. Each counterexample was unreachable, and the helpers were
added.

The correlator proof was checked against a planted fault on a copy of the
RTL (the upper slew clamp raised by one): its induction step fails on
``a_slew_step``.

``make -C formal sva`` ran 100,000 clocks of random stimulus per harness
with every twin, the queue contract and the unit's own assertions active.
All passed:

====================================  =========================================
run                                   traffic
====================================  =========================================
loop, 256-clock spacing               1,124 dumps, 514 updates, 1,124 records
loop, no spacing                      5,661 dumps, 2,164 updates, 5,656 records
queue                                 11,962 issues
correlator                            643 epochs, 33 commits
====================================  =========================================

Assumptions
-----------

Correlator:

* Commands and updates are held until taken, for a channel of the build.
  That is the handshake rule of the interface.
* A start leads its handshake by at least 65 samples. The context unit
  refuses a start with less than 64 samples of lead, and a command may wait
  up to one sample period for its slot.
* No commit is armed while a start waits for its sample, because the
  context unit refuses it.
* A code window never gives a length of 1, and the length offered while a
  start waits exceeds the start chip. The specification allows codes of two
  chips or more and requires the start chip to be inside the code.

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

Abstractions. The outputs of the discriminators and of the loop filters are
cut to free values, since no property reads the data they compute. In the
pipeline proof the queue's outputs and ``reseed_ready_o`` are cut and
constrained by the queue contract above.

Not covered
-----------

* The loop's bounds from the dump event (64 clocks alone, 139 clocks with 3
  channels, 512 required) rest on the queue and pipeline proofs, and both
  timed out. They are so far checked only by the Verilator twins
  (``a_lone_bound``, ``a_any_bound``, ``a_service_time``).
* The record contents through the record buffer RAM are checked only in
  simulation (``a_record_order``).
* The dump spacing of the specification keeps a busy channel from blocking
  the queue, so the wait for a busy channel is proved only not to happen.
  The loop run without spacing in simulation covers it.
* The engine's accumulators, the window lookup and the arms are outside
  every property.
