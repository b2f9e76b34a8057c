Channel context unit (svr_ctx)
==============================

``svr_ctx`` keeps time for the whole block and owns the life of every
channel. It counts samples and slots, generates the TIC, holds the stage
registers, turns host and search-engine requests into channel commands,
filters slews by generation, counts prompt epochs and drains the TIC
snapshots into measurement records.

The unit is split into six blocks that share one package
(``svr_ctx_pkg``):

* ``svr_ctx_timebase`` holds the sample and slot counters, the TIC
  generator and the registers of the timebase block.
* ``svr_ctx_regs`` serves the register port and the handoff port, one
  request at a time, and runs starts, arms, stops, host slews and
  immediate writes.
* ``svr_ctx_chan`` is instantiated once per channel. It holds the
  generation, the pending start and commit, the loop settings and epoch
  moduli in force, the epoch counters and their TIC copy.
* ``svr_ctx_cmd`` orders commands to ``svr_code`` and the engines and
  queues the loop slews.
* ``svr_ctx_meas`` reads the snapshots after a TIC and sends the records.
* ``svr_ctx`` ties them together with the staging RAM and the reseed
  arbiter.

Ports
-----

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
``stale_write_o``, ``tic_o``             out  one-clock event pulses to the host
=======================================  ===  ====================================================

The parameter ``SnapDelay`` (default 48) is the number of clocks from the
first clock of a TIC sample to the first snapshot read.

Timebase and TIC
----------------

The slot counter runs 0, 1, 2 and the 48-bit sample counter advances when
slot 2 ends. Both start at zero in the first clock after reset. The TIC
flag of ``time_o`` is high for the three clocks of the TIC sample, and
``tic_o`` pulses in its slot 0.

The generator counts down the sample ends left before the TIC rather than
comparing the sample counter with an absolute TIC sample, so no 48-bit adder
sits in front of it. A ``TIC_CTRL`` write that sets the enable while it was
clear loads the countdown so that the first TIC comes ``TIC_PERIOD``
samples after the sample of the write's handshake, and clears ``TIC_SEQ``.
The write reaches the timebase one clock after its handshake, which may
already be the next sample, so the load value depends on the slot. Each TIC
adds one to ``TIC_SEQ`` and reloads the countdown from ``TIC_PERIOD``.

Register block
--------------

The register block takes one request at a time. A handoff start waiting in
the same clock as a host access goes first. Every request records the
sample of its handshake, which is the reference for the start lead rule and
for ``TIC_CTRL``.

Timebase registers are answered two clocks after the handshake. Stage
registers take one staging RAM access. A ``CONTROL`` write of a start reads
the ten stage words, checks the lead and applies the start to the channel
14 clocks after the handshake. An arm reads six words. Host slews and
immediate writes read ``CMD_GEN`` first. The response is sent only after
the resulting command has left for the engines, so a later read always sees
its effect.

Staging RAM
-----------

The stage registers live in one ``svr_ram_1p`` of 32-bit words, 16 words
per channel at address ``16 x channel + word`` (768 words in the default
build). After reset the RAM is written with zeros, one word per clock, and
the register and handoff ports stay closed until that is done. The
collector reads the RAM in the clocks the register block leaves free.

=====  ========================  =========================================
word   contents                  written by
=====  ========================  =========================================
0-9    ``STAGE_CODE`` to         host, with the field masks of the
       ``START_FRAC``            register map
10     ``CMD_GEN``               host
12-13  carrier and code          start and arm (bank not in force),
       increment, bank 0         immediate writes (bank in force)
14-15  the same, bank 1          as above
=====  ========================  =========================================

Each channel flips its bank at the start's first epoch and at a commit
epoch, so the bank in force holds the increments of the last start or
commit that has taken effect, updated by immediate writes.

Channel state
-------------

A channel block applies, in one clock, the engine event of its slot, then a
reseed handshake, then the operation from the register block. The
generation is incremented by a start, by a stop, and by the committed
event of an armed commit.

``STATUS`` is built as follows:

====  ============================================================
bit   meaning
====  ============================================================
0     set when a start is applied, cleared by a stop
1     set by an arm, cleared when ``svr_loop`` accepts a reseed that
      carries the commit's generation
2     set when a start is applied, cleared by the start's first epoch
15:8  generation
16    hardware loops in force
17    ``lock_status_i`` phase lock
18    ``lock_status_i`` code lock
19    ``lock_status_i`` bit sync, or the bit sync set by ``sync_i``
20    ``lock_status_i`` secondary sync, or the secondary sync set by
      ``sync_i``
====  ============================================================

Each channel holds one reseed request. A start, a commit epoch or a stop
sets it, and a round-robin arbiter moves one request per clock into the
output register. The message carries the state at that moment (channel,
generation, loop settings, ``stop`` when the channel is not running), so
requests that meet before the message leaves merge into one.

Commands
--------

Starts, arms and stops are handed to ``svr_code`` first. The engine command
is loaded only after ``svr_code`` has taken it, so the code unit holds the
pending code at least one clock before the engine can use it. Commands from
the register block go ahead of queued loop slews. The engine output holds
one command until the engine takes it in the channel's slot.

Loop slews are checked against the channel's generation on entry and again
at the head of the four-entry queue. A stale slew is dropped and counted in
``SLEW_DROPS``.

Epoch counters
--------------

Each channel block counts the epoch events of its slot. The primary count
wraps at M1 and the secondary count advances when the primary wraps and
wraps at M2. A modulus of zero counts 256 states. The moduli come from
``STAGE_EPOCH`` at a start or arm and are put in force when the start is
applied or at the commit epoch.

At the first clock of a TIC sample each channel copies its counts into a
TIC copy. Events that arrive later but carry a sample at or before the TIC
sample update the copy as well. The copy is therefore the count after
every epoch up to and including the TIC sample, whatever the engine's
event latency, as long as the events arrive within ``SnapDelay`` clocks.

Measurement records
-------------------

The collector latches ``MEAS_EN``, the TIC sample and the sequence at the
TIC and waits ``SnapDelay`` clocks. It then takes the enabled channels in
ascending order. For each one it reads the snapshot, the two increments of
the bank in force at the TIC and the TIC copy of the counters, and builds
the 64-byte record. The next channel is fetched while the current record
is sent, so a record leaves every four clocks when the record port does
not stall, and the 48 records of a TIC are out about 250 clocks after the
TIC. With the random record-port stalls of the testbench the longest drain
was 353 clocks.

Timing
------

Wide sums and compares sit directly between flops. The TIC generator uses a
countdown, the start lead check is registered a clock before it is used,
the reseed arbiter picks a channel one clock before its state is read, and
the slew drop count runs a clock behind the drops. Mapped by Yosys to
two-input gates with a Kogge-Stone carry tree, the deepest path of the
default build is 30 gate levels (the TIC countdown). No place and route
has been run on the unit.

Rules settled here
------------------

These rules complete the interface specification where it leaves a choice
open. Sample ``n`` below is ``time_o.sample`` in the clock of the request's
handshake (``reg_req_valid_i && reg_req_ready_o`` or
``start_valid_i && start_ready_o``).

* A start, from the host or from a handoff, is accepted when
  ``START_SAMPLE >= n + 64``. Otherwise the host gets SLVERR and the search
  engine gets ``accepted = 0``, and nothing changes.
* The handoff answer comes five clocks after the handshake. ``now`` is
  ``n``. ``gen`` is the new generation when the start is accepted and the
  current one when it is not. ``start_i.gen`` is ignored. A handoff takes
  its epoch moduli from the channel's ``STAGE_EPOCH`` and its loop settings
  from ``start_i.loops``.
* A start is applied to the channel 14 clocks after the handshake (host)
  or four clocks after it (handoff). A commit epoch whose event reaches
  ``svr_ctx`` before that clock is counted, so the generation then rises
  by two in all.
* For 32 samples after a start is applied, every engine event of that
  channel is ignored, because it belongs to the previous use. ``svr_corr``
  must deliver those events within that time. The start's own first epoch
  cannot fall inside this window, since it comes at least 64 samples
  after ``n``.
* The first epoch after a start is reported as committed. It clears
  ``STATUS[2]``, sets both counts to zero and does not change the
  generation, which the start already raised.
* An arm is refused with SLVERR while ``STATUS[1]`` or ``STATUS[2]`` is set
  and also when the channel is not running, because a stopped channel has
  no epoch at which a commit could take effect.
* The arm command carries the generation the commit will give (current
  plus one). Start and stop commands carry the new generation. Host slews
  and immediate writes carry ``CMD_GEN``.
* At a commit epoch the counts advance under the old moduli, and the new
  moduli apply from the next epoch. The counts continue through a commit,
  because the code phase is continuous at an epoch.
* A sync from ``svr_lock`` applies only if its generation is current and
  the generation does not change in the same clock. It sets the primary
  count and the held sync flags. It does not change the TIC copy. The held
  flags are cleared at every generation change.
* ``CONTROL`` with exactly one of bits 0 to 2 set acts. With none set it is
  answered OKAY and does nothing. With more than one set it is answered
  SLVERR and does nothing. Write-only registers ignore the byte strobes.
  Reads of write-only registers return zero and writes to read-only
  registers are ignored, both with OKAY.
* ``SLEW`` is moved into the 2^-32 chip units of the command by a left
  shift of 12 bits, keeping the sign in the 44-bit field.
* A host slew or immediate write whose ``CMD_GEN`` differs from the
  generation at the time of the check answers SLVERR, sets ``FLAGS[2]`` and
  pulses ``stale_write_o``. An immediate write with a current generation on
  a channel with hardware loops answers SLVERR and sets no flag.
* ``SLEW_DROPS`` at ``0x0101C`` is a read-only 32-bit count, wrapping, of
  loop slews dropped as stale.
* ``TIC_PERIOD`` values below 1,024 samples are refused with SLVERR and the
  register keeps its value. A period written while the generator runs
  applies from the TIC after the next one. Writing ``TIC_CTRL`` to 1 while
  it is 1 does nothing. The first TIC after an enable carries sequence 1.
* ``MEAS_EN`` is sampled at the TIC. Bits of channels the build lacks read
  as zero. Records go out in ascending channel order.
* Word 0 of a measurement record takes the generation and running flag from
  the snapshot. Word 1 carries zero in the lost field for the record writer
  to fill. Words 8 and 9 are the increments of the bank in force at the TIC
  sample.
* ``svr_corr`` must have written every snapshot and delivered every event
  of the TIC sample within ``SnapDelay`` (48) clocks of the TIC's first
  clock.
* If a TIC arrives while the collector is still busy, the record on the
  port is completed, the rest of the old TIC is not sent, and the new TIC
  is drained. An assertion fires, because with the minimum period of
  1,024 samples this takes more than 2,800 clocks of record-port stall.
* After reset ``slew_ready_o`` and ``sync_ready_o`` rise in the third
  clock. The register and handoff ports open when the staging RAM clear
  ends, 16 clocks per channel after reset (768 clocks in the default
  build). Stage registers read as zero until written.

Verification
------------

The unit testbench (``dv/unit/ctx``) drives the register, handoff, slew,
sync and lock ports and runs ``svr_ctx`` against behavioral engines. Each
stub channel runs a code of a fixed number of samples taken from the low 16
bits of the code increment. It reports epochs with a settable latency,
commits an arm at the first epoch at least eight samples after the arm,
and takes a snapshot at the TIC sample. The stub also keeps the counts,
increments and generation that these rules predict, and the testbench
compares every record with them. It checks:

* register access with field masks, byte strobes, read-only and
  write-only registers, and unmapped addresses;
* the start lead on both sides of the boundary, for host and handoff;
* arm refusal while a start or commit is pending and on a stopped
  channel, and ``STATUS[1]`` held until the reseed is taken;
* generation and ``STATUS`` through start, commit, stop and handoff,
  with the reseed messages and the code-before-engine order;
* loop slew forwarding and stale drops (on entry and in the queue),
  host slews, immediate writes and their refusals, and ``FLAGS`` W1C;
* sync and lock status bits;
* the first TIC after an enable written in each of the three slots;
* 6 TICs with all channels running, channels with epochs on the TIC
  sample and up to two samples from it, random record-port stalls, loop
  slews, a commit and immediate writes between TICs, and a change of
  ``MEAS_EN``;
* starts onto a live channel with an old epoch just after acceptance,
  and with a commit that the engine makes after acceptance;
* a reset in the middle of a record drain, then an access in the first
  clock the port is ready.

``make -C dv/unit/ctx all`` lints the unit (Verilator ``-Wall``, slang and
Yosys) and runs eight seeds on 16, 1 and 2 engines with event latencies
from 1 to 8 clocks.

=====================  =======  ===========  =========
build                  seeds    checks/run   result
=====================  =======  ===========  =========
16 engines             1 to 4   about 6,010  pass
1 engine               5, 6     about 1,075  pass
2 engines              7, 8     about 1,470  pass
=====================  =======  ===========  =========

Faults planted in copies of the RTL were all caught: the TIC copy taking
events of the TIC sample as late, the live count instead of the count after
the event at the TIC clock, no generation step at a commit, the lead
boundary off by one (host and handoff), the arm generation, a modulus off
by one, the wrong increment word or bank, swapped counts in the record, no
stale drop at the queue head, no start fence, the engine command ahead of
``svr_code``, ``STATUS[1]`` cleared too early, a reseed without its stop
flag, a sync without its generation check, an immediate write accepted in
hardware mode, an immediate write into the bank not in force, the TIC
period off by one, the enable reload ignoring the
slot, and a port ready during the RAM clear.

The testbench does not cover a TIC that finds the collector busy, and
there is no reference model. The expected values come from the stub's own
reading of these rules.
