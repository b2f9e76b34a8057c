Design review
=============

The plan was reviewed before design work by working concrete cases through
it. Each row gives the failing case, its severity, the fix taken, and the
test or run that covers it. A row whose test is not written yet names the
test it needs and says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A start or handoff onto a channel that is tracking, during a
       48-channel dump burst with a slew pending, lets the old update
       overwrite the new NCO words, the old partial accumulation become the
       first dump, and the slew move the new code.
     - high
     - A start is fenced like a commit: it increments the generation,
       clears accumulators, slew remainder, pending slew and pending commit,
       and reseeds loop and lock state. Old-generation updates are not
       written. The first epoch after a start gives no dump.
     - top-level test ``start_live`` (default and two-engine builds),
       context unit test, starts onto a live channel
   * - A bump-jump slew or an immediate write aimed at the old configuration
       lands on the sample where a commit restarts the code.
     - high
     - Slews and immediate writes carry a generation. A commit clears the
       remainder and drops older ones. A stale immediate write answers
       SLVERR and is flagged. Order at the epoch is dump, commit, new slews.
     - top-level tests ``commit_slew_dump`` and ``refusals`` (stale
       immediate writes)
   * - A search with coh_ms = 8, a non-power-of-two coh_ms, or a capture
       larger than the buffer.
     - medium
     - The legal set is whole code periods of 1, 2 or 4 ms with
       coh_ms x fs_out <= N_max and coh_ms x ncoh x fs_out <= 2 x N_max.
       Everything else answers SLVERR and is counted.
     - search unit test, refused submits at each limit of the legal set
   * - An AXI error response for one record while later records of the ring
       complete loses them without a count.
     - medium
     - The write index stops at the failed slot. The failed record, those
       in flight behind it and those dropped while the ring is disabled are
       added to the lost counter.
     - host unit test, error responses during a burst
   * - A reset in the middle of a burst to a memory that is not reset lets
       the next burst complete the stale one.
     - high
     - The memory port is reset with the block, or the writer is quiesced
       before a reset of the block alone. No port accepts a transfer during
       reset.
     - host unit test, reset in mid-burst in both cases
   * - The handoff Doppler error of half a 250 Hz bin exceeds the first
       loop's pull-in range.
     - high
     - The revisit recomputes the peak row and its neighbours and
       interpolates the Doppler. Whole-bin neighbours missed by half a row
       at 50 dB-Hz near a row's middle, so the five rows now sit half a bin
       apart on two aligned blocks.
     - search unit test, interpolated Doppler of off-bin signals against its
       model, and ``search_bin_offsets`` (handoff Doppler within 1/(4T) at
       four offsets across a row). Not yet written: pull-in and secondary
       sync after those handoffs
   * - Secondary-code reads behind window refills on one SRAM port break the
       loop bound, and straddled words double the refill demand.
     - high
     - Secondary codes have their own RAM. Window words are tagged by word
       index and read once per pass.
     - code unit test at BPSK(10) with maximum slew
   * - One 2 s code-noise run cannot decide a 30 % tolerance.
     - medium
     - B_L = 2 Hz, at least 5 s after settling, three satellites per run,
       and non-commensurate code Doppler.
     - ``noise_bpsk1_40``, ``noise_bpsk1_45``, ``noise_boc11_40`` and
       ``noise_boc11_45`` in ``make test`` (``dv/top``), three satellites
       each, but at B_L = 20 Hz over 150 ms after settling, not 2 Hz over
       5 s (see the known issues)
   * - Bit-reversed inverse FFT output meets a noncoherent buffer banked by
       parity.
     - medium
     - The buffer is addressed by the output index and banked by its lowest
       bit, with an odd read-modify-write latency.
     - search unit test, case ``ncoh2``
   * - The four-quadrant FLL discriminator breaks on data and secondary-code
       sign flips.
     - high
     - atan2(cross x sgn(dot), abs(dot)) until bit or secondary sync.
     - not yet written: pull-in with data and secondary-code sign flips
   * - The group-delay correction of the handoff had the wrong sign.
     - high
     - T_cap is the input time that stored sample 0 shows, and the code
       phase at T_s is -tau x L / N_code + (T_s - T_cap) x r.
     - not yet written: a handoff checked against the RF model's true code
       phase
   * - A TIC record could pair a code phase with epoch counters of another
       sample.
     - medium
     - Epoch counters advance on the engine's epoch event in the same
       sample and are latched at the TIC sample.
     - top-level test ``tic_epoch``, context unit test, TICs on and around
       epochs
   * - An E1 search block of 4 ms is not aligned to the data and
       secondary-code sign flips. A flip inside the block cancels the true
       row, the neighbour rows win with (2/pi)^2 of the power, and the
       neighbours of the wrong row cannot correct it.
     - high
     - The capture holds one code period more than the search needs. The
       revisit replays one code period from the found code boundary,
       transforms it, and takes the Doppler from the five rows around the
       peak.
     - search unit test, sign flip inside the block
   * - A dump still queued or in the loop pipeline when a start or commit
       reseeds the channel writes the old satellite's filter and lock state
       over the seed, and the new satellite's first update pulls the NCO
       toward the old Doppler.
     - high
     - A reseed travels through the dump queue and pipeline behind every
       outstanding dump of its channel. State, NCO and slew writes are
       checked against the channel's generation at write-back.
     - loop unit test, reseed behind a queued dump of the same channel
   * - A second arm while a commit is pending can apply the words of one
       commit with the code of the other, or with half-filled windows.
     - medium
     - An arm is refused with SLVERR while a commit or start of the channel
       is pending, and ``STATUS[1]`` stays set until the commit has taken
       effect in every unit.
     - context unit test, arm refused while pending
   * - A start whose start sample has already passed either waits for the
       counter to wrap or starts late with the phase of the earlier sample.
     - high
     - A host start is accepted only if its start sample is at least 64
       samples ahead, else SLVERR. A late handoff is answered with the
       current sample, and the search engine recomputes the start sample and
       code phase and retries.
     - context unit test, late start refused; search unit test, late
       handoff retried

Review of the restructured units
--------------------------------

The units restructured for the clock and for the earlier faults (``svr_loop``,
``svr_lock``, ``svr_ctx``, ``svr_host``, ``svr_code``, ``svr_acq`` and
``svr_fft``) were put through the same kind of review. We worked cases
through the specification and the design notes only. The RTL and the
testbenches were not read. Clocks below count from ``t``, the clock in
which the engine event of the dump appears, as the loop specification
does.

We recomputed the budgets from the stated schedule as follows.

* Lone dump into an empty queue: issue in ``t + 3`` to ``t + 7``, update
  offered 54 clocks later and taken in the channel's next slot clock, so it
  is taken by ``t + 61``. The stated ``t + 63`` holds. It does not hold
  when a reseed waits (first row below).
* 48 dumps in one sample: the last is issued in ``t + 379`` and taken in
  ``t + 435``, or ``t + 438`` when an entry was issued in ``t - 1``. This
  holds.
* 48 dumps with 8 reseeds waiting: taken by ``t + 504``, which is 502 clocks
  after that dump's own event. This is within 512 clocks, but above the
  stated 499 (second row).
* Secondary-code searches: 48 searches of 128 chips take
  ``48 x (2 x 128 + 7 + 17) = 13,440`` clocks. A count of the search
  engine's clocks later gave at most 283 clocks a search, and a discarded
  search runs to its end, so 49 searches can be ahead of a request. The
  specification now states 14,000 clocks.
* Code SRAM and Gold generators: 0.375 word per clock of 1, and 0.75 chip per
  clock of 2. For a Gold start at the minimum lead, word 0 is written about
  114 clocks after the request (14 to apply, up to 22 held behind a code
  memory write, 6 to load, one 48-clock job, 24 for the word), against about
  190 clocks to a first epoch one sample after the start sample. Word 1 is
  first needed about 80 samples after that epoch, which is after the stated
  64. This holds.
* Search: ``2 x (32,768 + 32,821) + 86 x 32,768 + 2 x 32,821 = 3,014,868``
  clocks (30.70 ms) from the end of the capture, with every held mode change
  of ``svr_fft`` counted as one drain. The second aligned block of the
  half-bin rows adds one frame (31.03 ms). The requirement counts the 33 ms
  from the capture, and the capture of 8 ms comes before that, so the budget
  does not hold. ``wide:search_time_e1`` measures 39.04 ms from ``T_cap`` to
  the record's write response (known issue).
* Loop record buffer: the dump stream waits at most one four-beat record per
  dump record, so a 48-dump burst holds at most about 23 of the 32 slots and
  no record is dropped.

The record accounting held in the cases we worked through: a loop buffer
drop, a TIC cut short, an AXI error with drops on the disabled ring, and a
reset, which by specification drops unpublished records and clears
``LOST``. The rows below are the faults we could show.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A lone dump meets a reseed of another channel. Channel 9 dumped two
       samples earlier and is issued in ``t - 4``. A start of channel 21
       completes its reseed handshake in ``t - 2``. Channel 0 dumps alone,
       announced in ``t``. The reseed is issued in ``t + 4`` and the dump in
       ``t + 12``. The update is offered in ``t + 66`` and taken in channel
       0's slot clock ``t + 67``, over the 64-clock requirement. The
       specification states the bound only for a dump into an empty queue.
     - medium
     - Waiting dumps are issued ahead of reseeds, except that a dump waits
       for the reseeds of its own channel that were waiting when it entered.
       A reseed is issued only when no dump waited at the start of the
       clock or the oldest dump waits for a reseed. The issue-to-update
       latency is 50 clocks. A dump alone is issued by ``t + 8`` and its
       update taken by ``t + 60``.
     - loop unit case "lone dump behind a reseed": a lone dump two and
       three clocks after a reseed of another channel entered the queue,
       and the case above, under the 64-clock assertion
   * - 48 dumps in one sample with 8 reseeds waiting. One reseed is issued
       in ``t``, so a ninth is taken in ``t + 1``, ahead of the slot-2 dumps
       of ``t + 2``. The last dump has 55 entries ahead, the first issued
       in ``t + 8``, so it is issued in ``t + 448`` and taken in ``t + 504``.
       The stated bound is ``3 + 55 x 8 + 56 = 499``.
     - low
     - With dumps ahead of reseeds, only a reseed that a dump waits for goes
       ahead of the burst. The specification states the bound as
       ``8 + 55 x 8 + 52 = 500`` clocks.
     - loop unit case "burst with reseeds waiting": 48 dumps in one sample
       with 8 reseeds waiting and one issued in the clock of the first
       event, under the 512-clock assertion
   * - The live verdict of a commit epoch's dump depends on when the reseed
       from ``svr_ctx`` enters the loop queue, which the specification does
       not give. Channel 10 reaches a commit epoch announced in ``t``.
       ``svr_ctx`` takes the event in ``t + 1``, and the reseed reaches the
       queue a few clocks later. With an idle queue the dump is issued in
       ``t + 3`` and is live. ``svr_lock`` then updates the channel and can
       send a jump slew, which ``svr_ctx`` drops as stale. The record shows
       word 0 [29], the dump in the count and its lock bits. With an entry
       issued in ``t - 1`` the dump is issued in ``t + 7`` behind the waiting
       reseed. It is then stale, with quiet lock bits and no slew. A model
       written from the specification cannot tell which. The same holds for
       a dump of the previous use announced just before a start is applied.
     - medium
     - The ``svr_ctx`` specification gives the reseed schedule: a commit
       epoch announced in ``t`` completes its handshake in ``t + 4`` and a
       start or stop applied in ``a`` in ``a + 3`` while ``reseed_ready_o``
       is high and no other request waits, with the round-robin order and
       the merge rule for the other cases. A request is cleared when its
       message is formed, not when it is picked, so a stop applied in the
       clock of the pick does not send a second message.
     - context unit case ``test_reseed_clock`` (``make -C dv/unit/ctx
       test``). Not yet written: the top-level commit epoch with the loop
       queue idle and with an entry issued one clock before the event,
       checked against the model, which does not predict the reseed clock
       yet
   * - A write to a secondary code that ``svr_lock`` reads is accepted. Lock
       set 1 names secondary slot 63, which holds the E1-C code and is no
       channel's code slot. Channels 0 to 11 track E1 under set 1 and are
       synchronized with ``L = 25``, taken at their reseeds. Software reuses
       slot 63 for the L5 pilot and writes ``PILOT_SEC = 20`` and 20 new
       chips. The in-use check compares only channel code slots, commands
       and the replica stream, so the writes answer OKAY. From the next live
       dump ``sec_chip`` comes from the new chips, with indexes up to 24,
       and a search in progress loads a mix of both codes. This breaks the
       rule that a write which changes a code while it is read is refused.
     - medium
     - ``svr_lock`` reports the secondary slots held by its active channels
       in secondary mode (``sec_held_o``). The slot write check of
       ``svr_code`` also refuses those slots' secondary words and
       ``PILOT_SEC`` and ``DATA_SEC``.
     - code unit case ``lock_slot_checks``: writes to a held slot that is
       no channel's code slot answer SLVERR, other words of the slot and
       the slot once released are written. Lock unit check of
       ``sec_held_o`` after every reseed
   * - A second start while the first waits. Channel 3 has start A waiting
       for sample ``S``, with a 4,092-chip code, ``START_CHIP`` 1,022 and a
       ``START_FRAC`` close to one chip. Start B, with a 1,023-chip code and
       a later sample, is accepted.
       ``svr_code`` takes B first and replaces its pending code, and the
       engine takes B one or more clocks later. When the slot clock of ``S``
       falls between the two, the engine loads A with ``length_next`` of the
       window, which is B's 1,023 chips. A's dry-run epoch then comes at
       ``S + 1`` on the wrong code, and ``svr_code`` can only read it as the
       first epoch of B's pending code. The specification says that A loads the
       channel in this case. If A's start chip is at or above B's length,
       the engine is loaded against its rule that the start chip is below
       the code length. A due commit epoch in the same window does the same.
       We did not work out what ``svr_code`` then does at B's own first
       epoch.
     - low
     - A start is refused while the channel's last start, unless stopped,
       waits for a sample in ``n`` to ``n + 63``, so the engine always takes
       the later start first. A start goes to the engine first and to
       ``svr_code`` once the engine has taken it, so ``svr_code`` replaces its
       pending code only then, also over an armed commit. ``svr_code`` is
       unchanged.
     - context unit case ``test_start_window`` (a start on the boundary,
       host and handoff starts inside it, starts in a dry run and after a
       stop), and the engine
       stub's check of the code unit's pending code at every start load and
       commit, which ``test_start_fence`` drives with a commit between the
       acceptance of a start and the engine taking it. Not yet written: the
       top-level case
   * - A sync or a start in the TIC sample splits channels by strobe group.
       The TIC copies of the epoch counts are taken 0 to 3 clocks into the
       TIC sample, by group. The TIC sample starts in clock ``X``, and a
       sync for channel 47 is taken in ``X + 1``, which sets its primary
       count from 13 to 5. A channel copied in ``X`` records 13, and one
       copied in ``X + 2`` or ``X + 3`` records 5. The specification says
       only that a sync does not change the copy, and gives no groups. A
       start applied in those clocks, which leaves the counts at zero,
       splits the same way.
     - low
     - A sync that falls in clocks ``X`` to ``X + 3`` is held until
       ``X + 4``. The copies are taken in ``X + 1`` to ``X + 4``, so every
       copy is taken before it. A start or stop is held from ``X - 5``,
       because the engine takes it only in the channel's slot clock, two to
       five clocks after it is applied, and its snapshot of the TIC sample
       must agree with the copy of the counts. The specification states
       both rules.
     - context unit cases ``test_tic_window`` (a sync and a handoff start
       in each of clocks ``X`` to ``X + 3`` for a channel of each strobe
       group) and ``test_tic_start_split`` (host starts, stops and handoff
       starts in each clock from ``X - 8`` to ``X`` on a channel of each
       slot), and the top-level ``tic_start_split`` on the small and two
       builds

We did not get to these:

* a request in an engine's code request register that is granted after
  its channel's start or commit (the design note lists the epoch tag on
  requests as not made);
* a TIC that arrives in the clock in which a measurement record's first
  beat is taken;
* the widths of the handoff arithmetic and the Doppler interpolation;
* the front-end changes.

Review of the word path
-----------------------

The change that moves the chip windows into the correlator engines and makes
``svr_code`` a word server was reviewed in the same way. Each fault has a
fix on both sides of the word path, so each row names the cases of both
unit benches and the top-level test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A returned word does not say whether it is for the current or the
       pending code. Near its period end a channel asks for the old code's
       word 0 while a commit to another slot asks for the new code's words
       0 and 1, and the old word lands in the pending bank with no miss.
     - high
     - Requests and words carry the bank and a stamp per start or arm.
       ``svr_code`` serves a request against the entry with its stamp and
       returns the tag unchanged. The engine writes a word only when bank
       and stamp match its own.
     - code unit runs ``e4_mixed``, ``e4_memory``, ``e4_lfsr`` (every word
       checked against the code of its stamp), correlator unit test
       ``rearm`` (arms as the old word 0 is requested on a slow port,
       re-arms inside the guard, with ``a_tag_once``), top-level
       ``win_commit_inflight``
   * - A start on an idle engine gets its four first words on four
       consecutive clocks, but the engine writes one word per slot clock,
       and a Gold word can meet a code SRAM word.
     - high
     - Two landing entries per engine and credits. An engine is looked up
       only while it holds a credit, a finished Gold word waits for a clock
       without a code SRAM word, and the engine returns one credit per
       entry it frees, written or dropped.
     - code unit case ``e1_w2_credit``, correlator unit test ``landing``
       (with ``a_landing_room`` and the miss count at zero), top-level
       ``start_live`` and ``second_start``
   * - The refill budget left out pending words, so a guard or queue sized
       from the current words misses at the epoch or loses requests.
     - high
     - The budget counts pending words. The worst arm (three Gold channels
       of one engine) needs about 572 clocks of generator time within the
       658 clocks before its words 1 are read. Pending words wait as wanted bits in the channel state and are
       presented by due time beside a queue of 12 current ones. The guard
       stays at 64 chips and the start lead at 64 samples.
     - code unit cases ``e1_w3_gold_arm`` and ``e16_arm_all``, correlator
       unit test ``gold``, top-level
       ``win_gold_arm3`` and ``win_all_armed`` (default build)
   * - The engine can request a pending code's words before ``svr_code``
       holds the assignment, and they are served from the previous one.
     - high
     - ``svr_code`` copies the slot into the channel's pending entry with a
       new stamp and only then sends the armed notice, under whose stamp
       the engine asks for the pending words. A request under a newer
       stamp waits, and an older one is dropped. Writes to slots in use
       stay refused.
     - code unit case ``e1_w4_staging``, correlator unit test ``late``
       (notices 60 to 120 clocks late, with ``a_start_after_notice`` and
       ``a_commit_after_notice``), top-level ``win_slot_rewrite``
   * - A stale request advances a Gold stream, which cannot go back.
     - high
     - Stale requests are dropped before the generator. Each stream serves
       word 0 or its next word, and any other word is a counted miss. The
       engine drops a stale word by its stamp and returns the credit.
     - code unit case ``e2_w5_stale_gold`` (with an assertion that every
       Gold word served is its stream's next), correlator unit test
       ``rearm``, top-level ``win_gold_commit``
   * - A commit of the old arm that reaches ``svr_code`` in the clock after
       a re-arm's row write lets the rewritten entry become current, so the
       engine's current stamp exists nowhere and every later word of the
       channel is discarded. Found by reading the RTL.
     - high
     - The loader chooses the entry to write in the clock in which the
       current and live bits change, after that clock's commit.
     - code unit case ``e1_w6_rearm_commit`` (the commit swept over 0 to 8
       clocks after the re-arm is taken)
   * - Words 1 of one channel queued ahead of words 0 of another let a Gold
       start at the minimum lead miss its data word 0 at the first epoch.
       Found by reading the RTL.
     - high
     - The engine presents requests by due time, and a word 0 is due 218
       clocks ahead of a word 1 of the same notice, so every word 0 of
       notices taken together goes first.
     - correlator unit test ``goldstart`` (three two-component channels of
       one engine started together at the minimum lead)

Review of the request order
---------------------------

The change that keeps an engine's pending words in the channel state and
presents every request by its due time was reviewed in three rounds. The
reviewers worked cases through clock-level schedule models of one engine
(a Gold word in 19 clocks back to back, two credits, one queued generator
job, notices 19 to 23 clocks after their commands), which are not part of
the repository and leave out the other engines' claims on the code unit's
decisions. Each round's faults were fixed in the plan before the next.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Three starts and a second start of one channel reach one engine
       within about 150 clocks. The replaced start's requests fill the
       six-entry word-1 queue, and the channel's waiting word 1 holds back
       its current requests.
     - high
     - Pending words are not queued. They stay as wanted bits in the
       channel state, which a newer notice, start or stop rewrites.
     - correlator unit tests ``start`` (seed 1) and ``burst``, top-level
       ``burst_starts``
   * - A host that restarts two channels of an engine without pause keeps
       the Gold generator busy with words 0 under a strict order of words
       0, words 1 and current words, so the third, tracking, channel never
       gets its current words.
     - high
     - Every request is presented by its due time, so a current word is
       passed only by words due before it.
     - correlator unit test ``flood``, top-level ``restart_flood``
   * - A word presented in the clock of a notice, or whose taken mark
       outlives a notice, hides the new code's word 0. A word 1 presented
       just before a commit is moved to the rest list and asked for twice.
       Rest words had no taken mark.
     - high
     - A notice writes the wanted bits after the taken bits have cleared
       the old ones, and the taken bits of pending and rest words ride
       beside the stage registers until the stage-2 write-back. The rest
       list takes only words 1 still wanted after that clear.
     - ``a_stream_order`` in every correlator unit test, tests ``burst``
       and ``rearm``
   * - A start that the host replaces later has already used the
       generator, so a least-lead start's word 0 data comes back 8 clocks
       after its epoch, and a tracking channel's wrap word 14 to 16 clocks
       late, behind an arm's words due as early as a start's.
     - high
     - A start's words are held while its start sample is more than 64
       samples ahead. An arm's word 0 is due 390 clocks after its notice.
     - correlator unit tests ``burst`` and ``flood``, top-level
       ``burst_arm_track``
   * - With candidates only at stages 0 and 1, the return of credits locks
       the head's reload to one channel's stage-2 clock, and that channel's
       word 0 comes back 18 clocks after its epoch.
     - high
     - The stage-2 channel is offered too.
     - schedule model only
   * - Current words and an arm's word 1 are decided ahead of a least-lead
       start's word 0, which comes back 42 clocks late.
     - high
     - A start's word 0 is due 120 clocks after the later of its notice
       and its release.
     - schedule model only
   * - The commit-guard budget counted 6 current words against 439
       clocks, where each component enters 2 or 3 words in that time.
     - low
     - The budget counts the current words over the 658 clocks before an
       arm's words 1 are read (about 572 clocks of generator time).
     - code unit cases ``e1_w3_gold_arm`` and ``e16_arm_all``
   * - ``a_first_asked`` checks that a word 0 was asked for by its epoch,
       not that it landed.
     - low
     - None. ``a_window_word_present`` checks every word that an arm
       reads, and ``a_first_asked`` gives the earlier message.
     - every correlator unit and top-level test
   * - A start that the host replaces in the sample of its release has
       already had its two words 0 decided, which costs the other channels
       about 39 clocks of the generator.
     - low
     - None. A start can be replaced only until its start sample is 64
       samples ahead, so the loss is at most those two words. The worst
       margin left in the model is 48 clocks for start-apply delays of 6
       to 18 clocks.
     - schedule model only
   * - Under continuous restarts and an arm of the tracking channel, the
       arm's words 1 are decided between the pilot and the data word of the
       tracking channel's wrap, and the data word comes back 3.7 clocks
       late, because it was dated from its own queueing a sample after the
       pilot's.
     - high
     - Both components of a current word take the due time of the entry
       that asks for them.
     - schedule model only (the case passes with 35 clocks to spare)

In the last round, with every fix above but the last in the models, the
worst margins found were 35 clocks for bursts of 4 to 6 notices with an arm of the
tracking channel (52,200 runs), 28 clocks for continuous restarts without
an arm, 33 clocks for three least-lead starts right after tracking, 30
clocks for three held starts released in the same sample and 108 clocks
for arms of all three channels. Continuous restarts with an arm were
searched again with the entry's due time for 240 s (16,177 runs), whose
worst was 9 clocks. The models leave out stops, slews, memory and
single-component codes and the other engines.
