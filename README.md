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

- Two 512-bit ports, cut-through forwarding with a fixed 10-cycle posted-write latency in both
  builds, credit-based flow control with infinite credits and nullify.
- Eight 64-bit windows per side with shadowed registers committed between TLPs, a 32-entry
  segment table on window 0, and a 32-entry requester-ID table.
- Ordering by stamps across five egress queues per port: no read or completion passes an
  earlier posted write, and posted writes pass blocked reads.
- 256 tags per direction with tag and requester remapping, split completions checked in order,
  a programmable completion timeout and quarantine of expired tags.
- Dirty-page tracker: a bin map of four hashed sub-tables of 128 entries and an eight-entry
  stash over 256 bins, two page bitmaps per bin, cuts at exactly one TLP boundary from a
  register or a 64-bit timer compare, and a log ring in host memory with a completion record
  and an interrupt per epoch, all behind the epoch's data.
- Register BAR on each side, 32 doorbells, eight scratchpads and a 32-vector MSI-X table per
  side, error status with a first-error header log, and containment state per side.
- Build parameters `TRACKER_EN` and `SEGMENT_EN`.

The specification is [doc/interface.rst](doc/interface.rst), the register map
[doc/registers.rst](doc/registers.rst) and the C header [sw/nk_ntb_regs.h](sw/nk_ntb_regs.h).
The plan's review and its tests are in [doc/design_review.rst](doc/design_review.rst), the
test plan in [doc/verification.rst](doc/verification.rst) and the unit notes in doc/units/.

## Running

The tools and the step each one runs are listed in [tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `bash .ci/run` | what CI runs: installs what is missing, then `make lint test elab mutants-ci coverage formal` |
| `make lint` | Verilator -Wall and slang on the default build and the build without the tracker |
| `make test` | every unit and top-level test on fixed seeds with assertions on, and the targets |
| `make test TESTS='top/smoke np_tracker/b2b'` | chosen tests |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or the rows of units in CI (every unit's rows are in CI) |
| `make coverage` | line and branch coverage of the RTL under Verilator, with the test plan's cover points |
| `make formal` | the formal proofs, one line per property |
| `make formal-twins` | unit tests with the proofs' simulation twins bound in |
| `make model` | the two protocol models (outside CI) |
| `make synth` | synthesis and timing of the full design (outside CI) |

Logs are written to build/test/<suite>/<test>.log and the measured targets to
build/test/targets.txt.

## Measured results

Every figure below is printed by the make target named beside it. The limits are the
requirements' figures.

| Target | Limit | Measured | Make target (tests) |
|---|---|---|---|
| Posted-write latency, C RX pins to H TX pins, idle bridge with credit | at most 12 cycles, equal in both builds, for tracker hit and allocate | 10 cycles in both builds, untracked, tracked new region, tracked same region | `make test` (top/latency, top/latency_notrk) |
| Inbound 256-byte writes over 200 regions, cut every 16,384 cycles | at least 97% of the build without the tracker | 50.21 against 51.20 bytes per cycle, 98.1% | `make test` (top/tracked_tput, top/tracked_tput_notrk) |
| Cut to completion record and MSI-X at H TX, 256 dirty bins, host data at half load | at most 1,500 cycles | 821 (all dense), 661 (sparse mix) | `make test` (top/drain_dense, top/drain_sparse) |
| 512-byte reads from the host, completer latency 800 cycles | at least 53.2 bytes of read data per cycle | 56.9 | `make test` (top/read_bw) |
| Mutants, one-line faults drawn across the units | every one killed, at most two waived | 28 of 30 killed, M014 and M032 waived as equivalent (reasons in the table) | `make mutants` |
| RTL line and branch coverage, both builds | at least 90% each, every exclusion with a reason, the test plan's cover points | 93.3% of lines and 96.6% of branches; 38 of 40 cover points hit (see the known issues) | `make coverage` |
| Formal proofs | every property proved, or bounded at its stated depth | 49 properties proved, 20 bounded at their stated depths, 23 cover statements reached, none failed | `make formal` |
| Clock, 533 MHz (1.876 ns), slow corner, synthesis estimate | no negative slack | -37.9 ps worst slack, -150 ps in all over 11 endpoints (see the known issues) | `make synth` |

The tests, their checks and cover points are described in the test plan
([doc/verification.rst](doc/verification.rst)), and the proofs in
[doc/formal.rst](doc/formal.rst). `make test` runs every unit suite and the top-level suite
in both builds on fixed seeds with assertions on, and with the proofs' simulation twins
bound in.

## Known issues

Each line is a missed target, a step not yet set up or a weakness found by reasoning or by a
probe, with its reason. No test in `make test` fails, and `dv/known_issues.txt` lists none.

- Clock: `make synth` misses 533 MHz at the slow corner by 37.9 ps on 11 endpoints. The
  paths run from the TX data credit count through the credit check and the egress grant
  into the non-posted tracker's free-tag count and the TX data register. Three rounds of RTL
  fixes took the worst slack from -92.9 ps to this; the best single run gave -15.2 ps on the
  same path. The figure moves by tens of picoseconds from run to run, because synthesis
  times wires by fan-out alone.
- `make pnr` is not set up. A trial of the router on the full design stopped at the
  register-file macro pins. Equivalence of a routed netlist to the RTL and the gate-level
  simulation from unknown values, which a release needs, have not been run.
- Coverage: two cover points of the tag-reuse group are not hit (a tag freed by a
  completion and reused within three cycles of the first allowed cycle, and one freed by a
  quarantine and reused 4 to 15 cycles after it), and are listed in
  `cov/known_misses.txt`. Thirteen randomized top-level tests do not run under Verilator,
  whose constraint solver fails on one constraint of the request generator, and the bin map,
  register and tracker unit benches do not build in it, so `make coverage` counts the other
  tests only. Verilator does not count the arms of an `if` or `case` inside a function that
  ends in `return`, and those 65 points stay in the figures as misses.
- The egress ordering proofs are full only for the NP queue. The other queues, the arbiter
  and the ordering rules are bounded at 8 cycles and the egress progress property at 21.
  C TX, whose LP holds messages in flops, has no proof harness. The timeout progress proof
  assumes that no request takes a tag once completions stop; with takes free it reached
  only 46 of 52 cycles in the time given (see the formal document).
- The tracker pipeline model runs at two bins and three keys with a descriptor FIFO of
  depth two. `make model` runs it without the log writer's record wait, because with the
  wait, which finds the stale-free fault DR6b, the full check did not finish in 13 minutes.
  The ordering model covers one direction.
- Expiries of the non-posted tracker wait while its match stage logs an error event in
  every cycle, because the error output carries one event a cycle and a dropped
  completion's event cannot wait. They resume at the first gap.
- A containment exit with all 256 tags live waits for the tracker to retire them, one per
  cycle at best and slower while the requester's TX port sends other TLPs.
- Writes of the log writer and MSI-X messages that containment of the host side drops are
  not counted. The tracker declares overflow for the epoch, so lost records are reported.
- The configuration mismatch report is in the shared error status, which both sides read,
  but its error pulse and interrupt go to the host side only.
- The tag check of the reference model allows a tag to be reused anywhere in the range the
  specification leaves open, so a release up to four cycles early is not caught.
- The scoreboard builds an MSI-X message's expected address and data from the table when
  it sees the message on TX. A message that entered LP before the entry was rewritten
  leaves, correctly, with the old entry, and the scoreboard would report it. No test does
  this.
- The initialization sweep after reset takes 256 cycles, where the plan gives 128, because
  it clears the bitmap's 256 bins one a cycle.
