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
| `bash .ci/run` | what CI runs: installs what is missing, then `make lint test elab mutants-ci` |
| `make lint` | Verilator -Wall and slang on the default build and the build without the tracker |
| `make test` | every unit and top-level test on fixed seeds with assertions on, and the targets |
| `make test TESTS='top/smoke np_tracker/b2b'` | chosen tests |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or the rows of units in CI |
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
| Mutants, one-line faults drawn across the units | every one killed, at most two waived | see below | `make mutants` |
| Clock, 533 MHz (1.876 ns), slow corner, synthesis estimate | no negative slack | see the known issues | `make synth` |

The tests, their checks and cover points are described in the test plan. `make test` runs
every unit suite and the top-level suite in both builds on fixed seeds with assertions on.

## Known issues

Each line is a missed target, a step not yet set up or a weakness found by reasoning or by a
probe, with its reason. No test in `make test` fails; `dv/known_issues.txt` lists none.

- Clock: `make synth` misses 533 MHz at the slow corner. The worst path is the register
  write into the translation windows' shadow registers (about -93 ps in the last run, and a
  few paths of tens of picoseconds elsewhere). Two rounds of RTL fixes have not closed it.
- `make pnr` is not set up. A trial of the router on the full design stopped at the
  register-file macro pins. Equivalence of a routed netlist to the RTL and the gate-level
  simulation from unknown values, which a release needs, have not been run.
- The tracker pipeline model runs at two bins and three keys with a descriptor FIFO of
  depth two, and the drain's second visit after a squashed replay (DR8) is not in the
  checked run. The ordering model covers one direction.
- A vector masked after its MSI-X message was picked still sends that message.
- The configuration mismatch report always names the host side.
- Writes of the log writer that containment of the host side drops are not counted.
- A containment exit with all 256 tags live waits about 260 cycles for the non-posted
  tracker, which retires one tag per cycle.
- The non-posted tracker's expiries wait while the match stage logs an event in every
  cycle, and reads wait for a tag while split completions update the entry RAM in every
  cycle. The expiry pick always serves the lowest eligible tag, so a high tag can wait
  behind lower tags that keep timing out.
- The reference model retires a tag in the cycle its last completion enters, so a tag reused
  early by the bridge within one timeout period would not be caught.
- The initialization sweep after reset takes 256 cycles, where the plan gives 128.
