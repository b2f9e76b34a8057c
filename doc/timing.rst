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

Slack is in nanoseconds at the slow corner. ``reg2reg`` excludes paths that
start or end at a unit port, and ``failing`` counts endpoints with negative
plain slack.

Before the fixes (units marked "pending" had not finished synthesis when
these figures were taken, so they have no figure yet):

=========  =========  =========  =========  ==========
unit       wns        reg2reg    failing    repaired
=========  =========  =========  =========  ==========
``acq``    -9.953     -9.953     1,731      -2.771
``dfe``    -17.297    -17.297    1,033      0.472
``host``   1.056      1.833      0          0.830
``rsmp``   -0.393     -0.393     8          -0.393
``code``   -778.290   -51.979    42,058     -29.949
``corr``   -859.656   -859.656   83,657     -42.457
``ctx``    -11.535    -9.931     5,052      -0.133
``fft``    -3.048     -3.048     545        -1.622
``lock``   -10.311    -10.311    2,754      -7.777
``loop``   -21.589    -21.589    9,075      -15.719
=========  =========  =========  =========  ==========

After the fixes (only ``rsmp`` and ``loop`` changed, the other rows stand as
above; the ``loop`` paths are described in its design note):

=========  =========  =========  =========  ==========
unit       wns        reg2reg    failing    repaired
=========  =========  =========  =========  ==========
``rsmp``   0.216      0.216      0          0.216
``loop``   -16.748    -16.748    3,903      -6.378
=========  =========  =========  =========  ==========

Worst paths
-----------

``dfe``
  The plain path starts at the one-hot slot flop of band 0, which selects
  the operands of the shared notch multiplier and drives 870 pins. Alone it
  takes 13.3 ns, and the operand mux it selects another 6.5 ns, ahead of
  about 7 ns of multiplier. After ``repair_design`` the unit meets timing
  with 0.47 ns to spare, and the worst path moves to the zero update of the
  second notch (``step_q`` through the variable shift, the add and the
  clip into ``zero_re_q``). The operand select and the first multiplier
  stage therefore fit once the select is buffered, and we left the RTL as
  it is. With Booth partial products and Kogge-Stone carries we did not
  see the ripple adders of the default mapping.

``rsmp``
  The playback read went from the capture buffer macro through the row mux
  of the RAM wrapper, the hold mux, the lane select and an enable mux into
  ``re_q2``. See the SRAM section for the figures and the fix.

``acq``
  The plain figure is set by a row select flop that fans out into the
  interpolator's ``radicand_q``. After fanout repair the worst path runs
  from ``feed_smp`` through the operand select into the first stage of the
  handoff multiplier (``u_handoff.u_mul.high_q``), with -2.77 ns. The
  operand mux and a wide slice of the product share one cycle, so the
  operands want a register of their own or narrower slices. The signal
  spectrum read is a second failing path, described below.

``ctx``
  The plain figure starts at the TIC flop, which fans out into the
  per-channel state (``chan_state``) of all 48 channels. After fanout
  repair the unit misses by 0.13 ns.

``fft``, ``lock``, ``loop``
  These figures came from a later run of ``make synth`` for these units
  alone. Their worst paths have not been analysed yet.

``code``, ``corr``
  The plain figures are set by flops that drive hundreds of loads through
  unbuffered nets (a channel descriptor into the window fetch of every
  channel, and an engine event into the engines). After fanout repair both
  units still miss by tens of nanoseconds, so their per-channel selection
  logic needs pipelining in the RTL, not only buffering.

``host``
  Meets timing. The worst path is the record buffer read (two-port macro)
  into ``word_data_q`` of the AXI master, with 1.06 ns of plain slack.

SRAM read paths
---------------

SRAM_``dfe``
  The plain path starts at the one-hot slot flop of band 0, which selects
  the operands of the shared notch multiplier and drives 870 pins. Alone it
  takes 13.3 ns, and the operand mux it selects another 6.5 ns, ahead of
  about 7 ns of multiplier. After ``repair_design`` the unit meets timing
  with 0.47 ns to spare, and the worst path moves to the zero update of the
  second notch (``step_q`` through the variable shift, the add and the
  clip into ``zero_re_q``). The operand select and the first multiplier
  stage therefore fit once the select is buffered, and we left the RTL as
  it is. With Booth partial products and Kogge-Stone carries we did not
  see the ripple adders of the default mapping.

``rsmp``
  The playback read went from the capture buffer macro through the row mux
  of the RAM wrapper, the hold mux, the lane select and an enable mux into
  ``re_q2``. See the SRAM section for the figures and the fix.

``acq``
  The plain figure is set by a row select flop that fans out into the
  interpolator's ``radicand_q``. After fanout repair the worst path runs
  from ``feed_smp`` through the operand select into the first stage of the
  handoff multiplier (``u_handoff.u_mul.high_q``), with -2.77 ns. The
  operand mux and a wide slice of the product share one cycle, so the
  operands want a register of their own or narrower slices. The signal
  spectrum read is a second failing path, described below.

``ctx``
  The plain figure starts at the TIC flop, which fans out into the
  per-channel state (``chan_state``) of all 48 channels. After fanout
  repair the unit misses by 0.13 ns.

``fft``, ``lock``, ``loop``
  These figures came from a later run of ``make synth`` for these units
  alone. Their worst paths have not been analysed yet.

``code``, ``corr``
  The plain figures are set by flops that drive hundreds of loads through
  unbuffered nets (a channel descriptor into the window fetch of every
  channel, and an engine event into the engines). After fanout repair both
  units still miss by tens of nanoseconds, so their per-channel selection
  logic needs pipelining in the RTL, not only buffering.

``host``
  Meets timing. The worst path is the record buffer read (two-port macro)
  into ``word_data_q`` of the AXI master, with 1.06 ns of plain slack.
