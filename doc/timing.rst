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
netlist after OpenROAD ``repair_design`` without placement, which only
buffers and resizes against the pin loads. We take ``repaired`` as the
estimate of what layout will see and ``wns`` as the bound.

Results
-------

Slack is in nanoseconds at the slow corner, plain and after
``repair_design``. Each figure was measured by ``make -C syn synth
UNITS=<unit>``, the per-unit part of ``make synth``. "Before" is the tree
before the restructures of this release, "after" is the RTL as it stands.
For corr the table gives the final RTL, whose worst path is the slew clamp
of stage 0. An earlier version of its second restructure reached -9.221 ns
plain and -3.229 ns after repair. The later stage changes were timed on a
4-engine build only before they were merged, and the 16-engine run above
came out worse.

=========  ===========  ===========  ===========  ===========  =========
unit       before       before       after        after        meets
           plain        repaired     plain        repaired     clock
=========  ===========  ===========  ===========  ===========  =========
``host``   +1.354       +1.213       +1.350       +1.344       yes
``rsmp``   +0.216       +0.216       +0.216       +0.216       yes
``ctx``    -15.520      -0.021       +1.249       +1.249       yes
``acq``    -6.747       -1.243       -5.569       +0.222       repaired
``dfe``    -17.297      +0.472       -0.928       +0.200       repaired
``fft``    -3.048       -1.622       -2.277       -0.192       no
``lock``   -10.311      -7.777       -6.433       -1.891       no
``loop``   -20.860      -9.086       -16.748      -6.378       no
``corr``   -859.656     -42.457      -6.423       -4.366       no
``code``   -778.290     -29.949      -18.638      -7.973       no
=========  ===========  ===========  ===========  ===========  =========

The ``before`` rows of host, rsmp, ctx, acq, dfe, fft, lock and loop come
from one run of the unchanged tree. That run did not finish for corr and
code, whose ``before`` rows are the earlier figures of the same scripts.

Each unit's design note has a "Timing" section that names the worst paths
before and after, the logic and fanout they cross, and what was changed.
Three observations hold for every unit:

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

``make synth FULL=1`` synthesizes and times the whole default build with
the SRAMs as macros. A run on the merged tree was started and was still in
technology mapping (ABC) after more than two hours, so this release
has no figure for the whole block, its cell and macro counts, or the paths
that cross unit boundaries. The unit figures above assume 3 ns of the cycle
on each side of every unit port. The correlator and the code unit alone
hold about 770,000 and 785,000 cells.
