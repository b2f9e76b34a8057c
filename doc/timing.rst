Timing
======

We close every unit of the default build (16 engines, 2 bands, 32,768
points) at 98.208 MHz, a period of 10.182 ns, at the slow corner of the
SG13G2 standard cells (1.08 V, 125 °C). The figures below were measured by
``make synth``, which synthesizes and times each unit on its own and in
parallel, and prints the table of worst setup slack in
``build/syn/slack.txt``. ``make synth FULL=1`` adds the whole ``svr_top``.

Method
------

Synthesis is Yosys with the slang front end, read with ``SYNTHESIS`` and
``SVR_SRAM_MACROS`` defined. The SRAM macros are black boxes taken from the
kit's Verilog. Carries are mapped as Kogge-Stone trees and multipliers as
Booth arrays, and ABC maps onto the slow Liberty with the flow's speed
script and a delay target of 10,182 ps. The cells the flow marks as
``dont_use`` are kept out.

Timing is OpenSTA on the netlist with the slow Liberty of the cells and of
the macros, and ``syn/svr.sdc``:

* a 10.182 ns clock with 0.25 ns of uncertainty, ideal and unpropagated;
* 3.0 ns of input and output delay on every unit port, so each side of a
  unit boundary has about 7 ns;
* no timing from ``rst_n``, because the reset tree does not exist before
  placement and its recovery is checked in the layout run.

The netlist has no placement, so there are no wire loads, and no buffer
tree on a wide fanout. The ``wns`` column is that plain figure. It is
pessimistic where one flop drives hundreds of pins, because a single
un-sized cell then drives picofarads. The ``repaired`` column is the same
netlist after OpenROAD ``remove_buffers`` and ``repair_design`` without
placement. The layout flow removes the buffers of synthesis at floorplan
and buffers again in its repair, so the ABC buffers are dropped here too and
the repair only buffers and resizes against the pin loads. We take
``repaired`` as the estimate of what layout will see and ``wns`` as the
bound.

The cells of ``build/syn/slack.txt`` are counted in that repaired netlist
with ``report_cell_usage``, as the layout flow counts them, and this is the
count that the plan's area budget names. The table gives the cells and
their area without the SRAM macros, the flops, the macros and their area,
and the share of buffers and inverters among the cells. A unit whose
repaired run gave no count fails ``make synth``.

The correlator is synthesized as the hierarchy it is. ``svr_corr_engine``
is synthesized once, with its parts (NCO, wipe-off, arms, window and
accumulators) kept as modules and mapped one by one. The routing of
``svr_corr`` is synthesized with the engines as black boxes, and the unit's
netlist holds both, so OpenSTA links sixteen instances of one engine to the
routing and times every path through the engine boundaries. ``make synth``
with corr among the units also times the engine on its own (row
``corr_engine``), with the 3 ns budget on its ports, and writes the cell
usage of each part beside its own (``build/syn/svr_corr_engine/usage_*.json``).

Results
-------

Slack is in nanoseconds at the slow corner, plain and after
``repair_design``. Each figure was measured by ``make -C syn synth
UNITS=<unit>``, the per-unit part of ``make synth``. "Before" is the tree
before the restructures of this release, "after" is the RTL as it stands.
The corr ``after`` row is the unit synthesized as the hierarchy it is, one
engine and the routing around its sixteen instances, with every signal the
routing sends to an engine registered inside the engine. Its cells are
counted after ``remove_buffers`` and ``repair_design`` as described under
Method, while the other rows are mapped cells. The last run of the flat
unit (the sixteen engines mapped by ABC as one network) gave -7.320 ns
plain and -5.360 ns after repair in 988,673 mapped cells, 519,894 of them
buffers. The correlator section below gives the figures by part.

Cells are the mapped standard cells of ``make -C syn synth UNITS=<unit>``,
SRAM macros not counted, against the plan's guide for the default build.
A dash marks a count that was not taken.

=========  =========  =========  =========  =========  =========  =========  =========  =======
unit       before     before     after      after      cells      cells      guide      meets
           plain      repaired   plain      repaired   before     after                 clock
=========  =========  =========  =========  =========  =========  =========  =========  =======
``host``   +1.354     +1.213     +0.906     +0.890     --         --         25,000     yes
``rsmp``   +0.216     +0.216     +0.216     +0.216     --         23,879     25,000     yes
``ctx``    -15.520    -0.021     +1.783     +1.853     114,427    111,034    70,000     yes
``acq``    -6.747     -1.243     -5.782     +0.025     87,824     94,426     90,000     repaired
``dfe``    -17.297    +0.472     -1.475     +0.322     77,653     77,726     80,000     repaired
``fft``    -3.048     -1.622     +0.044     +0.117     251,673    250,925    200,000    yes
``lock``   -10.311    -7.777     -3.145     +0.007     154,543    160,847    100,000    repaired
``loop``   -20.860    -9.086     -8.603     -1.291     323,701    285,915    150,000    no
``corr``   -859.656   -42.457    +1.971     -1.598     773,132    543,778    450,000    no
``code``   -6.689     -1.700     -0.700     +0.358     785,235    193,404    100,000    repaired
=========  =========  =========  =========  =========  =========  =========  =========  =======

The ``cells before`` column is the count of each unit in the last whole-block
run (``make synth FULL=1`` at ``32ed358``), 2,613,384 cells in all. The
units with an ``after`` count add up to about 1.75 million cells without host (corr
counted after repair, the others mapped), so the block's budget of 1,300,000 cells is not met. The ``after`` row of ctx
is from the RTL with the channel banks and the last start sample in the
staging RAM and the channel state reads on the select of the checks, and
those of lock, acq and dfe are
from the RTL of the zero-start lock filters, the half-bin revisit and the
requantization error feedback.

The ``before`` rows of host, rsmp, ctx, acq, dfe, fft, lock and loop come
from one run of the unchanged tree. That run did not finish for corr and
code, whose ``before`` rows are the earlier figures of the same scripts.

The ``before`` row of code is the unit with a chip window per channel
(793,399 cells in its own run), and the ``after`` row is ``make -C syn
synth UNITS=code`` on the word server with the registered entry select,
the per-engine live and current bit selects and the planned Gold start
(199,217 cells, 374 failing endpoints plain, -4.143 ns register to
register). Its worst plain path runs from the secondary request port into
the address of the secondary chip RAM macro, and the worst register path
lies in the in-use guard's slot map. After repair the worst path runs from
the code SRAM macro into the fetch word register. The RTL before these
changes gave -7.525 ns plain (-7.367 ns register to register, 1,287 failing
endpoints) and -0.583 ns after repair in 190,458 cells, with its worst paths
in the lookup's entry select (plain) and a Gold generator's start
(repaired). Its
worst repaired path runs inside a Gold generator, from its waiting job into
the start state of the running word. Nearly all of its buffers sit on the
output of a single logic gate, so they grow with the logic and do not come
from a few wide nets. The same script gave -10.786 ns plain and -0.636 ns
after repair before the loader's entry choice moved to the clock of the row
write, -6.185 ns and -0.863 ns before the SRAM read register, the secondary
length RAM and the Gold job copies, and -10.199 ns and -6.515 ns on the
first word-server RTL. The window unit had first given -778.290 ns and
-29.949 ns.

The ``after`` row of code now comes from ``make -C syn synth UNITS=code``
on the RTL whose engines keep the channels' entry state, whose secondary
lengths are read through a decoded one-hot select and whose in-use check
copies its word down two registers (193,404 mapped cells before buffer
removal and repair, 19,076 flops, 64 failing endpoints plain and none after
repair, all register to register). The count after buffer removal and
repair was not taken, because the script for it has not landed. The unit no
longer holds the 720 flops of the channels' entry state. The worst plain
path runs from a Gold generator's job load strobe into the lookup's credit
count, and the worst repaired path from a code SRAM macro into the fetch
read register. Without the word copies the same target gave -5.410 ns plain
(222 failing endpoints) and -0.406 ns after repair in 191,696 cells, with
both worst paths from the guard's word register, whose bits drove 250 loads
with no buffer after repair, into the memory compare. No path of the length
select was among its 20 worst plain paths, which end at -4.66 ns. The run
before these changes, with the length RAM read from a registered copy of the request,
gave -6.205 ns plain (230 failing endpoints) and +0.358 ns after repair in
197,133 cells, with its worst plain path through the unbuffered read mux of
the length RAM and its worst repaired path from a code SRAM macro into its
bank register. The figures before that (-7.579 ns and -0.400 ns in 199,217
cells) are those described above.

The ``after`` row of loop is ``make -C syn synth UNITS=loop`` on the RTL
whose gain products leave ``svr_loop_mul`` in carry-save form and are added
by the filter sums that take them, with the register answer's field decoded
a clock before the answer. It gave -8.603 ns plain (2,012 failing
endpoints, from the filter state RAM's read enable into its macros) and
-1.291 ns after repair (349 failing endpoints, worst in the coherent sum)
in 285,915 mapped cells, 157,509 of them buffers. The cell count after
``remove_buffers`` and ``repair_design`` was not taken. The loop design note
lists the failing paths after repair.

The run two before the ``after`` row of loop was ``make -C syn synth UNITS=loop`` on the RTL
with the FLL products summed in a clock of their own and every filter sum a
two-operand add (write-back at ``i + 51``): -8.528 ns plain (3,831 failing
endpoints) and -2.459 ns after repair in 301,302 cells. Its worst plain path
runs from the stage bit of ``i + 43`` into the filter's base word, a net of
558 loads that takes 9.5 ns to switch, and its worst repaired path is the
first stage of an FLL gain multiplier (the loop design note gives both).
The filter RTL that followed, with its one-clock registers loaded without
an enable, gave -8.761 ns plain (2,807 failing
endpoints, from the register block's offset into the register answer) and
-2.288 ns after repair (inside an FLL gain multiplier) in 301,679 cells. The RTL
with only the separate FLL error registers and the product pairs summed in
``svr_loop_dot`` gave -9.608 ns and -4.339 ns (301,947 cells), the RTL with
the control state in RAM -9.155 ns and -5.146 ns (301,989 cells), and the
RTL before that -11.528 ns and -6.177 ns (323,701 cells). The plan's guide
of 150,000 cells is not met.

The ``after`` row of host is from the run of main at commit ``32ed358``
that the whole block below is built from. The earlier run had given +1.350
and +1.344 ns, and no file under ``rtl/`` had changed between the two runs.
The ``after`` rows of ctx, lock and loop are from the RTL that refuses a
start behind a waiting start, issues dumps ahead of other channels'
reseeds and guards the held secondary codes. On ``32ed358`` these units
gave +1.406 and +1.525 ns (ctx), -6.433 and -1.891 ns (lock) and -16.951
and -7.790 ns (loop). The ctx row was measured again after the hold of
starts and stops before a TIC sample was added, and the RTL before that
change gave +1.528 ns plain and after repair. The hold gave +1.044 and
+1.134 ns in 134,638 cells. Sharing the channel logic of an engine's three
channels, with the last start sample in a flop RAM, gave +1.327 and +1.378
ns in 130,327 cells, and the sample in the staging RAM +1.074 and +1.161 ns
in 111,937 cells. The row now comes from the RTL that also reads the
channel state registers through the select of the checks. Its collector
path from ``rec_ready_i`` did not change and now has more than +1.783 ns,
so the plain figure moved by the spread of the tools between runs.

Correlator
----------

``make -C syn synth UNITS=corr`` synthesized the engine in about a minute
(51 s in ABC), the routing in less, and timed the unit plain in about a
minute and after repair in 3 minutes. The engine's row is the engine on its
own with the 3 ns budget on its ports.

=============  ========  =========  ==========  =========  =========  ========
netlist        plain     reg2reg    repaired    failing    cells      flops
                                                repaired
=============  ========  =========  ==========  =========  =========  ========
``svr_corr``   +1.971    +1.971     -1.598      288        543,778    145,836
engine         +1.971    +1.971     -1.598      18         33,684     9,060
=============  ========  =========  ==========  =========  =========  ========

No endpoint fails in the plain netlist. Its worst path runs in every
engine from the NCO's slew clamp flag (``clamp_high_q``) into the
write-back selects of stage 1. After repair the same path fails by 1.598
ns, at 18 endpoints in each engine (the write-back selects, the generation
and armed flags, the snapshot generation and the update flag). The event
ports and the holding registers meet timing after repair, with the dump
flag in a register of its own and each holding enable in two copies. The
removal of
the ABC buffers left the clamp flag with 141 loads and the chip carry of
the NCO with 47, and ``repair_design`` did not buffer either, so these two
nets take 2.6 ns of the path. Buffers are 2.3 % and inverters 4.3 % of the
repaired cells.

A first run of this hierarchy decided the holding register in stage 2, so
the holding-register write of a slot was a gate rather than a flop. It gave
+2.240 ns plain and -11.936 ns after repair (21,696 failing endpoints) in
516,856 cells, because ``repair_design`` left that gate with 326 loads and
22 ns of slew. The check is now made in stage 1 again and the write flags
are registered.

The engine's cells after repair, by part (``usage_*.json`` of the engine's
repaired run). The rest is the engine's own logic: the state ring, the
input registers, the stage 1 and 2 registers with the write-back selects,
the snapshot ring, and the repair buffers placed at the engine level.

=========================================  ========  ========  =========
part                                       cells     flops     area (um2)
=========================================  ========  ========  =========
NCO (``u_nco``)                            3,330     355       47,570
wipe-off (``u_wipe``)                      495       15        5,558
arms (``u_arms``)                          4,752     151       60,935
window (``u_window``)                      5,009     699       87,028
accumulators and holding (``u_accum``)     11,052    2,875     219,816
state ring, write-back selects, snapshots  9,046     4,965     285,277
whole engine                               33,684    9,060     706,184
=========================================  ========  ========  =========

Sixteen engines come to 538,944 cells and the routing with its repair to
4,834, so the unit is 93,778 cells over its guide of 450,000. Flops are
more than a quarter of the cells and 63 % of the area. The largest
flop groups are the three stage registers of the channel state, the three
holding registers and the integration ring. The holding registers stay
flops, three per engine and selected by slot inside the engine, because
the smallest SRAM macro would hold one 502-bit dump in eight macros.

The ``after`` row of lock is ``make -C syn synth UNITS=lock`` on the RTL
with its per-channel values in RAM and a holder count per code slot (165
failing endpoints plain, all into the search engine's copy of a sync word).
The RTL before it gave -6.096 and +0.197 ns in 166,123 cells.

Each unit's design note has a "Timing" section that gives the unit's
current figures, its worst path, the structure behind it and what still
misses. Three observations hold for every unit:

* The SRAM macros take 5 to 9.4 ns from clock to output at the slow corner,
  so every macro read goes into a register before any logic, including the
  bank select of a deep RAM.
* Yosys merges identical flops, even with ``keep``, so a register copied
  to split a fanout comes back as one flop. Copies need distinct logic, or
  the wide net has to be avoided.
* ABC maps wide adders as ripple chains with a buffer after nearly every
  gate, about 0.17 ns per bit, so adds wider than about 40 bits need a
  carry-select split or a stage of their own.

Whole block
-----------

``make synth FULL=1`` times the whole default build (16 engines, 48
channels, two bands, 32,768 points) with the SRAMs as macros. A flat
synthesis of ``svr_top`` was still in technology mapping (ABC) after more
than two hours, so the run keeps the hierarchy and takes about as long as
the slowest unit:

* ``syn/synth_top.tcl`` reads the design as ``synth.tcl`` does but keeps
  the hierarchy, turns the ten units into black boxes and maps only what
  ``svr_top`` holds itself: the reset synchronizer (two flops), two tie
  cells and the wiring. It writes ``build/syn/svr_top/glue.v`` in about
  20 seconds.
* ``syn/sta_top.tcl`` links the glue with the ten unit netlists of
  ``make synth`` (``build/syn/svr_<unit>/netlist.v``), plain with OpenSTA
  and after ``repair_design`` with OpenROAD, as ``sta.tcl`` does for a
  unit. These are the units of the default top: ``svr_top`` sets only
  ``Cfg`` on each unit, to ``SvrCfgDefault``, which is each unit's default.
* ``syn/svr_top.sdc`` applies ``svr.sdc`` to ``svr_top``, so the clock and
  the 3 ns budget hold on the block's own ports only. A path from one unit
  to another is timed through both with the whole cycle. The synchronized
  reset is not timed, as ``rst_n`` is not in the unit runs.

No logic is optimized across a unit boundary, so the netlists are those of
the unit table. The paths between units are found from the nets of
``svr_top``: for each unit, the worst path to each of its endpoints among
those that enter it from another unit. The 20 worst whose start and end lie
in two units are in ``build/syn/svr_top/cross.tsv`` (``cross_repaired.tsv``
after repair), with the net of ``svr_top`` they cross, their cell levels and
their largest fanout, and ``cross_pairs.tsv`` has the worst path of each
pair of units. The cell and macro counts are in ``area.rpt``.

The figures are of the tree of main at commit ``32ed358``, from which the
unit runs were started. Changes made to ``svr_ctx``, ``svr_loop`` and
``svr_code`` after that commit are not in them.

The figures below were measured by the ``svr_top`` rules of ``make synth
FULL=1`` (``make -C syn FULL=1 build/syn/svr_top/summary.tsv
build/syn/svr_top/repaired.tsv``) once the unit netlists of ``make synth``
were written. The glue took 20 seconds and the plain timing of the block
four and a half minutes. The run after ``repair_design`` holds the flattened
block in about 9 GB. A first repaired run stopped without a result, and a
second had not finished after 80 minutes, so the block has no repaired
figure.

=============================  ===============  =================
figure                         plain            after repair
=============================  ===============  =================
cells                          2,613,384        not finished
SRAM macros                    104              not finished
worst setup slack              -18.638 ns       not finished
failing endpoints              75,097           not finished
total negative slack           -296,850.8 ns    not finished
worst path between units       -6.956 ns        not finished
=============================  ===============  =================

The cells are those of the unit table's netlists: corr 773,132, code
785,235, loop 323,701, fft 251,673, lock 154,543, ctx 114,427, acq 87,824,
dfe 77,653, rsmp 23,881, host 21,311, and 4 in the glue. The macros are
in loop (28), acq (28), lock (22), fft (12), code (6), host (4), ctx (2)
and rsmp (2).

The worst path of the block is the code unit's own, from a Gold
generator's job slot into a channel's fetch word, with the unit's figure.
The ten unit runs, with 3 ns on every unit port, fail at 75,085 endpoints
together.

Since that run, every unit takes its register request from a register
slice in ``svr_top`` (``svr_reg_slice``), so the host's request register
drives six slices, and the loop reads its view RAM from registered request
fields. The whole block has not been timed again, so the figures below are
those of the tree before the slices.

The 20 worst paths between units all start at one register of the host,
``u_host/unit_req_o[38]``, a bit of the register request that reaches six
units (net ``unit_req[95]`` of ``svr_top``). It drives 175 loads without a
buffer and takes 4.27 ns. Five paths reach the enables of the loop's view
RAM macros at -6.956 ns, through 5 cells of the loop's register decode, the
last with 161 loads, against the macro's 6.96 ns setup time. Fifteen reach
the bypass data registers of the same RAM at -2.029 ns after 7 cells. The
worst path of each pair of units, plain:

==================  ==========  ========================  ======  ======
from, to            slack (ns)  net of ``svr_top``        cells   fanout
==================  ==========  ========================  ======  ======
host, loop          -6.956      ``unit_req[95]``          5       175
corr, loop          -1.732      ``engine_events[977]``    67      183
host, dfe           +0.241      ``unit_req[95]``          25      175
host, code          +0.706      ``unit_req[95]``          21      175
host, acq           +0.749      ``unit_req[95]``          23      175
loop, host          +1.300      ``rec_beat[366]``         5       131
corr, ctx           +2.187      ``engine_events[832]``    59      4
lock, code          +2.213      ``sec_req[6]``            50      42
loop, host, ctx     +2.712      ``rec_valid[2]``,         47      9
                                ``rec_ready[1]``
host, ctx           +3.001      ``unit_req[95]``          3       175
host, lock          +3.032      ``unit_req[95]``          2       175
dfe, corr           +3.857      ``samples[1]``            41      34
code, corr          +4.022      ``windows[5697]``         2       168
lock, ctx           +4.300      ``sync[10]``              15      48
loop, lock          +4.987      ``lock_in[427]``          26      14
acq, fft            +5.732      ``fft_in[52]``            10      54
ctx, rsmp           +6.108      ``time_now[22]``          16      20
acq, rsmp           +6.617      ``play_valid``            18      23
==================  ==========  ========================  ======  ======

"Cells" counts the cells after the launching register, and "fanout" is the
largest fanout on the path. The second row starts at the correlator's event
register ``event_o[67]`` (183 loads) and runs through 67 cells into the
loop's queue. The loop, host, ctx row starts in the loop's record buffer
and crosses the host's record arbiter combinationally (``rec_valid`` in,
``rec_ready`` out) into the ctx's record drop count. Pairs
missing from the table had no path among the 200 worst endpoints that
each unit is entered at.

Layout
------

``make pnr`` takes the layout build (``SvrCfgLayout``: 2 engines, 6
channels, 1 band, 8,192 points) through the stock OpenROAD flow for IHP
SG13G2, one unit at a time. ``make pnr UNITS="rsmp host"`` runs a subset,
and all ten units are run by default. The units run one after the other
with three cores each, and the target prints one line per unit (nets
without wires, router DRC count, worst setup and hold slack at the slow and
fast corners), also written to ``build/pnr/summary.txt``. It fails on a
unit whose flow stops, whose summary is missing, that has a net without
wires or a violation left by the detailed router, or that has negative
setup or hold slack at either corner.

We lay out unit by unit because the layout build is far past 40,000 cells,
the size up to which a block is laid out whole. A Yosys ``synth`` and
``stat`` of each unit with ``Cfg`` set to ``SvrCfgLayout`` (generic gates,
before mapping, run by hand and not by a make target) counts:

=========  ==========  ===========
unit       cells       SRAM macros
=========  ==========  ===========
``rsmp``   15,021      2
``dfe``    16,494      0
``host``   18,080      4
``ctx``    23,899      0
``acq``    34,595      10
``corr``   50,250      0
``code``   54,239      6
``lock``   65,025      0
``fft``    96,758      6
``loop``   109,283     4
=========  ==========  ===========

The ten units add up to 483,644 cells, and five of them are past 40,000
cells on their own.

All units share ``syn/pnr/config.mk`` and ``syn/pnr/svr.sdc``:

* The RTL is read by slang with ``SVR_SRAM_MACROS`` defined and with the
  top parameter ``Cfg`` set to ``svr_pkg::SvrCfgLayout``, so the unit sees
  exactly the configuration that ``svr_top`` gives it in the layout build.
  Synthesis uses ``-noabc`` in the generic step.
* The SRAM macros of the kit come in as LEF, GDS and Liberty at the slow,
  typical and fast corners. ``CORNERS = slow fast`` times the standard
  cells at 1.08 V and 125 °C and at 1.32 V and -40 °C, and the macros at
  their own slow and fast corners.
* Hold is repaired with 0.2 ns of margin.
* The core is sized for 40 % utilization with 20 um between core and die.
  The macros are placed by the flow's macro placer with a 20 um halo.
* ``syn/pnr/pdn.tcl`` adds to the platform's grid a grid for every macro.
  Metal5 stripes at a 20 um pitch cross the macros' Metal4 supply columns
  (``VDD!``, ``VDDARRAY!``, ``VSS!``) and meet the core's TopMetal1
  stripes.
* The SDC is that of ``make synth``: a 10.182 ns clock with 0.25 ns of
  uncertainty, and input and output delays of 3.0 ns (maximum) and 0.5 ns
  (minimum) on every port but the clock.
* Paths from ``rst_n`` are false until placement has buffered the reset
  net. Before clock tree synthesis ``syn/pnr/cts.tcl`` keeps the exception
  for hold only, so recovery is repaired and reported from there on and
  removal is not. In the block the reset is launched by the synchronizer
  on the same clock tree as the unit's flops. A unit run launches it from
  an ideal clock, which makes every removal check short by the unit's whole
  clock insertion delay. In a first run of host with removal timed, hold
  repair after clock tree synthesis stayed at -0.846 ns on the reset pins
  for more than 3,000 iterations.
* The polyphase tap table of ``svr_rsmp`` is a constant table that Yosys
  infers as a 128 x 188 ROM. The flow refuses memories over 4,096 bits, so
  that limit is raised to 24,064 bits for rsmp only.

After the final report, ``syn/pnr/report.tcl`` counts the signal nets with
two or more pins that have no wires, and takes the worst setup and hold
slack of each corner on the parasitics that OpenRCX extracted from the
routed layout. The DRC count is the detailed router's own
(``detailedroute__route__drc_errors``). KLayout's DRC and LVS of the kit
are not part of the target.

Layout results
--------------

We ran ``make pnr UNITS=rsmp`` and ``make pnr UNITS=host`` side by side,
three cores each, on a machine that other jobs kept at a load of 17 to 34.
rsmp is the smallest unit that holds an SRAM macro, and host the next.
Neither run reached the end of the flow before it had to be stopped, so
there is no routed figure, no DRC count and no slack on extracted
parasitics for any unit. ``make pnr`` fails on both, as it must.

=====================================  ===============  ===============
figure                                 rsmp             host
=====================================  ===============  ===============
cells after synthesis (with macros)    25,042           21,916
SRAM macros                            2 (4096x16)      4 (2P 1024x32)
die                                    1,507 um square  1,916 um square
cells after clock tree synthesis       28,866           32,497
hold buffers inserted                  4,012            191
worst setup slack after CTS            +0.008 ns        +0.037 ns
worst hold slack after CTS             +0.200 ns        +0.200 ns
stage reached                          global route     global route
routed nets, DRC, signoff slack        not reached      not reached
=====================================  ===============  ===============

The slack after clock tree synthesis is the flow's own figure
(``cts__timing__setup__ws`` and ``cts__timing__hold__ws``), the worst of
both corners on placement parasitics. It is not the signoff figure that
``report.tcl`` takes after routing. When the setup repair after clock tree
synthesis started, the worst paths of both units were recovery paths of the
reset, which are timed from there on (-11.555 ns in rsmp and -9.422 ns in
host, with 1,349 and 750 failing endpoints in all). Before clock tree
synthesis, with the reset not timed, detailed placement had left +0.253 ns
in rsmp and -0.149 ns in host.

The time went to three steps. The macro placer took 6 minutes for rsmp
and 14 for host, and global placement 9 minutes each. Global routing had
run 27 minutes on host and 26 on rsmp when both were stopped, still in the
router's pin access. It had analysed 11,522 pins of host and 9,981 of
rsmp, and then 1,000 instance patterns of each (host has 1,822 unique
instances).
The macro placer could not put the macros' pins on the routing tracks
(MPL-0002: 1 of 112 pins of each rsmp macro, 7 of 376 of each host
macro), and the router warns that these pins have no access on the
routing grid (DRT-0418).
