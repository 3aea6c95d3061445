# Nikko-NTB

Nikko-NTB is a PCIe 5.0 x8 non-transparent bridge for a live-migration card, written in
SystemVerilog for one 533 MHz clock on ASAP7. It joins a host port and a chassis port, each a
512-bit transaction-layer interface with one TLP start per beat, and logs every inbound write
into tracked windows at 4 KiB granularity so that the hypervisor learns, epoch by epoch, which
guest pages the chassis devices dirtied.

```
          host controller                                   chassis controller
       RX |            ^ TX                              RX |            ^ TX
          v            |                                    v            |
   +-------------+  +-------------+                  +-------------+  +-------------+
   | RX framing  |  | TX framing  |                  | RX framing  |  | TX framing  |
   |  (H)        |  |  (H)        |                  |  (C)  epoch |  |  (C)        |
   +------+------+  +------^------+                  +------+------+  +------^------+
          |                |                                |                |
   +------v------+  +------+------+                  +------v------+  +------+------+
   | translation |  | egress q H  |<--FP,NP,FC-------| translation |  | egress q C  |
   |  windows,   |  | FP LP NP    |                  |  windows,   |  | FP LP NP    |
   |  segments,  |  | FC LC stamps|                  |  segments,  |  | FC LC stamps|
   |  RID table  |  +--^------^---+                  |  RID table  |  +--^------^---+
   +--+---+---+--+     |      |                      +--+---+---+--+     |      |
      |   |   |        |      |    non-posted trackers  |   |   |        |      |
      |   |   +--------)------)--> tags, completions <--+   |   +--------)------+
      |   |   FP,NP,FC to C   |    timeouts                 |   descriptors
      |   v                   |                             v
      | register block, errors, doorbells, MSI-X       dirty-page tracker
      v (both BARs)           |                        (bin map, bitmap store,
   local requests (UR, CA,    +------------------------ epoch, drain, log writer,
   register reads) -> LC           LP: records, MSI-X   cut timer)
```

## Features

- Two 512-bit ports, cut-through forwarding with a fixed 10-cycle posted-write latency in every
  build, credit-based flow control with infinite credits and nullify.
- Eight 64-bit windows per side with shadowed registers committed between TLPs, a 32-entry
  segment table on window 0, and a 32-entry requester-ID table.
- Ordering by stamps across five egress queues per port: no read or completion passes an
  earlier posted write, and posted writes pass blocked reads.
- 256 tags per direction with tag and requester remapping, split completions checked in order,
  a programmable completion timeout and quarantine of expired tags. Timeouts are reported on
  their own path, so no error traffic can hold them back.
- Dirty-page tracker: a bin map of four hashed sub-tables of 128 entries and an eight-entry
  stash over 256 bins, two page bitmaps per bin, cuts at exactly one TLP boundary from a
  register or a 64-bit timer compare, and a log ring in host memory with a completion record
  and an interrupt per epoch, all behind the epoch's data.
- Register BAR on each side, 32 doorbells, eight scratchpads and a 32-vector MSI-X table per
  side, error status with a first-error header log, containment state per side, and per-side
  counters of the bridge's own writes that containment drops.
- Build parameters `TRACKER_EN` and `SEGMENT_EN`. Three builds are checked: the default, the
  build without the tracker (`notrk`) and the build without the segment table (`noseg`).

The specification is [doc/interface.rst](doc/interface.rst), the register map
[doc/registers.rst](doc/registers.rst) and the C header [sw/nk_ntb_regs.h](sw/nk_ntb_regs.h).
The plan's review and its tests are in [doc/design_review.rst](doc/design_review.rst), the
test plan in [doc/verification.rst](doc/verification.rst), the proofs in
[doc/formal.rst](doc/formal.rst), the layout in [doc/layout.rst](doc/layout.rst) and the unit
notes in doc/units/.

## Running

The tools and the step each one runs are listed in [tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `bash .ci/run` | what CI runs: installs what is missing, then `make lint test elab mutants-ci coverage formal` |
| `make lint` | Verilator -Wall and slang on the three builds |
| `make test` | every unit and top-level test on fixed seeds with assertions on, and the targets |
| `make test TESTS='top/smoke np_tracker/b2b'` | chosen tests |
| `make elab` | synthesis lint of the three builds: no latch, loop, undriven or multiply driven net |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or the rows of units in CI (every unit's rows are in CI) |
| `make coverage` | line and branch coverage of the RTL under Verilator over every test, with the test plan's cover points |
| `make formal` | the formal proofs, one line per property |
| `make formal-twins` | unit tests with the proofs' simulation twins bound in |
| `make model` | the two protocol models (outside CI) |
| `make test-bugs` | deliberate test bugs, each of which a named checker must report (outside CI) |
| `make synth` | synthesis and timing of the full design at the slow corner (outside CI) |
| `make pnr` | synthesis, layout, the layout check and routed-netlist equivalence of the full design, or of the blocks in `PNR_BLOCKS` (outside CI) |
| `make equiv`, `make equiv-units` | equivalence of one unit's netlist, or of every unit of the default build, to the RTL (outside CI) |
| `make gls` | the synthesized netlist with top/smoke from unknown register values, checking every control output after reset (outside CI) |

Logs are written to build/test/<suite>/<test>.log and the measured targets to
build/test/targets.txt.

## Measured results

Every figure below is printed by the make target named beside it. The limits are the
requirements' figures. The layout, the routed-netlist equivalence and the gate-level run of
the routed netlist were measured on an earlier RTL, as their rows say.

| Target | Limit | Measured | Make target (tests) |
|---|---|---|---|
| Posted-write latency, C RX pins to H TX pins, idle bridge with credit | at most 12 cycles, equal in both builds, for tracker hit and allocate | 10 cycles in both builds, untracked, tracked new region, tracked same region | `make test` (top/latency, top/latency_notrk) |
| Inbound 256-byte writes over 200 regions, cut every 16,384 cycles | at least 97% of the build without the tracker | 50.21 against 51.20 bytes per cycle, 98.1% | `make test` (top/tracked_tput, top/tracked_tput_notrk) |
| Cut to completion record and MSI-X at H TX, 256 dirty bins, host data at half load | at most 1,500 cycles | 822 (all dense), 662 (sparse mix) | `make test` (top/drain_dense, top/drain_sparse) |
| 512-byte reads from the host, completer latency 800 cycles | at least 53.2 bytes of read data per cycle | 56.9 | `make test` (top/read_bw) |
| Containment exit, 256 live tags, idle H TX | by C + 261, the specification's bound | C + 258 to C + 259 | `make test` (top/contain_exit_idle) |
| Mutants, one-line faults drawn across the units | every one killed, at most two waived | 28 of 30 killed; M014 and M032 waived with reasons, not shown equivalent (M036 replaced M026, whose line is gone) | `make mutants-ci` |
| RTL line and branch coverage, three builds | at least 90% each, every exclusion with a reason, the test plan's cover points | 94.0% of lines and 97.5% of branches over all 227 tests of `make test`; each build alone at least 94.0% and 96.7%; 40 of 40 cover points hit | `make coverage` |
| Formal proofs | every property proved, or bounded at its stated depth | 120 properties proved, 3 bounded at their stated depths (egress progress 21, LP through the RAM 12, timeout progress 52), 25 cover statements reached, none failed | `make formal` |
| Clock, 533 MHz (1.876 ns), slow corner, synthesis estimate | no negative slack | missed: -106.4 ps worst slack, -767 ps in all over 14 endpoints, all in the non-posted tracker's round-robin picks (423,515 cells, 93,800 registers; see the known issues) | `make synth` |
| Layout, full design, WC and BC at 1.876 ns | every net routed, no router DRC fault, no negative setup or hold slack, minimum and maximum delay on every port | met on the RTL before the latest timing and error-path changes: setup 55.8 ps (WC) and 781.0 ps (BC), hold 30.6 ps (WC) and 0.38 ps (BC), no fault, no unrouted net, both delays on all 2,523 ports; 485,268 cells, 99 `fakeregfile_128x64` and 8 `fakeregfile_32x46` | `make pnr` |
| Routed netlist equal to its RTL | proved | the full design's routed netlist above, in one piece (682 s, 10.4 GB) | `make equiv` |
| Synthesized units equal to their RTL | proved | all 18 unit netlists (437,112 cells) and the top with the units as boxes, on the present RTL | `make equiv-units` |
| Gate-level run from unknown values | top/smoke passes, every control output known after reset | passes on the present synthesized netlist, 1,550 cycles a side checked, none unknown; also on the routed netlist above | `make gls` |

The tests, their checks and cover points are described in the test plan
([doc/verification.rst](doc/verification.rst)), and the proofs in
[doc/formal.rst](doc/formal.rst). `make test` runs every unit suite and the top-level suite
in the three builds on fixed seeds with assertions on, and with the proofs' simulation twins
bound in.

## Known issues

Each line is a missed target, a step not yet done or a weakness found by reasoning or by a
probe, with its reason. No test in `make test` fails, and `dv/known_issues.txt` lists none.

- Clock: `make synth` misses 533 MHz at the slow corner by 106.4 ps on 14 endpoints, all in
  the non-posted tracker's round-robin expiry and release picks (`nk_npt_pick`), a search
  over 256 tags in one cycle. RTL fixes cleared every other failing path (the TX credit
  check, the egress grant and the tag take, the cut timer's compare sum, the translation's
  offset subtract). The same pick logic gave -36.8 ps in the run before the last merge, which
  changed only the LP queue, so the figure moves by tens of picoseconds from run to run
  because synthesis times wires by fan-out alone. The next step is a two-level pick with
  registered group summaries. Synthesis's own estimate with layout wires, the clock tree
  and port buffers puts the same netlist within the clock with 10 ps to spare, and the layout of the
  earlier RTL met it after repair, but `make synth` judges the ideal-clock figure.
- Equivalence lets the netlist take any value where the RTL leaves an x, in `nk_local_req`,
  `nk_egress_q` and `nk_tracker` (an unselected arm of an if/else-if chain for registers that
  hold their value). The flat netlist in one piece was proved only on the earlier RTL
  (1,666 s, 10.2 GB). The builds without the tracker or the segment table are neither proved
  nor run at gate level, and the gate-level run has no delays.
- Layout: `make pnr` was run on the RTL before the latest timing fixes and error-path
  changes, and not repeated, because the full design takes about 90 minutes in the flow.
  That layout passed every item but equivalence, which `make pnr` could not call yet; its
  routed netlist was then proved with `make equiv` against the RTL it came from. BC hold
  met by only 0.38 ps. The 128x64 register file
  routes only from a copy of its LEF with its M4 power straps moved off the pins, because
  the platform's straps sit 0.024 um from them, inside the end-of-line spacing. A unit laid
  out alone (the egress queue) misses hold at its inputs by 224 ps under the chip's port
  delays. The fast library has no input-to-output timing for XOR2 and XNOR2 (x1, x2), so BC
  paths through them are not timed.
- Formal: the egress proofs are full for H TX and C TX at two beats per queue, and FP and FC
  are also proved through the RAM at four beats. LP through the RAM is bounded at 12 cycles,
  because a k-induction at k = 6 failed its step on a missing invariant. The egress progress
  property is bounded at 21 cycles. The timeout progress proof assumes that no request takes
  a tag once completions stop; with takes free, bmc reached 46 of 52 cycles and pdr stopped
  undecided at frame 21 after 30 minutes.
- Coverage: Verilator does not count the arms of an `if` or `case` inside a function that
  end in `return`, and those 67 points (41 lines, 26 branches) stay in the figures as
  misses.
- Mutants: M014 and M032 are the two waived survivors, with their reasons, and are not shown
  equivalent (eqy did not finish on the non-posted tracker in 15 minutes, and it cannot
  compare a changed reset value).
- The tracker pipeline model runs at two bins and two keys with a descriptor FIFO of depth
  two, with the log writer's record wait, and finds DR6b when the visit check is removed.
  With three keys it does not finish in five minutes. The ordering model covers one
  direction.
- The reference model accepts either outcome for a completion that arrives from a side up
  to 5 cycles before that side is contained (forwarded, or dropped as late with a CA to the
  requester), and leaves the affected counters open, because the specification allows
  both.
- The error flood test allows 8 cycles beyond the specification's expiry bound for the path
  from the expiry to the TX pins, which the specification does not state.
- The initialization sweep after reset takes 256 cycles, where the plan gives 128, because
  it clears the bitmap's 256 bins one a cycle. RX credits are withheld until it ends, so the
  first is returned in cycle 257 in every build (top/reset_sweep).
- The full-LP case of an MSI-X entry rewrite is tested on C TX (4 messages) only, not on
  H TX (32 TLPs).
