Channel context (svr_ctx)
-------------------------

``svr_ctx`` keeps time for the whole block and owns the life of every
channel. It counts samples and slots, generates the TIC, holds the stage
registers, turns host and handoff requests into channel commands, filters
slews by generation, counts prompt epochs and drains the TIC snapshots into
measurement records. Its blocks share the package ``svr_ctx_pkg``.

======================  ============================================================
block                   contents
======================  ============================================================
``svr_ctx_timebase``    sample and slot counters, TIC generator, timebase registers
``svr_ctx_regs``        register and handoff port, one request at a time: starts,
                        arms, stops, host slews and immediate writes
``svr_ctx_bank``        one per engine, for its three channels: generation, pending
                        start and commit, loop settings and epoch moduli in force,
                        epoch counters, their TIC copy and dump latch, ``FLAGS``
``svr_ctx_cmd``         order of commands to ``svr_code`` and the engines, loop
                        slew queue
``svr_ctx_meas``        snapshot reads after a TIC and the measurement records
``svr_ctx``             staging RAM, engine event registers, reseed arbiter, dump
                        information reads and the overrun count
======================  ============================================================

TIC generator
~~~~~~~~~~~~~

The TIC flag of the timebase is high for the three clocks of the TIC sample,
and the TIC event to the host pulses in its slot 0. The generator counts down
the sample ends left before the TIC instead of comparing the sample counter
with an absolute TIC sample, so no 48-bit adder sits in front of it. A write
of the enable reaches the timebase one clock after its handshake, which may
already be the next sample, so the countdown load value depends on the slot.

Register block and staging RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block records the sample of each request, which is the
reference for the start lead and for ``TIC_CTRL``. A start reads the ten
stage words, checks the lead and applies the start to the channel. An arm
reads six words, and host slews and immediate writes read ``CMD_GEN`` first.

Each channel keeps the start sample of its last start until a stop. A
start is refused when that sample lies in ``n`` to ``n + 63``, because the
engine could then load the earlier start between ``svr_code`` and the engine
taking the later one. Only the register block writes and reads that sample,
so it is kept in the staging RAM (see the table below). A start or stop
writes the low word in the clock it is applied and the high bits in the
next, and a stop writes zero. Zero lies below the sample of every request,
because the ports open only after the RAM clear, so a stopped channel needs
no flag of its own. The low word is fetched in the clock of the handshake,
when the RAM is idle, and the high bits come with the epoch word of the
load. Both are registered before the compare, so no logic follows the
macro output, and the check is ready when the handoff's single word is.

The register block also holds a start or stop that would be applied in
clocks ``X - 5`` to ``X + 3`` around the start of a TIC sample (see the
measurement collector).

The stage registers live in one ``svr_ram_1p`` of 32-bit words, 16 words per
channel at address ``16 x channel + word``. After reset the RAM is written
with zeros, one word per clock. The register block is the RAM's only user.
The slew and sync ports are ready from the third clock after reset, and the
register and handoff ports when the clear ends.

=========  ==========================  ======================================
word       contents                    written by
=========  ==========================  ======================================
0-9        ``STAGE_CODE`` to           host, with the field masks of the
           ``START_FRAC``              register map
5 [31:16]  last start sample [47:32]   start and stop
10         ``CMD_GEN``                 host
11         last start sample [31:0]    start and stop
12-15      not used
=========  ==========================  ======================================

The field masks keep host writes away from bits 31:16 of word 5, and host
reads and loaded words see those bits as zero.

Channel banks
~~~~~~~~~~~~~

The three channels of an engine share one bank. An engine reports one
channel per clock, so the bank has one copy of the event logic. It reads the
entry of the event's slot, applies the event (fence, first epoch, commit,
epoch count, TIC copy follow-up, dump latch and flags) and writes the entry
back in the same clock. The fence decrement, the generation step of a start
or stop, the sync generation check and the reseed generation check are
shared the same way, because the slot strobe, the register block, the sync
port and the reseed port each name one channel per clock. Only the TIC copy
strobe reaches the three entries at once, and it is a plain copy.

The entries stay in flops. All sixteen engines can report a dump, an epoch
or a commit in the same clock, and the TIC copy reaches a quarter of the
channels in one clock, so a RAM shared by the channels would need sixteen
write ports. A bank's three entries are written by one event lane and read
through a three-way select. The register block, the reseed message, the
dump information and the collector still pick one of the 48 entries by a
one-hot register each, and the loop slew check reads the generation of the queue
head through a 48-way select.

The engine events are registered once in ``svr_ctx`` with their compare
against the TIC sample, so a channel sees an event one clock after the
engine reports it. In one clock an entry takes the engine event first, then
a reseed handshake, then a sync and the operation from the register block.
Every field of the entry is updated from one next-state value, so an
operation meeting an event of its channel in the same clock never loses
either of them. The rules the register map gives for that clock are checked
by assertions: a flag raised by an event survives a clearing write, and a
stale write refused in the clock of a dump counts for the next dump. A third
assertion checks that a start or stop in the clock of a commit epoch steps
the generation twice.

The register block selects a channel's state by one one-hot register, which
the decode clock loads from the request's channel. The checks of starts,
arms and host slews and the reads of ``STATUS``, ``EPOCH`` and ``FLAGS`` all
use that select, so a state read is answered one clock after the decode,
like a stage register read. The channel of an operation is named by a
one-hot register too, so no address flop drives the select of all 48
states.

Each channel holds one reseed request. A start, a commit epoch or a stop sets
it, and a round-robin arbiter picks one request per clock into a pick
register, from which it moves into the output register. The message carries
the state of the clock in which it enters the output register (channel,
generation, loop settings, ``stop`` when the channel is not running), and the
request is cleared at the end of that clock. Requests that meet before the
message is formed therefore merge into one, and a channel in the pick
register is not picked again. Clearing the request at the pick instead
would send a second, identical message for a stop applied in the clock of
the pick. With the loop port ready and no other request, a commit's reseed
completes its handshake four clocks after the engine event and a start's
three clocks after it is applied. The interface specification gives the
rule, because the live verdict of the dump that closes a generation depends
on it.

A second start while a start waits for its sample bumps the generation again
and restarts the fence, and the channel waits for the first epoch of the
later start.

Commands
~~~~~~~~

An arm goes to ``svr_code`` first, and the engine command is loaded only
after ``svr_code`` has taken it, so the code unit holds the pending code
before the engine can commit it. Starts and stops go to the engine first and
to ``svr_code`` only once the engine has taken them in the channel's slot
clock. ``svr_code`` replaces its pending code as soon as it takes a start and
releases the windows as soon as it takes a start or a stop. In the other
order the engine could, until its slot clock, commit an armed code or load
an earlier start with the length of the new start's code, and read empty
windows for up to four clocks. A start needs its code only at its start
sample, at least 64 samples later.

Commands from the register block go ahead of queued loop slews. Loop slews
enter the queue unchecked and are checked against the generation at its
head, which keeps the generation select out of the path from the slew port
to the queue. The engine output holds one command until the engine takes it
in the channel's slot. The register block raises ``cmd_coming_o`` only in
the two clocks before a start or stop issues and while the TIC holds one, and
no loop slew is loaded then. A slew loaded earlier has left the output by
the issue clock, because the engine takes it within three clocks, so a start
or stop always finds the output free. The output then takes a start or stop
exactly two clocks after it is applied to the channel (three for a handoff
start), and the engine takes it in the next clock of the channel's slot.

Holding slews from the decode of every request to its issue, as an earlier
version did, kept a slew waiting for up to 25 clocks behind any host
access, and a lone dump's bump-jump slew could then miss the 64-clock loop
bound. Reads, stage writes, arms, host slews and immediate writes now leave
the slews alone.

Measurement collector
~~~~~~~~~~~~~~~~~~~~~

The channels take their TIC copy of the epoch counts in clocks ``X + 1`` to
``X + 4``, where ``X`` is the first clock of the TIC sample, one quarter of
the engines in each clock, so no strobe drives every channel. The strobe of
clock ``X`` would be merged with the TIC pulse, which also drives the
collector, so it is not used. A start or sync applied between two copy
clocks would reach some copies and not others. The sync port is therefore
not ready in clocks ``X`` to ``X + 3``, and the register block holds a start
that would be applied in them until ``X + 4``, when the last copy is taken
with the counts from before the start.

The generation, the running flag and the NCO words of a record come from the
engine's snapshot, which sees only the commands the engine took before the
channel's slot clock of the TIC sample. With the hold in ``X`` to ``X + 3``
alone, a start applied in ``X - 4`` cleared the counts in every copy but
reached the snapshot only of channels in slots 1 and 2. It reached the
engine output in ``X - 2``, and the next slot-0 clock was ``X``. The split moved with the slot
and the command path, from ``X - 5`` for a handoff in slot 0 to ``X - 2``
for a host start in slot 2. The hold of starts and stops therefore begins at
``X - 5``, from a flag of the timebase that is high in the two samples
before the TIC sample. A start or stop applied before ``X - 5`` reaches the
engine output by ``X - 3``, the first clock of the sample before the TIC, so
the engine takes it in that sample at the latest. Stops are held as well
because they change the generation and the running flag of the snapshot.

The collector latches ``MEAS_EN``, the TIC sample and the sequence at the
TIC, waits ``SnapDelay`` clocks and takes the enabled channels in ascending
order. For each it reads the snapshot, which carries the NCO words, and the
TIC copy of the counters, and builds the record. The next channel is fetched
while the current record is sent. The TIC copy of the counters also takes
events that arrive after the TIC but carry a sample at or before it, so the
copy does not depend on the engine's event latency as long as the events
arrive within ``SnapDelay`` clocks.

A TIC that finds channels still to be sent counts them, with the channel
being fetched, and reports the count on ``rec_drop_o`` in the next clock.

Dump information
~~~~~~~~~~~~~~~~

Each channel latches its epoch counts and its stale write flag at every dump
event. A dump read registers the channel one-hot, the latch is selected in
the next clock and the answer is registered, so it comes two clocks after
the read. The read frees the engine's holding register, so the next dump of
the channel can be written in the clock of the read at the earliest. Its
event reaches the channel two clocks later, after the latch has been read.
An assertion checks that no read comes in the clock of its own dump event.

Overruns of all engines in one clock are summed in a register and added a
clock later into the saturating ``OVERRUNS`` count.

Timing
~~~~~~

Wide sums and compares sit directly between flops. The TIC generator uses a
countdown, the start lead check is registered a clock before it is used, the
reseed arbiter picks a channel one clock before its state is read, the slew
drop count runs a clock behind the drops, and the overruns of a clock are
summed a clock before they are counted.

High fanout is the hazard of this unit, because the channel state is 48
times wide. Engine events are registered once per engine with their TIC
compare, instead of every channel comparing its engine's 48-bit sample with
the TIC sample. Channel state is selected by one-hot registers in the
register block, the reseed arbiter, the collector and the dump information
read, instead of a 48-way select driven by a channel number. The TIC copy
and the fence count take their strobes from small shift registers, each
strobe driving a quarter or a third of the channels. Synthesis merges
identical flops, so plain copies of one strobe would not survive. The loop
slew check sits at the queue head, out of the path from the slew port to the
queue's write enable.

We timed the unit at the slow corner (10.182 ns) with ``make -C syn synth
UNITS=ctx`` on ``28cbe1e``, and its RTL has not changed since. ``plain`` is
the mapped netlist, and ``repaired`` is the same netlist after
``remove_buffers`` and ``repair_design`` without placement. The cells are
counted after the repair, without the SRAM macros.

================  ==============================
figure            value
================  ==============================
plain slack       +1.544 ns, no failing endpoint
repaired slack    -12.585 ns
cells             51,559 (guide 70,000)
cell area         850,672 um2
flops             8,294
SRAM macros       2
================  ==============================

The worst plain path runs from a bit of the timebase's time register
(``time_o``) into the TIC sequence count (``tic_seq``). The fetch of the
last start sample drives the staging RAM's address from the register and
handoff ports in the clock of the handshake. The macro's address pins have
setup checks, so that path lies within the plain figure.

The unit is within its guide and misses the clock by 12.585 ns after repair.
The repaired figure is only an estimate, because ``repair_design`` without
placement leaves nets of 150 to 600 loads unbuffered. The repair of the
layout flow after placement (``make pnr``) gives the real figure.

Ports
~~~~~

Every struct is a type parameter whose default is the package type.

=======================================  ===  ====================================================
port                                     dir  use
=======================================  ===  ====================================================
``time_o``                               out  sample, slot and TIC flag to every unit
``reg_req_*``, ``reg_rsp_*``             --   register port, byte address in 20 bits
``corr_cmd_*``                           out  channel commands to the engines
``code_cmd_*``                           out  start, arm and stop to ``svr_code``
``event_i[Engines]``                     in   per engine and clock, the slot's channel sample
``reseed_*``                             out  loop and lock reseed to ``svr_loop``
``slew_*``                               in   bump-jump slews from ``svr_lock``
``sync_*``                               in   epoch counter phase and sync flags from ``svr_lock``
``lock_status_i[48]``                    in   phase lock, code lock, bit sync, secondary sync
``start_*``, ``start_rsp_*``             --   handoff starts from ``svr_acq``
``snap_rd_*``                            --   snapshot reads, data two clocks after the request
``rec_*``                                out  measurement records, four 128-bit beats each
``rec_drop_o``                           out  measurement records dropped in this clock
``dump_rd_*``, ``dump_info_o``           --   dump information reads, answer two clocks after the
                                              read
``stale_write_o``, ``tic_o``             out  one-clock event pulses to the host
=======================================  ===  ====================================================

The parameter ``SnapDelay`` (default 48) is the number of clocks from the
first clock of a TIC sample to the first snapshot read.

Verification
~~~~~~~~~~~~

``make -C dv/unit/ctx test`` drives the register, handoff, slew, sync, lock
and dump read ports and runs ``svr_ctx`` against behavioral engines. Each
stub channel runs a code of a fixed number of samples taken from the low 16
bits of the code increment, reports epochs with a settable latency, commits
an arm at the first epoch at least eight samples after the arm, and takes a
snapshot at the TIC sample. Each dump moves the stub's NCO words, as a loop
update would. The stub also plays the loop unit's side of the holding
register: it reads every dump at a random time after its event, makes an
overrun when a dump finds the last one unread, and checks every dump
information answer. Like an engine, it applies the command of a clock after
that clock's sample, so a snapshot does not see the command taken in its
own slot clock. It refuses commands at random, except in one case that
switches it to take every command in its slot clock as ``svr_corr`` does. It keeps the counts, NCO words and generation that the
specification predicts, and the testbench compares every record with them.
It checks:

* register access with field masks, byte strobes, read-only and write-only
  registers, and unmapped addresses;
* the start lead on both sides of the boundary, for host and handoff;
* arm refusal while a start or commit is pending and on a stopped channel,
  and ``STATUS[1]`` held until the reseed is taken;
* generation and ``STATUS`` through start, commit, stop and handoff, with the
  reseed messages and the code-before-engine order;
* loop slew forwarding and stale drops at the queue head, host slews,
  immediate writes and their refusals, and ``FLAGS[2]``;
* sync and lock status bits;
* the first TIC after an enable written in each of the three slots;
* 6 TICs with all channels running, channels with epochs on the TIC sample
  and up to two samples from it, random record-port stalls, loop slews, a
  commit and immediate writes between TICs, and a change of ``MEAS_EN``;
* starts onto a live channel with an old epoch just after acceptance, and
  with a commit that the engine makes after acceptance;
* the counts and stale flag of every dump read, including reads followed by
  the channel's next dump in the clocks before the answer;
* overruns and saturations in ``FLAGS[1:0]`` of every channel, ``OVERRUNS``,
  and the write-one-to-clear rules of ``FLAGS``;
* the record port held from the second TIC to past the third at the shortest
  period, with every record of each TIC sent or reported on ``rec_drop_o``;
* a reset in the middle of a record drain, then an access in the first clock
  the port is ready;
* a start on the lead boundary of a waiting start, host and handoff starts
  one sample and 44 samples inside it (refused), and starts in the dry run of
  the last start and behind a stopped start;
* starts reaching the code unit only after the engine, and the code unit's
  pending code at every start sample and commit of the stub;
* the reseed handshake of a commit four clocks after its engine event and of
  a handoff start seven clocks after its handshake, with the loop port
  always ready, and a single reseed for a stop applied in the clock of the
  commit's pick;
* a sync and a handoff start in each of clocks ``X`` to ``X + 3`` of a TIC
  sample for a channel of each strobe group, with the records' counts from
  before them and the handoff answer delayed by the hold;
* a loop slew pushed in each clock from four before to 22 after the
  handshake of each of 15 kinds of request (timebase read and write, stage
  read and write, ``STATUS`` read, ``FLAGS`` write, an unmapped address, host
  start, stop, arm, host slew, stale host slew, both immediate writes and a
  handoff start), with the engines taking commands in their slot clock.
  The slew must enter the engine output in the clock after it reaches the
  queue head, except in a clock in which the output is full, a host command
  enters it, or a start or stop is in its two held clocks, and starts and
  stops must issue 15, 3 and 6 clocks after their handshake;
* a host start, a stop and a handoff start applied in each of clocks
  ``X - 8`` to ``X`` on a channel of each slot, with loop slews reaching
  the queue as each is applied, the first for a channel whose slot comes
  three clocks later. The snapshot's generation and the record's counts
  must show the command when it was applied before ``X - 5`` and not show
  it otherwise, on every slot.

The target lints the unit (Verilator ``-Wall``, slang and Yosys) and runs
eight seeds on 16, 1 and 2 engines with event latencies from 1 to 8 clocks.

=====================  =======  ============  =============  ========  =========
build                  seeds    checks/run    dump answers   overruns  result
=====================  =======  ============  =============  ========  =========
16 engines             1 to 4   about 16,460  61,342-70,556  264-670   pass
1 engine               5, 6     about 7,350   about 2,530    153-158   pass
2 engines              7, 8     about 8,400   11,669-11,830  183-346   pass
=====================  =======  ============  =============  ========  =========

Across the runs, 1 to 83 dumps per run were made in the clocks between a
read of the same channel and its answer. The stalled TIC lost 45 records on
16 engines, 2 on 1 engine and 4 on 2 engines, each reported. With random
record-port stalls the longest drain of a TIC was 427 clocks.

Faults planted in copies of the RTL before the increment banks were removed
were all caught: the TIC copy taking events of the TIC sample as late, the
live count instead of the count after the event at the TIC clock, no
generation step at a commit, the lead boundary off by one (host and
handoff), the arm generation, a modulus off by one, swapped counts in the
record, no stale drop at the queue head, no start fence, the engine command
ahead of ``svr_code``, ``STATUS[1]`` cleared too early, a reseed without its
stop flag, a sync without its generation check, an immediate write accepted
in hardware mode, the TIC period off by one, the enable reload ignoring the
slot, and a port ready during the RAM clear.

On this revision, faults planted in copies of the RTL for the new features
were all caught, each by the run named: record word 8 forced to zero
(16 engines, seed 1), and on 2 engines, seed 7, the dump stale flag never
set, the dump counts taken before the dump's epoch, no dropped record
reported at a TIC, ``FLAGS[0]`` never set, ``FLAGS[1]`` never set, and
``OVERRUNS`` never counting.

For the start window, the TIC hold and the reseed schedule, four faults
were planted in copies of the RTL and each failed the 16-engine run with
seed 1, with the new cases then placed before the flag test:

* no refusal of a start inside a waiting start's lead (host and handoff
  cases of the start window test);
* starts sent to the code unit before the engine (the stub's order check,
  and its pending-code check at the commit that the start fence test makes
  before the restart reaches the engine);
* no TIC hold and no assertion on it (record counts of the TIC window test,
  36 errors);
* the reseed request cleared at the pick, as before (a second reseed for the
  stop applied in the clock of the commit's pick).

For the hold of starts and stops before the TIC sample, the new case was
run on 1 engine, seed 5, against two copies of the RTL:

* the RTL before the change, with the case's boundary moved back to ``X``
  and without its loop slews. A host start or stop applied in ``X - 4`` was
  missing from the snapshot of the slot-0 channel, in ``X - 3`` from slots 0
  and 1, and in ``X - 2`` and ``X - 1`` from every slot. A handoff start was
  missing from slot 0 from ``X - 5`` on (30 snapshot errors). The count
  errors of that run are not counted, because that version of the case did
  not yet set the expected counts of the channels not under trial;
* the RTL with loop slews allowed into the engine output while a host
  command is prepared. The assertion on a start or stop waiting for an
  engine in a TIC sample fired at the first trial in ``X - 6``.

The case of loop slews beside host requests was run alone after reset on 1
engine, seed 5, where its 405 trials pass (20 slews wait, each for a start or
stop or a full output). Against the RTL before the narrower hold it fails
with 295 errors, in every kind of request. With the change, the whole
testbench was run without coverage outside ``make`` on 1 engine (seeds 5 and
6, event latencies 5 and 2) and on 2 engines (seed 7, latency 7), with no
error. The 16-engine runs and the instrumented runs of ``make -C dv/unit/ctx
test`` were not completed on this revision.

With the channel banks and the last start in the staging RAM, the unit was
run through ``make -C dv/unit/ctx e1_s5`` (1 engine, seed 5, latency 5, with
coverage) on the banks alone. The final RTL was run without coverage on 1
engine five times, with seed and latency 5 and 5, 5 and 1, 6 and 2, 9 and 8,
and 11 and 3, each with 9,456 to 9,465 checks and no error. On 2 engines it
passed ``make -C dv/unit/ctx e2_s7`` without coverage and three more runs
(seed and latency 8 and 4, 12 and 1, 13 and 8), each with about 10,510
checks. On 16 engines it passed ``make -C dv/unit/ctx e16_s1`` without
coverage and the seeds and latencies of ``e16_s2`` to ``e16_s4`` on the
same binary, each with about 18,570 checks. The instrumented ``make -C
dv/unit/ctx test`` then passed its lint and all eight runs (18,568 to
18,576 checks on 16 engines, 9,461 on 1 and about 10,505 on 2).

On the top-level small build these tests passed on the same RTL:
``ctx_registers``, ``ctx_tic_enable``, ``ctx_start_arm``,
``start_waiting``, ``tic_start_split``, ``commit_reseed``,
``ctx_reset_tic``, ``ctx_tic_traffic``, ``handoff_commit``,
``tic_period_change``, ``sample_hi_latch``, ``slew_behind_stop``,
``start_fence``, ``start_reseed_clock``, ``tic_epoch``,
``commit_slew_dump`` and ``track_bpsk1``, each with the seed of its entry in
the run list. The other top-level tests were not run on it.

With the state reads on the select of the checks, the same seventeen
top-level tests passed again, and the unit passed its lint and, without
coverage, ``e16_s1``, ``e16_s2``, ``e2_s7``, ``e2_s8``, ``e1_s5`` and
``e1_s6``. The instrumented ``make -C dv/unit/ctx test`` was not run on
that revision.

With a stop leaving the start pending, the instrumented ``make -C
dv/unit/ctx test`` passed its lint and all eight runs (18,560 to 18,568
checks on 16 engines, 9,459 and 9,463 on 1, 10,510 and 10,511 on 2). On the
top-level small build, ``stop_first_epoch`` fails against the RTL before
the change, where the stops applied one to seven clocks before the first
epoch's event leave ``EPOCH`` and the next record at primary count 1, and
passes with it. ``ctx_registers``, ``ctx_tic_enable``, ``ctx_start_arm``,
``start_waiting``, ``tic_start_split``, ``commit_reseed``,
``ctx_reset_tic``, ``ctx_tic_traffic``, ``handoff_commit``, ``stop``,
``dump_epoch_counts``, ``second_start``, ``slew_behind_stop``,
``start_fence``, ``tic_epoch``, ``tic_period_change``, ``irq``,
``latency_host_cmds``, ``meas_ring_full`` and ``ring_decerr`` passed on
the same RTL, each with the seed of its entry in the run list.

The testbench has no reference model: the expected values come from the
stub's own reading of the specification. Its cases have not been checked
against the top-level reference model.
