Correlator engines (svr_corr)
-----------------------------

``svr_corr`` holds ``Cfg.Engines`` identical engines. Each engine is a barrel
pipeline that serves the three channels of its slots, one channel sample per
clock. The state of a channel travels with it around a ring of three stage
registers: the stage 0 register holds the channel of the slot clock, stage 1
and stage 2 hold the channels of the two slot clocks before, and stage 2
writes the state after its sample back into stage 0 for the channel's next
slot clock. Every recurrence (code phase, carrier phase, slew remainder,
guard, noise generator, accumulators) therefore closes once per sample
period, and no stage selects among the three channels. The running
integrations travel around a second ring in the accumulator, so the adders
of stage 2 also read one register.

Only the dump holding registers and their valid flags, which the loop unit
reads by channel, stay in per-slot arrays. The TIC snapshots, which the
context unit reads by channel, ride a third ring of three registers in step
with the channel state. Every engine registers its own copy of the time and
of the command and update words, which reach stage 1 one clock after they
are taken. The generation compares and the slew sum are formed there. Stage 1 also decides the source of
every field of the write-back (the sample's own advance, the staged set,
the command or the update), because stage 2 holds the same channel one
clock later. Stage 2 is then one select of registered values per field.

==========================  ==================================================
file                        contents
==========================  ==================================================
``svr_corr.sv``             engines, command and update routing, read muxes,
                            pulses and the miss count
``svr_corr_engine.sv``      time and command copies, state ring, start,
                            commit, write-back, event, snapshot ring
``svr_corr_nco.sv``         slew step, code advance, epoch, carrier and cycles
``svr_corr_arms.sv``        arm phases, window lookup, replicas, products
``svr_corr_wipe.sv``        16-phase carrier wipe-off
``svr_corr_accum.sv``       integration ring, saturating accumulate, dump
                            holding registers
``svr_corr_window.sv``      armed notices, landing buffer and credits, ring
                            entry choice, word requests and their queue
==========================  ==================================================

Chip windows
~~~~~~~~~~~~

The chip window of a channel is a field of its state and travels around the
ring with it, so the arms read it from the stage 1 register and no stage
selects among channels. Per component it holds a ring of four words, each
with its word index, and words 0 and 1 of the pending code. The stamps of
the current and pending code, the pending length, the recorded word of the
earliest arm and the words still to be requested sit beside them.

* Stage 1 picks the landing entry of the slot in flight, compares its stamp
  and bank with the channel's and chooses the ring entry it may take. It
  also finds whether the earliest arm has entered a new word and whether
  the latest arm is two words behind it.
* Stage 2 writes the landed word, frees its entry, swaps the pending words
  into the ring at a commit or first epoch, takes the slot's armed notice
  and pushes at most one current-word request into the queue.

The refill check asks for word ``k + 2`` only when the earliest arm enters
word ``k``. Its only record of a request is the request itself while it
waits to be queued, and a word is never asked for twice in one pass. A negative slew step is clamped at
minus the code increment, so it stops the code but never moves it back,
and the fastest code with the full slew step moves less than one chip per
sample. ``a_lead_forward`` checks that the lead word stays or advances by
one word while a channel tracks.

The check does not look at the ring. A Gold stream of ``svr_code`` makes a
word only from word 0 or as the successor of the word it made last, so
each component must ask for every word of every pass in order. On codes
of four and five words the ring can still hold the previous pass's copy of
word ``k + 2``, and skipping that request would make the next one a Gold
miss. A 128-chip code therefore asks for each of its words again on every
pass, and a new copy lands in the entry of the old one. ``a_stream_order``
checks at the request port that every request of a component under one
stamp is word 0 or the successor of the one before.

An entry also waits while a request of the previous entry is not yet
queued, because the next entry would overwrite it. Only current words use
the channel's push, one per sample, so the wait lasts a sample unless the
queue is full. ``a_ahead_pushed`` checks in stage 2 that no unqueued
request is replaced. The channel state passes from stage 1 to stage 2
unchanged, so it guards the stage-1 wait condition and nothing more.

A start or stop clears the pending notice of the channel, so a start whose
own notice is late cannot switch to the notice of an earlier arm. This
relies on the command order of ``svr_ctx``, which sends a start or stop to
the engine before ``svr_code``. An arm goes to ``svr_code`` first, so its
notice can arrive before the arm and is kept.

We place a landing word by choice of entry rather than by word index,
because a ring of four cannot hold the words on both sides of the period
wrap when the word count is not a multiple of four. The entry may be any
one that holds none of the kept words, which run from the word of the
latest arm (VL, or L when E and L lie outside VE and VL) through two ahead
of the word of the earliest arm. Protecting only the three words behind
the landing word would let a word that lands late evict the next word
after the refill check had already found it in the ring. ``a_ring_once``
checks that no ring holds a word index twice.

The latest arm trails the earliest by twice the larger offset, less than 4
chips, so it reads the earliest arm's word or the one before. The
exception is the wrap of a code of ``W`` words whose last word holds 2 or
3 chips. When the earliest arm enters word 0, the latest arm can still be
in word ``W - 2``. The arms then read words ``W - 2``, ``W - 1`` and 0,
word 1 was asked for on entering ``W - 1``, and entering word 0 would ask
for word 2, which makes five words for four entries. The window therefore
defers that entry while the latest arm is two words behind. It neither
records the new lead word nor asks for a word, and it does not keep the
word two ahead. The first sample with the latest arm in word ``W - 1``
enters word 0 and asks for word 2. The recorded lead is ``W - 1`` and the
lead word is 0 during the deferral, so ``a_lead_forward`` holds.
``a_defer_at_wrap`` checks that a deferral occurs only at this wrap.

The deferral costs no margin. It ends when the latest arm leaves word
``W - 2``, which is twice the offset less the 2 or 3 chips of the last word
(under 2 chips) after the earliest arm entered word 0. Word 2 is first read
when that arm enters word 2, 64 chips after it entered word 0, so the
request has more than 62 chips.
The tightest requests are those made on entering ``W - 2`` (word 0) and
``W - 1`` (word 1), because both words are first read 34 chips later when
the last word holds 2 chips. The due time of a queued word is set for
that lead. The word two ahead must not be kept during the deferral on a five-word code (130 or 131 chips). There
word 1 takes the entry of word 2 from the previous pass, and word 1 can
land during the deferral. Keeping word 2 would leave it no entry. Word 2
is asked for when the deferral ends. If word 1 lands only after that, it
takes the entry of word 3, and the new word 2 replaces the old copy.

After a commit or first epoch the ring holds words 0 and 1 and two empty
entries, and a late arm still behind chip 0 reads no word. Its phase
wraps into the last two chips of the new code, because an offset is below
2 chips and no last word holds fewer than 2, so its word is ``W - 1``.
That is the word behind the earliest arm's word 0, which is kept anyway,
so the blocked arm neither defers the request for word 2 nor keeps an
extra word. ``a_blocked_in_last_word`` checks where it wraps.

Word requests
~~~~~~~~~~~~~

The pending words of a notice are not queued. They stay as wanted bits in
the channel state, and every clock the engine looks at the wanted bits of
the channels in its three stage registers, which hold the latest state of
the three channels. A newer notice, a start or a stop rewrites the bits,
so the words of a replaced code that were not yet requested vanish and
take neither queue room nor a decision of ``svr_code``. A word presented
from stage 0 or 1 rides along in taken bits beside the next stage
registers until the channel's stage-2 write-back clears it in the state,
and one presented from stage 2 is cleared in that write-back, so the
stage-0 state never holds a word already asked for. A channel whose newer
notice still waits in the notice register presents no pending word,
because ``svr_code`` has already rewritten the entry. The stage-2 channel
is offered even in a clock whose notice, start, stop or switch rewrites
its words, because leaving it out would put those events on the path to
the queue. A word offered in the clock of a notice, start or stop is stale
and dropped by ``svr_code``, and one offered at a switch lands in the
ring. A choice limited to stages 0 and 1 would starve a channel whenever the head
is always reloaded in its stage-2 clock, which the return of credits can
lock in. A rest word of a channel goes before its pending words.

Current words go into one queue of 12, two per channel and component,
because at a commit the requests made at the old code's wrap are still
queued when the new code's follow. At a commit the old code's wrap makes
at most two requests per component (words 1 and 2), and the deferred one
falls before the commit epoch or is dropped at the switch. The head of the
queue is dropped as soon as its code is no longer current, with the stamp
and live bits taken from the stage register that holds its channel, so the
requests left by a commit or a stop take no decision slot.

A start is held while its start sample is more than 64 samples ahead,
because the host can replace it until then, and every word fetched for a
replaced start is generator time lost to the other channels. The engine
tells this from a flag that stage 1 works out from the channel's mode,
its start sample and the sample, and stage 2 keeps in the window. A start
at the least lead is released at once.

The engine presents the request that is due first. A request is due at
the latest clock at which it can still be decided in time at the fastest
code (0.4375 chip a sample, a chip in 6.9 clocks and a word in 219):

==============  =========  ===============================================
request         due after  reason
==============  =========  ===============================================
start, word 0   120        a start at the least lead reaches its first
                           epoch 192 clocks after it is taken, and the
                           notice and one Gold word take about 50 of
                           them, and 20 are left for a word decided
                           just ahead of it
arm, word 0     390        the commit guard of 64 chips lasts 439 clocks,
                           less the notice and one Gold word
word 1          +218       one word after the word 0 of its notice
current word    205        read 34 chips (233 clocks) after the entry
                           that asks for it at the wrap of a code whose
                           last word holds 2 chips, less one Gold word,
                           and the same for both components
==============  =========  ===============================================

A strict order of words 0, words 1 and current words would let a host that
restarts two channels of an engine again and again keep the Gold
generator busy with words 0, so that the third channel never gets its
current words. With due times a queued word is passed only by the words
0 of starts released up to 85 clocks after it was queued, by arms' words
0 noticed at least 185 clocks before it, by words 1 due earlier and by the
queued words ahead of it. Held starts cost nothing until they are
released, and the host can replace a released start only in the sample
of its release. Words 0 of starts
leave ahead of words 1 of notices taken up to 218 clocks earlier, so
three channels started together at the least lead get their six words 0
first. A word 1 still wanted at the commit or first epoch becomes a rest
word of the current code with its due time, and the channel's queued
words wait behind it, so word 2 never overtakes word 1 in a Gold stream.

Due times are counted on an 11-bit clock and compared modulo 2,048. Every
due time lies at most 608 clocks ahead, so the order is exact until a
request is overdue by more than 400 clocks, and beyond that only the order
suffers, never a request. The presented request is registered, so a
request that came due never replaces one that waits for ready. Stale words
keep their credit path, because the landing entry is freed whether the
word is written or dropped.

Pipeline
~~~~~~~~

``T0`` is the slot clock of sample ``n``. The slew clamp is decided in stage
0 as two flags (remainder plus increment below zero, remainder above 1/16
chip), so stage 1 adds a single operand to the fraction and selects the
remainder and the merged slew by those flags.

=====  ========  ===========================================================
stage  clock     work
=====  ========  ===========================================================
0      T0        from the stage 0 register: match the start sample, clamp
                 the slew step, add the fraction and the code increment,
                 add the pending slew to the remainder, form the chip index
                 after 0, 1 and 2 chips with its wrap and the guard after 0,
                 1 and 2 chips, add the carrier increment, form the five arm
                 phases modulo the code length, select and wipe the band
                 sample
1      T0+1      add the slew step and select the chip by the carry, detect
                 the epoch, subtract the step from the merged remainder with
                 saturation, step the noise generator, decide dump, drop,
                 commit and dry-run epoch, look the arm chips up in the
                 window, form subcarriers and replicas, select the signed
                 product of every arm, take the rail flags of the
                 integration, sum the pending slew and the command's slew,
                 compare the command and update generations, choose the
                 source of every write-back field, register the event
2      T0+2      add the products into the integration from the ring with
                 saturation, write or drop the dump, select every field of
                 the state from its chosen source and write it into stage
                 0, take the TIC snapshot, and form the saturation flag of
                 the event
=====  ========  ===========================================================

Per channel the ring carries the mode (idle, waiting for the start sample,
dry run, tracking), generation, carrier phase, increment and cycle count,
code chip, fraction, increment and length, slew remainder and pending slew,
arm offsets, modulation, band, noise generator state, the staged words of a
start or commit with the start sample and phase, and the commit guard. The
integration ring carries the 14 accumulators, the blanked count, the
saturation flag and the overrun flag.

The event of sample ``n`` leaves a register in ``T0 + 2``, except its
``saturated`` bit. The last sample of an integration is added in ``T0 + 2``,
so that bit is formed from the accumulator adders of the same clock and
reaches the port through one AND gate. The holding register is checked in
stage 1 against the decoded dump read of the same clock. The result is
registered as the event's dump flag and, per slot, as two write enables
that each load about half of the holding register. The second copy is
active low with a reset value of ones, because Yosys merges identical flops.

The products of every arm are registered with the replica sign already
applied. The 18 signed multiples of the wiped sample (0, ±1, ±13, ±19, ±25
for each rail) are formed in parallel with the window lookup, so the replica
only selects one, and the accumulate of stage 2 is a single add and clip.

Because the engine event arrives in ``T0 + 2``, ``svr_code`` has one clock to
present the new code's words in the slot clock of sample ``n + 1`` after a
committed event.

Routing
~~~~~~~

``svr_corr`` decodes the channel of a command, update or read into a
one-hot engine vector and a slot. The slot comes from a 64-entry table and
the engine from two compares per engine, so no divider is built. A command
or update is accepted when its slot is the slot of the clock. Every signal
the routing sends to an engine is decoded from the ports in that clock and
registered inside the engine, so no flop of the routing fans out to the
engines and no path runs from the routing into an engine's logic. The
engine takes the accept of its own command or update, with the word, into
registers that stage 1 reads a clock later. A dump read frees the holding
register of its channel in the clock of the request, as the holding-register
rule requires, so the engine's valid flags take the decoded read straight
from the port. The engine registers the read and selects the data a clock
later, the routing ORs the sixteen engines and registers the result, which
gives the two-clock read latency. Reads that are not valid decode to no
engine, so an engine not read drives zeros.

A snapshot flag names the stage of the snapshot ring that holds the channel
in the clock after the request. That is stage 1 when the channel's slot is
the slot of the request clock, stage 0 when it is the next slot and stage 2
otherwise. The ring holds the same snapshot as a per-slot array written in
the same clock, so the read data and latency are those of the interface.

The engine is one module for all sixteen instances. Its index, which only
seeds the noise generator of a start, is a port tied at the instance. The
unit is synthesized as that module and the routing around it, so the
registers of the engines stay apart by structure. When the unit was
flattened, ``opt_merge`` merged the sixteen identical copies of the time
register and the decodes behind them into one flop that drove every
engine (570 loads on the slot decode of the snapshot enables).

The overrun, saturation and window-miss pulses are the OR of the engines,
registered once. The miss count adds the number of engines that missed in
a clock one clock after the pulse, so the sum over 16 engines and the
16-bit saturating count sit in separate clocks.

Timing
~~~~~~

We timed the unit at the slow corner (10.182 ns) with ``make -C syn synth
UNITS="dfe corr rsmp fft acq host lock"`` on ``7cce723``, and its RTL has
not changed since. The same run times one engine on its own, with the 3 ns
budget on its ports. ``plain`` is the mapped netlist, and ``repaired`` is
the same netlist after ``remove_buffers`` and ``repair_design`` without
placement. The cells are counted after the repair.

==============  ========  ==========  =========  ========
netlist         plain     repaired    cells      flops
==============  ========  ==========  =========  ========
``svr_corr``    +1.971    -1.598      543,778    145,836
engine          +1.971    -1.598      33,684     9,060
==============  ========  ==========  =========  ========

The unit has no SRAM macro, and its cells take 11,384,946 um2. No endpoint
fails in the plain netlist. The worst plain path runs in every engine from
the NCO's registered slew clamp flag (``clamp_high_q``) through stage 1 into
the write-back selects (``select_s2_q``). The engine alone gives the same
slack, so the routing is not on the worst paths. ``doc/timing.rst`` gives
the failing endpoints after repair and the engine's cells by part.

Two figures miss. After repair the unit fails the clock by 1.598 ns. The
repaired figure is only an estimate, because ``repair_design`` without
placement leaves nets of 150 to 600 loads unbuffered. The repair of the
layout flow after placement (``make pnr``) gives the real figure. The unit
has 543,778 cells against its guide of 450,000. Sixteen engines make up
538,944 of them, so the excess lies in the engine and not in the routing.

The unit is synthesized as one engine module and the routing around its
sixteen instances, and OpenSTA times the routing against the engine
boundaries in the hierarchical netlist. Mapped flat, the sixteen engines
reached ABC as one network with a few nets of very wide fanout, and ABC
could not complete its buffering and left a buffer behind nearly every gate.
Inside the engine these choices keep the arithmetic short:

* Products are registered with the replica sign applied and are zero when
  the sample adds nothing, so the accumulate is one add from one register.
* A product is below 2^12 in magnitude, so an accumulator clips only when
  its upper 14 bits sit at a rail. That test is registered one stage early
  from the integration ring and the lower 12 bits carry or borrow, so the
  clip flags come from a 14-bit add instead of the 26-bit carry chain.
* The wrapped arm phases and chip candidates are summed beside the plain
  ones (phase plus offset minus the code length), and the sign of the
  wrapped sum selects, instead of a compare after the first sum and a
  subtract after the compare.

Ports
~~~~~

=======================  ===  ===============================================
port                     dir  meaning
=======================  ===  ===============================================
``time_i``               in   sample, slot and TIC flag of this clock
``smp_i[Bands]``         in   sample ``time_i.sample`` of each band
``cmd_*``                --   channel commands, taken only in the slot clock
``upd_*``                --   loop updates, taken only in the slot clock
``upd_rsp_*``            out  one response per taken update, no backpressure
``event_o[Engines]``     out  what the channel two slot clocks back did
``word_req_*[Engines]``  --   word requests, each engine's presented one
``word_*[Engines]``      in   returned words, one per clock, no ready
``word_credit_o``        out  one pulse per landing entry freed
``armed_*[Engines]``     in   armed notices of starts and arms
``dump_rd_*``            --   dump read, data two clocks after the request
``snap_rd_*``            --   snapshot read, data two clocks after the request
``overrun_o``            out  pulse, a dump was dropped
``saturation_o``         out  pulse, a saturated integration closed
``window_miss_o``        out  pulse, an arm found its window word missing
``window_misses_o``      out  16-bit saturating count of such channel samples
=======================  ===  ===============================================

``cmd_ready_o`` and ``upd_ready_o`` depend on the channel field of the
request, so the sender must not make the request depend on ready. The slot
counter of ``time_i`` must advance by one every clock, because the state
rings rotate every clock. ``a_slot_sequence`` checks it.

Verification
~~~~~~~~~~~~

``make -C dv/unit/corr test`` drives ``svr_corr`` directly. A sample-level
reference model of one channel, written from the specification, runs beside
every channel. A behavioral word server stands in for ``svr_code``. It
keeps its own table of the codes of every start and arm by stamp, sends the
armed notice after a random delay (in order per engine, and in a clock
whose ``turn_slot`` names the channel), takes requests with random
readiness, and returns words within the engine's credits after a random
latency and in random order. Like ``svr_code`` it writes the stamp of a
notice into the entry that ``turn_cur`` does not name, and a request whose
stamp is in no entry that ``head_live`` shows live is taken and dropped
without a credit or a word. The server reads the ``chan`` field after the
inputs of the clock have settled, because it follows the slot counter. In
gold mode it decides a request only when its generator is free and serves
one word at a time at 17 clocks a word (16 to 19 in ``goldstart``,
``goldwrap``, ``burst``, ``flood`` and ``floodnear``, and in ``goldwrap`` a made word is
returned up to 10 clocks later), as a shared generator would. It can inject words
under a stamp no channel holds and drop a chosen request, which the model
then counts as a lost word. An assertion in the server (``a_tag_once``)
checks that no tag is requested while it is outstanding. For a component
that the test marks as a Gold code the server keeps the stream rule of
``svr_code`` in every mode. A request out of stream order is a Gold miss,
which is taken and returns no word, and every test checks the count of
such misses at zero. The bits past the
end of a code are random, and no code length is 1 modulo 32, which
``svr_code`` refuses. Every clock the testbench checks each engine's event (with its
overrun and saturation flags), every update response, every dump read and
every snapshot read (with its increments) bit for bit, and the three
pulses. The run also checks that ``a_no_overrun`` and
``a_window_word_present`` fire exactly as often as the model predicts drops
and misses, and that no other assertion fires.

=============  ==============================================================
test           contents
=============  ==============================================================
``bpsk``       BPSK(1) on every channel, loop updates, some of them stale
``start``      starts with their dry runs, restarts onto live channels with a
               held dump and a pending slew, a start chip at the end of the
               code, a start on a TIC sample, stops while waiting and
               tracking
``commit``     commits armed just after an epoch and inside the guard, a
               slew, an immediate write and an update in the commit epoch
               sample, stale writes after it
``slew``       slews of half a chip to four chips both ways, landing on,
               just before and just after epochs, and at the saturation
               limits
``blank``      blank bursts of up to 400 samples across dumps
``tic``        TICs every 20 to 40 samples, on an epoch and either side of
               it, on a commit epoch and on a dry-run epoch
``boc``        SinBOC(1,1), CBOC with and without the SinBOC option,
               BPSK(10), offsets of 0.5 and 1/6 chip and the largest offsets,
               commits to CBOC
``overrun``    withheld reads, drops and the overrun flag, and a read of a
               full holding register at every offset from two clocks before
               the slot clock of an epoch to six clocks after it
``limits``     accumulator saturation with the sticky flag, and a whole
               integration blanked past the range of the count
``miss``       a lost word of one channel, then the same lost word in slot 1
               of every engine, all running one code in step
``mixed``      random starts, stops, commits, slews, writes, updates and TICs
``rearm``      arms as the old code's word 0 is requested on a slow port,
               re-arms inside the guard, random arm phases, stale words
``landing``    a lone start on an idle engine with words returned at once,
               then starts on every channel while words are in flight
``gold``       three channels of one engine at BPSK(10) armed in one sample,
               each committing exactly G chips after its arm, under gold
               service, and a start at the least lead
``goldstart``  three channels of one engine started together on two-component
               Gold-length codes at the least lead, four times, with the
               generator at 16 to 19 clocks a word
``backslew``   negative slews of 1/16 to 4 chips at the epochs of BPSK(1)
               channels on codes of 128 to 160 chips, with words returned
               40 to 120 clocks after their request
``late``       armed notices 60 to 120 clocks behind their commands, with
               commit rounds and starts
``shortword``  codes of 130, 131, 322, 323 and 354 chips (last word of 2 or
               3 chips), VE and VL at 7,700 or 8,191, E and L up to 8,191,
               0.1 to 0.375 chip a sample, words 2 to 40 clocks after a
               request, two wraps and a commit four times on every channel
``goldwrap``   Gold codes of 130 and 131 chips (some of 128 and 132 to 163) in
               one or two components, VE and VL at 0 or 6,600 to 8,191, E and
               L up to 8,191, 0.1 to 0.3125 chip a sample, slews of up to 32
               chips at the epochs, six rounds of two wraps and a commit on
               every channel, every other commit onto a two-component
               130-chip code at 0.3125 chip a sample with offsets up to a
               chip, whose next arm is taken as the earliest arm enters the
               last word with a slew raising the rate to 0.375
``burst``      eight rounds of 4 to 6 start and arm notices to engine 0
               within about 150 clocks, each command taken as soon as the
               command port of ``svr_code`` allows (19 to 21 clocks after a
               Gold code, 8 to 10 after a memory code) and its notice 1 to
               5 clocks later, on Gold codes in one or both components and
               memory codes of 128 to 1,100 or 1,023 chips under gold
               service, with a second and third start of one channel
               replacing the first, starts 64 to 87 samples ahead, some at
               the last chips of the code, and in four or more rounds a
               channel at 0x6000_0000 with a slew of 1/16 chip a sample
               armed inside the burst, then three epochs of every channel
``flood``      a start every 20 to 40 clocks on one of two channels of
               engine 0 for over 8,000 clocks, 150 to 249 samples ahead so
               that none is reached, while the third channel tracks
               two-component Gold codes of 130 to 1,023 chips at
               0x6000_0000 under gold service with slews forward and back
               at its epochs and one arm, then the last two starts run for
               three epochs
``floodnear``  the two other channels of engine 0 restarted in turn at the least
               lead for over 8,000 clocks, each as soon as its last start
               has reached its first epoch (one start in eight tracks 150 to
               199 samples first), with start chips in the last three chips
               and commands as close as the command port allows, while the
               third channel tracks two-component Gold codes of 130, 162 or
               194 chips at 0x6000_0000 with slews and is armed at least
               twice onto such codes or ones of 130 to 1,023 chips, then
               three epochs of every channel
=============  ==============================================================

Every test runs with seeds 1, 2 and 3 on the 1-engine build (one band) and
the 2-engine build (two bands). The 16-engine build runs ``bpsk``, ``tic``,
``overrun``, ``miss`` and ``mixed`` with seed 1, because only the routing of
commands, updates and reads over 16 engines, the channel map up to 47 and
misses of many engines in one clock differ from the 2-engine build. The
other tests exercise one engine at a time and gain nothing from more
engines. Each build is made once per run of the target.

Results of ``make -C dv/unit/corr test``, built with coverage, on the RTL
as it stands:

==========  ====================================  =====  ====  ======
build       tests                                 seeds  runs  passed
==========  ====================================  =====  ====  ======
1 engine    all 22                                1-3    66    66
2 engines   all 22                                1-3    66    66
16 engines  ``bpsk tic overrun miss mixed``       1      5     5
==========  ====================================  =====  ====  ======

Codes of 16,384 chips are decoded but not simulated, because one period
takes too long at test rates.
