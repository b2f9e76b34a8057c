Codes
-----

``svr_code`` holds the spreading codes and hands each engine the chips its
arms read. It answers three windows of the register map: the code slot
table, the secondary codes and the code memory. An access to any other
address, or to an unlisted word of a slot, answers SLVERR and changes
nothing. Reserved bits read as zero. The RAM contents are undefined after
reset, so software writes every word of a slot before a channel or a search
uses it.

Code slot table
~~~~~~~~~~~~~~~

Slot ``s`` (0 to 63) has its registers at ``0x05000 + 0x40 x s``. Each
component has a SOURCE word and four generator words, which are used only
when SOURCE selects a Gold code.

==========  =================  ====  ==============================================
offset      name               acc   fields
==========  =================  ====  ==============================================
``0x00``    ``CODE``           RW    [13:0] length in chips, 0 means 16,384,
                                     [16] single component
``0x04``    ``PILOT_SEC``      RW    [7:0] pilot secondary length, 0 to 128
``0x08``    ``DATA_SEC``       RW    [7:0] data secondary length, 0 to 128
``0x10``    ``PILOT_SOURCE``   RW    [13:0] first code memory word, [16] Gold code
``0x14``    ``PILOT_A_TAPS``   RW    [13:0] feedback taps of register A
``0x18``    ``PILOT_A_INIT``   RW    [13:0] initial state of A, [29:16] short cycle of A
``0x1C``    ``PILOT_B_TAPS``   RW    [13:0] feedback taps of register B
``0x20``    ``PILOT_B_INIT``   RW    [13:0] initial state of B, [29:16] short cycle of B
``0x24``    ``DATA_SOURCE``    RW    as ``PILOT_SOURCE``
``0x28``    ``DATA_A_TAPS``    RW    as ``PILOT_A_TAPS``
``0x2C``    ``DATA_A_INIT``    RW    as ``PILOT_A_INIT``
``0x30``    ``DATA_B_TAPS``    RW    as ``PILOT_B_TAPS``
``0x34``    ``DATA_B_INIT``    RW    as ``PILOT_B_INIT``
==========  =================  ====  ==============================================

Offsets ``0x0C``, ``0x38`` and ``0x3C`` are unmapped. Both components share
the length in ``CODE``, and a code has 128 to 16,384 chips. With ``CODE[16]``
set the data arm reads the pilot code, and the data SOURCE and generator
words are ignored. The flag does not change the secondary codes, which are
looked up by the component asked for. A secondary length above 128 is stored
as written and is not checked.

Secondary codes
~~~~~~~~~~~~~~~

The chips of slot ``s`` and component ``k`` (0 pilot, 1 data) sit at
``0x06000 + 0x20 x s + 0x10 x k``, four words per component. Secondary chip
``i`` is bit ``i mod 32`` of word ``i / 32``, and a set bit means -1. A
lookup by the loop or lock unit is answered two clocks after its request
with the chip and the component's secondary length.

Code memory
~~~~~~~~~~~

Word ``w`` of the code memory (0 to 16,383) is at ``0x10000 + 4 x w`` and can
be read and written. Chip ``j`` of a memory code with first word ``B`` is bit
``j mod 32`` of word ``B + j / 32``, and a set bit means -1. The bits of the
last word beyond the code length are not used. A host access waits behind
code fetches for at most 16 clocks, and a write with partial strobes reads
the word and writes the merged value.

Gold codes
~~~~~~~~~~

Each register has 14 stages. Stage ``k`` is bit ``k - 1`` of its TAPS and INIT
fields. A register of ``n`` stages uses stages 1 to ``n`` and has stage ``n``
set in its taps. For chip ``j`` of a code of length ``L``:

1. At ``j = 0`` both registers hold their initial states.
2. A register with a nonzero short cycle ``C`` is reloaded with its initial
   state before every chip ``j`` that is a nonzero multiple of ``C``.
3. The output of a register is its highest tapped stage. A register whose
   taps are zero outputs 0.
4. The chip is the exclusive or of the two outputs, and 1 means -1.
5. Each register then shifts by one stage toward the higher stages. Stage 1
   takes the parity of the stages selected by the taps.
6. After chip ``L - 1`` both registers start again at step 1.

The GPS C/A code of PRN 1 is, for example, A with taps ``0x204`` and initial
state ``0x3FF`` (G1), and B with taps ``0x3A6`` and the G2 state whose stage
10 output equals the phase-selector sum of cells 2 and 6. Each register of a
pair has its own short cycle, because the GPS L5 codes restart the first
register after 8,190 chips while the second runs on.

Chip windows
~~~~~~~~~~~~

Each channel has a window per component, a ring of four 32-chip words
tagged by their word index in the code, and ``svr_code`` presents to every
engine, in the slot clock of a channel, the windows of that channel for the
current sample. A ring word carries ``valid``, its word index and 32 chips,
where bit ``k`` is chip ``32 x index + k``. The words of a ring are in no
particular order, and the data ring equals the pilot ring for a
single-component code. ``length`` is the current code length and
``length_next`` the length of the pending start or commit, or the current
length when nothing is pending, both with 0 for 16,384.

* The engine event of sample ``n`` must arrive one or two clocks after the
  window of that sample was presented. A committed event in sample ``n``
  makes the window presented for sample ``n + 1`` the new code.
* After a start or commit the rings hold words 0 and 1 of the new code from
  a prefetch, and the words behind chip 0 are absent until the next epoch.
* A commit whose prefetch is not complete still switches codes, counts a
  window miss and refetches the missing words.

The replica stream for the search sends ``ceil(L / 32)`` beats of 32 chips
from chip 0 of a slot and component, with the count of valid chips (32
except in the last beat) and ``last`` on the final beat. It applies the
single-component flag.

Rules
~~~~~

* The slot table is read when a start or arm reaches the unit, and a Gold
  stream reads its generator words again after its commit. Software must not
  change a slot that a running channel, a pending start or commit, or the
  replica stream uses. The code seen by such a channel is then undefined.
* A second start or arm of a channel replaces its pending code, and words
  still in flight for the old one are dropped. A stop releases the channel at
  once.
