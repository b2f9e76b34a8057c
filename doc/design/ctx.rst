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
``svr_ctx_chan``        one per channel: generation, pending start and commit, loop
                        settings and epoch moduli in force, epoch counters and their
                        TIC copy
``svr_ctx_cmd``         order of commands to ``svr_code`` and the engines, loop
                        slew queue
``svr_ctx_meas``        snapshot reads after a TIC and the measurement records
``svr_ctx``             staging RAM and reseed arbiter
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

The stage registers live in one ``svr_ram_1p`` of 32-bit words, 16 words per
channel at address ``16 x channel + word``. After reset the RAM is written
with zeros, one word per clock. The collector reads the RAM in the clocks the
register block leaves free. The slew and sync ports are ready from the third
clock after reset, and the register and handoff ports when the clear ends.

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

Channel blocks
~~~~~~~~~~~~~~

A channel block applies, in one clock, the engine event of its slot, then a
reseed handshake, then the operation from the register block. Each channel
holds one reseed request. A start, a commit epoch or a stop sets it, and a
round-robin arbiter moves one request per clock into the output register.
The message carries the state at that moment (channel, generation, loop
settings, ``stop`` when the channel is not running), so requests that meet
before the message leaves merge into one.

Commands
~~~~~~~~

Starts, arms and stops go to ``svr_code`` first, and the engine command is
loaded only after ``svr_code`` has taken it, so the code unit holds the
pending code at least one clock before the engine can use it. Commands from
the register block go ahead of queued loop slews. The engine output holds one
command until the engine takes it in the channel's slot.

Measurement collector
~~~~~~~~~~~~~~~~~~~~~

The collector latches ``MEAS_EN``, the TIC sample and the sequence at the
TIC, waits ``SnapDelay`` clocks and takes the enabled channels in ascending
order. For each it reads the snapshot, the two increments of the bank in
force at the TIC and the TIC copy of the counters, and builds the record. The
next channel is fetched while the current record is sent. The TIC copy of
the counters also takes events that arrive after the TIC but carry a sample
at or before it, so the copy does not depend on the engine's event latency
as long as the events arrive within ``SnapDelay`` clocks.

Timing
~~~~~~

Wide sums and compares sit directly between flops. The TIC generator uses a
countdown, the start lead check is registered a clock before it is used, the
reseed arbiter picks a channel one clock before its state is read, and the
slew drop count runs a clock behind the drops. Mapped by Yosys to two-input
gates with a Kogge-Stone carry tree, the deepest path of the default build is
30 gate levels (the TIC countdown). ``make synth`` finds the plain worst path
at the TIC flop, which fans out into the per-channel state of all 48
channels.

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
``stale_write_o``, ``tic_o``             out  one-clock event pulses to the host
=======================================  ===  ====================================================

The parameter ``SnapDelay`` (default 48) is the number of clocks from the
first clock of a TIC sample to the first snapshot read.

Verification
~~~~~~~~~~~~

``make -C dv/unit/ctx test`` drives the register, handoff, slew, sync and
lock ports and runs ``svr_ctx`` against behavioral engines. Each stub channel
runs a code of a fixed number of samples taken from the low 16 bits of the
code increment, reports epochs with a settable latency, commits an arm at the
first epoch at least eight samples after the arm, and takes a snapshot at the
TIC sample. The stub also keeps the counts, increments and generation that
the specification predicts, and the testbench compares every record with
them. It checks:

* register access with field masks, byte strobes, read-only and write-only
  registers, and unmapped addresses;
* the start lead on both sides of the boundary, for host and handoff;
* arm refusal while a start or commit is pending and on a stopped channel,
  and ``STATUS[1]`` held until the reseed is taken;
* generation and ``STATUS`` through start, commit, stop and handoff, with the
  reseed messages and the code-before-engine order;
* loop slew forwarding and stale drops (on entry and in the queue), host
  slews, immediate writes and their refusals, and ``FLAGS``;
* sync and lock status bits;
* the first TIC after an enable written in each of the three slots;
* 6 TICs with all channels running, channels with epochs on the TIC sample
  and up to two samples from it, random record-port stalls, loop slews, a
  commit and immediate writes between TICs, and a change of ``MEAS_EN``;
* starts onto a live channel with an old epoch just after acceptance, and
  with a commit that the engine makes after acceptance;
* a reset in the middle of a record drain, then an access in the first clock
  the port is ready.

The target lints the unit (Verilator ``-Wall``, slang and Yosys) and runs
eight seeds on 16, 1 and 2 engines with event latencies from 1 to 8 clocks.

=====================  =======  ===========  =========
build                  seeds    checks/run   result
=====================  =======  ===========  =========
16 engines             1 to 4   about 6,010  pass
1 engine               5, 6     about 1,075  pass
2 engines              7, 8     about 1,470  pass
=====================  =======  ===========  =========

With random record-port stalls the longest drain of a TIC was 353 clocks.
Faults planted in copies of the RTL were all caught: the TIC copy taking
events of the TIC sample as late, the live count instead of the count after
the event at the TIC clock, no generation step at a commit, the lead boundary
off by one (host and handoff), the arm generation, a modulus off by one, the
wrong increment word or bank, swapped counts in the record, no stale drop at
the queue head, no start fence, the engine command ahead of ``svr_code``,
``STATUS[1]`` cleared too early, a reseed without its stop flag, a sync
without its generation check, an immediate write accepted in hardware mode,
an immediate write into the bank not in force, the TIC period off by one, the
enable reload ignoring the slot, and a port ready during the RAM clear.

The testbench does not cover a TIC that finds the collector busy, and it has
no reference model: the expected values come from the stub's own reading of
the specification.
