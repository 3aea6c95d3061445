Nikko-NTB layout
================

We lay the design out with the stock OpenROAD-flow-scripts flow on the ASAP7 platform, from
the synthesized netlist, at two corners: WC (slow cells, SS) and BC (fast cells, FF), with the
register-file macros in both. ``make pnr`` does it block by block. Each block is synthesized
with its own top and parameters by the same synthesis script as ``make synth``, laid out from
``syn/config.mk`` and ``syn/nk_ntb_top.sdc``, checked by ``syn/pnr_check.py`` and compared
with the RTL by ``make equiv``. The default block, ``full``, is the whole design with the
tracker.

.. code-block:: shell

   make pnr                                    # the full design
   make pnr PNR_BLOCKS=nk_egress_q             # one unit, top and name alike
   make pnr PNR_BLOCKS=nk_egress_ram_q pnr_nk_egress_ram_q_PARAMS='WIDTH=576 DEPTH=128'

A block's work folder is ``build/pnr/<block>/``. The routed netlist is
``results/asap7/<top>/base/6_final.v`` in it, beside the flow's DEF, GDS, SDC and reports, and
``result.txt`` holds the check's lines.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value and reason
   * - Floorplan
     - 40% core utilization, square core, 2 um margin, placement density 0.55
   * - Corners
     - ``CORNERS = WC BC``, each with the three register-file Liberty files added
   * - Macro halo
     - 5 um beside and 2 um above and below each macro (``MACRO_PLACE_HALO``), and rows kept
       3 um off (``MACRO_ROWS_HALO_X``), so that the pin column has a channel
   * - Macro grid
     - ``syn/macro_grid.tcl``, run after macro placement, moves each macro by less than one
       track so that its pins lie on M4 tracks (0.048 um pitch) and M5 tracks, and fixes it
   * - 128x64 register file
     - read from a copy of the platform's LEF made by ``syn/macro_lef.py``, with the M4
       supply straps starting 0.096 um from the pin edge instead of 0.048 um
   * - Reset timing
     - ``syn/time_reset.tcl``, run before clock tree synthesis, sets ``nk_time_reset`` and
       reads the SDC again, so ``rst_n`` is timed from there on
   * - Hold margin
     - ``HOLD_SLACK_MARGIN = 20``: hold is repaired to +20 ps, because routing takes some of
       the margin at BC, and with 10 ps a path into a register-file write port ended 0.97 ps
       short there
   * - Repair after routing
     - after detailed routing, the route stage's hook times the routed design on parasitics
       extracted with the platform's rules, repairs hold to the same margin
       (``ROUTED_HOLD_MARGIN``) and setup where it misses, on every path, routes the changed
       nets and extracts again. Global routing's repair times the wires by estimates, and
       the routed clock tree can reach a capture register tens of picoseconds after its
       launch register, which a repair before detailed routing cannot see
   * - Final figures
     - ``syn/final_checks.tcl``, run after the flow's final report, writes the worst setup and
       hold paths of each corner and the count of unrouted signal nets

The 128x64 register file is the only macro whose LEF needed a change. Its pins sit on M4 at
the left edge, 0.024 um wide, with the macro's own VDD and VSS straps on the same tracks
starting 0.024 um to their right. The M4 end-of-line rule wants 0.04 um, so every wire that
lands on such a pin breaks it against the strap, and no placement can avoid that. The 64x64
and 32x46 register files start their straps at 0.096 um, and the copy does the same. The
macro has no GDS in the platform, so the change only concerns routing blockage.

Before placement the reset is not buffered, and the SDC leaves ``rst_n`` untimed unless
``nk_time_reset`` is set (``make synth`` times data pins only). From clock tree synthesis on,
the flow times ``rst_n`` like any other input, with the same input delays, and the final SDC
has no false path from a port.

The check
---------

``syn/pnr_check.py`` reads the flow's reports and prints one line with ``pass`` or ``fail`` for
each item below, then one for the block. Any missing report or line it cannot parse is a
failure.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Item
     - Pass when
     - Read from
   * - flow
     - the flow exits 0
     - the flow's exit status
   * - WC and BC setup, hold
     - worst slack at least 0 at 1.876 ns
     - ``6_timing_<corner>_<setup|hold>.rpt``
   * - route DRC
     - no fault left by detailed routing
     - ``5_route_drc.rpt``
   * - unrouted
     - every signal net with two or more pins has wire
     - ``6_unrouted.rpt``
   * - BC timed cells
     - no ``XOR2x*`` or ``XNOR2x*`` cell, whose arcs BC would not time
     - the cells of ``6_final.v``
   * - port delays
     - every input but ``clk`` and every output has a minimum and a maximum delay, and no
       port has a false path
     - ``6_final.sdc`` and the ports of ``6_final.v``
   * - equivalence
     - ``make equiv`` on the routed netlist exits 0
     - its exit status, log in ``equiv.log``

Results
-------

The present RTL was laid out in both builds, by ``make pnr`` (block ``full``) and ``make pnr
PNR_BLOCKS=x16``, run side by side on an 8-core machine with 3 and 5 cores while tests ran
beside them. Both builds pass every item of the check. The repair after detailed routing
found the routed design short of the 20 ps hold margin at 420 endpoints in the default
build and 896 in the x16 build, and put in 8,919 and 12,252 hold buffers over two rounds.
The worst routed hold slack before it, 6.57 ps and -2.90 ps, is the lower of the two
corners. Each routed netlist was proved equal to its RTL by ``make equiv`` with ``EQUIV_NETLIST``,
the step that ``make pnr`` ends with. The default build's step ran alone as the same
``make equiv`` call, because beside the x16 build's it ran out of memory.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - Default build (``make pnr``)
     - x16 build (``make pnr PNR_BLOCKS=x16``)
   * - Worst setup slack at 1.876 ns, WC
     - 49.49 ps
     - 9.49 ps
   * - Worst setup slack, BC
     - 505.16 ps
     - 479.01 ps
   * - Worst hold slack, WC and BC
     - 52.72 ps and 20.13 ps
     - 55.93 ps and 20.10 ps
   * - Worst hold slack after detailed routing, before its repair
     - 6.57 ps
     - -2.90 ps
   * - Faults left by detailed routing, unrouted nets
     - 0, 0
     - 0, 0
   * - Ports with a minimum and a maximum delay
     - all 1,421 inputs but ``clk`` and 1,234 outputs, no false path
     - all 2,527 inputs but ``clk`` and 2,342 outputs, no false path
   * - XOR2 and XNOR2 cells
     - 0
     - 0
   * - Cells without taps and fillers
     - 635,547
     - 1,066,352
   * - Macros
     - 99 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``
     - 122 ``fakeregfile_128x64``, 18 ``fakeregfile_64x64``, 16 ``fakeregfile_32x46``
   * - Flow time after synthesis
     - 51 min 56 s on 3 cores
     - 108 min 52 s on 5 cores
   * - Routed netlist equal to its RTL
     - proved in one piece, 238 s
     - proved in one piece, 750 s
   * - Check
     - pass
     - pass

Input paths
-----------

The port delays are given against the ideal clock, with 40 ps of minimum input delay, while
the registers behind the inputs are clocked after the clock tree's insertion delay, about
350 ps to 400 ps at BC and 550 ps to 650 ps at WC in the x16 layout. Hold repair therefore
puts a chain of buffers behind every input, sized at BC. At WC such a chain is about 2.3 times slower
than at BC, while the clock tree is only 1.4 times slower, so an input path keeps about
950 ps at WC for its logic and wires. Where two inputs share a cone of logic, repair can
put the chains of both in series on one path, which no longer fits the cycle.

The RTL therefore keeps the cones of different input pins apart in front of their
registers. TX framing registers the clear of link down and reset on its own and applies it
as its credit registers are read, so the ``link_up`` and ``rst_n`` pins reach that one
register and the controller's credit pins reach theirs. RX credit gates its outputs with
the ``link_up`` and ``rst_n`` pins alone. Synthesis leaves ``rst_n`` untimed and may merge
it deep into the logic in front of a register, so registers that need no reset, such as the
x16 read data of the translation registers, have none.

Outputs lose the same insertion delay, because a register launches late against an output
delay given against the ideal clock. The RX credit outputs and the TX valids are registers
gated by the ``link_up`` and ``rst_n`` pins, and both the register path and the
pin-to-pin path through the gate meet the output delay.

Known limits
------------

- Units laid out alone fail hold at their inputs under the chip's port delays, because the
  unit's own clock tree makes every input late against them.
- The 128x64 register file routes only from the LEF copy with its straps cut back.
- The flow takes from under an hour to nearly two hours for the full design, with the build
  and the load of the machine, so CI does not run ``make pnr``.
