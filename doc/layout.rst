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

The present RTL, with release 1.2's changes, was laid out in its default build by one run
of ``make pnr`` (block ``full``) with 8 cores, while the x16 layout ran beside it. It
passed every item of the check. The equivalence step of that run was stopped by the
machine running out of memory, and ``make equiv`` with ``EQUIV_NETLIST`` naming the routed
netlist then ran alone:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make pnr``, block ``full``, present RTL)
     - WC (SS)
     - BC (FF)
   * - Worst setup slack at 1.876 ns
     - 25.41 ps (input ``rst_n`` to ``cfg_h_q``)
     - 514.79 ps
   * - Worst hold slack
     - 26.38 ps
     - 4.69 ps (``u_npt_h.u_match`` to a register file of ``u_egq_c``'s FP queue)
   * - Faults left by detailed routing, unrouted nets
     - 0, 0
     -
   * - Ports with a minimum and a maximum delay
     - 1,421 inputs but ``clk``, 1,234 outputs, all of them, no false path
     -
   * - XOR2 and XNOR2 cells
     - 0
     -
   * - Cells after layout, macros
     - 632,710 without taps and fillers; 99 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``
     -
   * - Run time
     - 11 min 5 s for the flow after synthesis
     -
   * - Routed netlist equal to its RTL
     - proved in one piece, 564 s (``make equiv`` with ``EQUIV_NETLIST``, run alone)
     -

The x16 build of the same RTL was laid out whole, as block ``x16`` (``make pnr
PNR_BLOCKS=x16``, 8 cores). It passed every item of the check but WC setup, whose worst
slack is -81.03 ps, so the layout fails. The worst path runs from the ``c_link_up`` pin
through about 60 hold buffers to TX framing's header credit count (``u_txf_c.hdr_count``).
Hold repair puts such buffers on every input, because the port delays are given against
the ideal clock and the registers behind the inputs are clocked about 300 ps later. BC
setup is 440.31 ps, hold 27.10 ps (WC) and 5.88 ps (BC), with no routing fault and no
unrouted net, both delays on all 2,527 inputs but ``clk`` and 2,342 outputs, and no XOR2 or
XNOR2 cell. It has 1,087,917 cells without taps and fillers, 122 ``fakeregfile_128x64``, 18
``fakeregfile_64x64`` and 16 ``fakeregfile_32x46``, and the flow took 28 min 37 s after
synthesis beside the default build's layout. Its routed netlist was proved equal to its RTL
in one piece in 237 s.

The rest of this section gives the layout of release 1.1.

One run of ``make pnr`` on a clean clone laid out the full design of release 1.1 (block
``full``, top ``nk_ntb_top`` with the tracker) and passed every item of the check.
The equivalence step that ``make pnr`` ends with was cut off when the disk of the machine
filled, and the same ``make equiv`` call on the routed netlist was then run again alone and
proved it equal to its RTL.
The builds without the tracker or the segment table were not laid out.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make pnr``, block ``full``)
     - WC (SS)
     - BC (FF)
   * - Worst setup slack at 1.876 ns
     - 17.51 ps (input ``h_tx_cr_cpl_data[0]`` to ``u_txf_h.data_in``)
     - 782.59 ps
   * - Worst hold slack
     - 16.57 ps
     - 5.69 ps (``u_xlat_c.st1_diff_lo`` to ``st2_offset``)
   * - Faults left by detailed routing
     - 0
     -
   * - Unrouted nets
     - 0
     -
   * - Ports with a minimum and a maximum delay
     - 1,421 inputs but ``clk``, 1,234 outputs, all of them, no false path
     -
   * - XOR2 and XNOR2 cells
     - 0
     -
   * - Cells after synthesis, after layout
     - 529,327 (108,126 registers), 619,465 without taps and fillers
     -
   * - Macros
     - 99 ``fakeregfile_128x64``, 8 ``fakeregfile_32x46``
     -
   * - Run time
     - 22 min 3 s for the flow after synthesis
     -
   * - Routed netlist equal to its RTL
     - proved in one piece, 522 s (``make equiv`` with ``EQUIV_NETLIST``)
     -

The flow ran with 6 threads on an 8-core machine shared with other jobs. The hold margin of
10 ps (``HOLD_SLACK_MARGIN``) carried through to WC but not fully to the routed BC corner,
where the worst hold path, between two pipeline stages of ``u_xlat_c``'s translation, meets
by 5.69 ps. Release 1.0's layout met BC hold by 0.48 ps.

The final timing uses extracted parasitics. The platform's fast library times
``XOR2`` and ``XNOR2`` under other groups than the slow library, so with both corners read
the timer passes those cells' input-to-output arcs by at BC, and a hold failure through them
would go unseen. Synthesis and the flow therefore leave out every ``XOR2x*`` and ``XNOR2x*``
cell (``SYN_DONT_USE`` in ``syn/asap7.mk`` and ``DONT_USE_CELLS`` in ``syn/config.mk``, which
overrides the platform's list), and the check fails on any such cell in the routed netlist,
so every path is timed at both corners.

An earlier run, on the RTL of the previous layout, laid out the host-side egress queue alone
(``make pnr PNR_BLOCKS=nk_egress_q``, default parameters). It routed with no fault and no
unrouted net and met setup, but missed hold at its ports.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make pnr``, block ``nk_egress_q``)
     - WC (SS)
     - BC (FF)
   * - Worst setup slack at 1.876 ns
     - 33.78 ps
     - 502.58 ps
   * - Worst hold slack
     - -223.87 ps (input ``fc.data[109]`` to ``u_fc.slot[109]``)
     - -125.04 ps
   * - Faults left by detailed routing, unrouted nets
     - 0, 0
     -
   * - Ports with a minimum and a maximum delay
     - 2,541 inputs but ``clk``, 1,095 outputs, all of them
     -
   * - Cells after synthesis, after layout
     - 35,353 (8,652 registers), 66,453
     -
   * - Macros
     - 27 ``fakeregfile_128x64``, 4 ``fakeregfile_32x46``
     -
   * - Run time
     - 11 min 11 s for the flow
     -

The SDC's port delays describe the chip's pins, with 40 ps of minimum input delay against an
ideal clock. A unit's inputs see its own clock tree, about 400 ps late at WC, so every input
needs that much hold delay. Hold repair found 9,861 endpoints short after clock tree synthesis
and 7,100 after global routing, and both times stopped at its buffer limit (10,121 and 12,259
buffers). In the full design these nets are internal and are timed register to register.

Known limits
------------

- Units laid out alone fail hold at their inputs under the chip's port delays (see above).
- BC hold meets by 4.69 ps after routing, although hold was repaired to a 20 ps margin.
- The 128x64 register file routes only from the LEF copy with its straps cut back.
- The flow has taken from 5 minutes (the present RTL on 8 cores) to 90 minutes (release 1.1
  on a shared machine) for the full design, so CI does not run ``make pnr``.
