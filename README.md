# Ebony-DCLS

Ebony-DCLS is a rollback safety subsystem for up to four dual-core RV64 lockstep pairs. Every
store of a pair is held in a shared 64 KB epoch store buffer until both cores' write streams and
checkpoints of its epoch have compared equal. A detected upset discards the pair's uncommitted
state and restores its last committed checkpoint to both cores, while the other pairs keep their
bandwidth shares. Device reads and interrupts are logged per epoch and replayed. The block is
written in SystemVerilog for ASAP7 at 480 MHz.

```
            core 2p (main)     core 2p+1 (checker)          x NumPairs
               | AXI4 + control    | AXI4 + control
          +----v-----+        +----v-----+
          |eb_capture|        |eb_capture|
          +--+--+--+-+        +----+-----+
    writes   |  |  | copies        |
     +-------+  |  +------->+------v-----+     +-----------+    +--------+
     |          |           | eb_compare |---->| eb_epoch  |<---| eb_irq |<-- irq_i
     |    reads |           +------------+     +-----+-----+    +--------+
     |     +----v-----+  device, atomics             | commit / discard
     |     |  eb_fwd  |<------+ +-------+            |
     |     +----+-----+       +-| eb_io |            |
     |          |     overlay   +---+---+   +--------v--------+   +----------+
     +----------|-------------------|------>|     eb_sbuf     |<->| eb_quota |
                |                   |       | 1,024 x 64 B    |   +----------+
                |  reads   +--------v-+     +--------+--------+
                +--------->| eb_drain |<-------------+ committed lines
                           +----+-----+
   eb_ckpt (checkpoints)        | AXI4 manager      eb_csr (APB4) + eb_ras --> nmi_o, fault_no
```

## Builds

| Build | Pairs | Store buffer | File list |
|---|---|---|---|
| Large | 4 | 256 sets x 4 ways, 1,024 lines of 64 B | `rtl/eb_large.f` |
| Small | 1 | 64 sets x 4 ways, 256 lines of 64 B | `rtl/eb_small.f` |

Simulation also needs `rtl/eb_macros.f`, the models of the ASAP7 SRAM macros. Synthesis takes
the macros from their Liberty files instead.

## Features

- Per-core AXI4 128-bit subordinate with classification by a 16-region table, firewall by
  16-bit domain mask (SLVERR), DECERR outside every region, and burst checks. Device reads,
  shared atomics and the first store after a device write wait at the front of a new epoch.
- Store buffer of 1,024 lines with byte masks under SECDED, gather registers, coalescing within
  an epoch, same-tag ordering across epochs and pairs, flash commit and discard, the set rule
  that keeps a way for every other active pair, a lookahead of each pair's next line, line locks
  and reservations for shared atomics, and forwarding of a pair's own open lines and every
  committed line to its reads.
- In-order compare of both cores' write streams with a 32-beat skew FIFO, read replication to
  the checker, CRC-64 checkpoint signatures, marker alignment and a stall timeout.
- Epoch control with closes on budget, refused allocation, device access, watermark, reclaim,
  interrupt and WFI, and the rollback sequence: halt, discard, answers to owed requests, parallel
  restore of both cores from the double-buffered checkpoint store, restart, retries and fence.
- I/O unit per pair: device reads and shared atomics issued once after the commit in front of
  them and logged in a SECDED log that a replay reads back, a device write hold queue released at
  commit, private atomics (every AWATOP operation at 4 and 8 bytes) and LR/SC.
- Interrupt unit: 64 edge-triggered inputs routed to pairs, delivery to both cores at an epoch
  boundary, a SECDED log keyed by delivery count and replayed with every restart.
- Quota with reserved lines, shared pool, borrowing, reclaim and watermarks.
- Drain with DWRR over committed lines and released device writes, per-pair read credits,
  firewall before issue and ID remap, 32 reads and 32 writes outstanding.
- RAS unit with one record per source (status, address, syndrome, 64-bit timestamp), corrected
  counts with thresholds, leaky buckets, escalation from interrupt to NMI to `fault_no`, and the
  fatal path. ERR_INJECT reaches every protected array and the forced mismatch.
- APB4 registers with lock and counters. The C header is `sw/eb_regs.h`.

The specification is `doc/interface.rst` (with `doc/registers.rst`), and the design review
table is `doc/design_review.rst`. The formal proofs and the property checker bound into every
top-level test are described in `doc/formal.rst`.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | builds the test programs, then runs unit and top-level tests on fixed seeds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | line, branch and cover-point coverage in Verilator over the unit tests and the runs of `dv/cover/top_runs.txt`, per build (`doc/coverage.rst`) |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each against its unit's own test |
| `make formal` | SymbiYosys proofs of the five system properties on the formal build (`doc/formal.rst`) |
| `make planted` | the deliberate faults of `formal/planted.tsv`, each of which must fire its property's assertion |
| `make model` | the protocol models of `model/` (outside CI) |
| `make synth` | synthesis of the whole large build at the slow corner |
| `make synth-unit UNIT=eb_sbuf` | synthesis of one unit of the large build at the slow corner |
| `make -k pnr` | layout of the small build and of the large build's units, with report checks, equivalence of each routed netlist and the netlist test (outside CI) |

`.ci/run` installs what the tests need (the RISC-V cross compiler and the device tree compiler
from Debian, the Spike ISA simulator from PyPI's `spike` package) and runs lint, elab, test and
mutants. The commands of the simulator, synthesis, equivalence and layout tools are kept in
`tools/` (see `tools/README.rst`).

The core models are driven by commit logs of test programs (`dv/tests/cases/`) built with
gcc-riscv64-unknown-elf for rv64ima and run on Spike with `--log-commits`. They have a
write-through L1 data cache, take interrupts through a short handler that logs each one to
memory, and present AMOs and LR/SC as AXI5 atomics and exclusive accesses.

## Layout

`make pnr` takes each block through synthesis and the stock OpenROAD-flow-scripts flow on ASAP7
from one configuration (`syn/pnr/config.mk`) and the block's SDC (`syn/eb.sdc`), at the slow
(WC) and fast (BC) corners. The small build is laid out whole. The large build (about 1.1
million cells) is laid out unit by unit at its own parameters: eb_capture, eb_compare, eb_sbuf,
eb_quota, eb_fwd, eb_epoch, eb_ckpt, eb_io, eb_irq, eb_drain, eb_ras and eb_csr. Units with a
pair parameter are laid out for pair 0, and eb_capture for the main core. `make pnr-small` or
`make pnr-eb_ras` runs one block.

The SRAM macros are placed with a halo of 2 um and joined to the M5 straps of the power grid
through their M4 pins. After routing, `syn/pnr/final_checks.tcl` reports the worst setup and
hold path of each corner, the routed signal nets and the connection of both supply nets, and
`syn/pnr/check_reports.py` fails on any negative slack, slew, capacitance or fanout violation,
router DRC or antenna violation, unrouted net, supply fault, missing report or line it cannot
read. Each routed netlist is then proved equal to the RTL from reset, and an undecided proof
counts as a failure. The small build's netlist also runs uc1_upset from unknown register
values, with `+known_after_reset` checking that every control output is known through reset
and the 16 cycles after it.

Every input needs hold delay of about the clock tree's latency, because the input minimum delay
of 50 ps counts from the ideal clock edge. The flow therefore keeps the hold buffers (HB1xp67
to HB4xp67) usable and repairs hold again after the clock tree with a higher buffer cap.

| Block | Cells | Area (um^2) | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Routed nets | Equivalence |
|---|---|---|---|---|---|---|---|
| eb_ras | 54,944 | 7,417 | 69.9 / 804.9 | 57.8 / 3.7 | 0 | 55,126 of 55,126 | proved |
| eb_quota | 3,932 | 476 | 159.6 / 841.4 | 61.7 / 6.7 | 0 | 4,100 of 4,100 | proved |
| eb_epoch | 6,808 | 844 | 104.4 / 492.6 | 50.5 / 7.9 | 0 | 6,693 of 6,693 | proved |
| eb_csr | 16,112 | 2,043 | 155.8 / 778.9 | 68.9 / 5.2 | 0 | 15,593 of 15,593 | proved |
| eb_ckpt (16 macros) | 19,371 | 10,335 | 75.8 / 490.1 | 68.6 / 4.4 | 0 | 16,735 of 16,735 | proved |
| eb_capture | 14,119 | 1,525 | 76.5 / 471.1 | 50.0 / 6.9 | 0 | 15,275 of 15,275 | differs (see below) |
| eb_compare (11 macros) | | | | | 700 | | not run |
| eb_fwd (16 macros) | | | | | 379 | | not run |
| eb_io | 42,172 | 5,139 | 65.6 / 471.0 | 0.5 / -23.8 | 0 | 42,547 of 42,547 | no answer in 1,800 s |
| eb_drain | 69,218 | 8,615 | 152.0 / 532.0 | 14.5 / -15.7 | 0 | 70,493 of 70,493 | stopped unfinished |
| eb_irq | 19,436 | 2,357 | 34.9 / 493.1 | 73.3 / 8.2 | 0 | 20,471 of 20,471 | not run |
| eb_sbuf | | | | | | | not run |

The small build (288,480 cells and 63 macros from synthesis) did not get past the clock tree. Its
tree for 56,118 sinks has a latency of 308 to 575 ps (266 ps of skew). After the tree, setup
repair ended at -563 ps (worst end `core_rsp_o`), and hold repair stopped at its cap of 68,166
buffers with 22,815 ends still missing hold, so the run was stopped there.

eb_capture is not proved equal to its RTL, and neither is its synthesized netlist: synthesis
turned 16 register bits that no reset sets (such as `u_rsp.u_wr_track.entry_q[102]`) into
constants of their assumed power-up value, and the check finds `cmp_rd_o[17]` different in the
14th cycle after reset. Those bits need a reset for the proof. eb_compare ended detailed routing
with 700 violations (mostly metal spacing and shorts, on M4 along the vertical line x = 57.5 um),
so no parasitics were extracted and it has no timing figures. eb_fwd ended the same way with 379
violations, all on M4 along the right edge of a fakeregfile_128x64 macro (x = 108.7 um). Both
units hold fakeregfile macros, which no other routed block has. eb_io misses hold at the fast
corner by 23.8 ps on 28 ends (worst `io_req_i[99]` to `u_hold.beat_q[906]`), and eb_drain by
15.7 ps on 6 ends, because the hold margin of 5 ps given to repair does not cover the change
from placement to routed wires.

eb_ckpt fails its check on one slew violation (a hold buffer, 371.5 ps against the limit of
320 ps), measured before the flow repaired slew again on the global routes. eb_sbuf has not
been laid out. Every row was measured on an earlier state of its unit's RTL and is to be run
again, and eb_irq's equivalence check was not run because its RTL had changed by then.

Cells count every placed cell but fillers (taps, ties, clock and repair buffers included), and
area is that of the cells and macros.

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Restart after detection | 100 cycles at most | 91 cycles worst over 294 upsets in 18 uc1_upset runs (large seeds 1 to 10, small seeds 1 and 2) and in rollback_many_reads with eight 4-beat fills outstanding | `make test` |
| Faulty bytes at the manager port, use case 1 | none | none, final memory equals Spike's in every uc1_upset run | `make test` |
| Device reads, use case 3 | once each, replays from the log | once each over 12 upsets per run, final memory equals Spike's (uc3_replay, large seeds 1 and 2, small) | `make test` |
| Drain port use while committed data waits | 90% of write beats | 99.9% (uc4_drain) | `make test` |
| Healthy pair's share per 10,000 cycles | within 5% of its weight share | 0.566 to 0.571, 0.286 to 0.289, 0.143 to 0.145 against 0.571, 0.286, 0.143 in three windows (uc2_contain) | `make test` |
| Fatal error to NMI / fault_n | 24 / 48 cycles | 2 / 2 cycles after the report reaches the RAS unit, 3 / 3 after the word leaves the RAM (uc5_escalation on every pair and the small build, tb_ras) | `make test` |
| Write acceptance within a line | 1 beat per cycle | one pair streams 32 consecutive lines at one beat per cycle with no stall (tb_sbuf) | `make test` |
| New-line lookups, all pairs | 1 per cycle | 192 lookups in 192 cycles with 4 pairs while 64 lines of other sets are freed (tb_sbuf) | `make test` |
| Layout at 2,083 ps: no negative slack at WC or BC, no router DRC, every net routed, routed netlist equal to the RTL | every block | met by eb_ras, eb_quota, eb_epoch and eb_csr; eb_ckpt (one slew violation), eb_capture (not proved equal), eb_io and eb_drain (hold at BC), eb_compare and eb_fwd (router DRC) and the small build (stopped behind the clock tree) miss it, see Layout | `make pnr-BLOCK` |
| Netlist of the small build in uc1_upset, from unknown register values | passes, every control output known through reset and 16 cycles after it | passes in 18,967 cycles (the RTL run takes the same count), no unknown control output | `make pnr-gates` |
| Mutants | every one killed or proved equivalent, at most two waived | 41 rows: 37 killed, 3 proved equivalent (M03 and M41 by the equivalence checker on the large build, M05 by a SymbiYosys miter on the formal build), M28 waived | `make mutants` |
| Clock at the ASAP7 slow corner, whole large build, by the synthesis estimate of the layout | 480 MHz (2,083 ps) | missed by 617 ps: 1,084,871 cells, 151,608 registers | `make synth` |
| Clock at the ASAP7 slow corner, per unit | 480 MHz (2,083 ps) | met by eb_sbuf (6 ps to spare), eb_capture (32 ps), eb_compare (1 ps), eb_fwd (19 ps), eb_ras (57 ps), eb_irq (1 ps), eb_csr (9 ps) | `make synth-unit UNIT=...` |

## Known issues

| Item | Reason |
|---|---|
| Whole-block synthesis misses 480 MHz by 617 ps | Measured once the I/O, interrupt and RAS units were in. The worst paths run from a core's `retired` count at the control port through the epoch's front and limit compares to that core's W ready, from the RAS records' timers to the RAS interrupt, and from the interrupt unit's count register to `ctrl_o`. Before those units were added the same target met with 51 ps to spare. |
| Scattered single-beat stores miss the weight shares (uc2_scatter, design review DR-19) | Each pair is accepted about 0.149 writes per cycle (one request at a time under rule K1 and a three-cycle lookup for every new line), so the shares are a third each against 0.571, 0.286 and 0.143. The test stays listed. |
| Shared atomics hold their line lock until their one-instruction epoch commits | Each shared atomic costs two epoch closes. This is stated in the interface specification. |
| One uncommitted interrupt per pair | A second pending interrupt waits for the commit of the first. Interrupt priority is fixed (the RAS interrupt, then the lowest input). |
| No cycle bound for the return of borrowed lines | Borrowed lines come back only as they drain, which depends on the manager port. With the default headroom the watermark keeps a pair near its reservation, so borrowing shows only with a small headroom. |
| Detection before the first commit | A pair whose cores fail before their first checkpoint commits stays halted, neither restored nor fenced. The specification does not state this case. |
| One error report per unit and cycle | A second ECC error in the same cycle of one unit (for example two banks of the store buffer) is not recorded or counted. Manager errors on fwd reads reach no record. |
| Mutant M28 waived | Proved equivalent on the small build. On the large build the equivalence checker ended undecided at 1,800 s and 2,400 s. M05 is proved only for the formal build. |
| Synthesis lint of the small build warns of reads past the end of 1-entry arrays (SV-276) | A one-bit pair number indexes a per-pair array of one entry in the store buffer, quota, fwd and drain (33 places). The large build has none. Simulation gives x there and the netlist any value. |
| io_device_write_release cannot follow lock contention | The trace-driven cores cannot spin, so a run in which the spinlock is contended ends as inconclusive and fails. None occurred in the listed runs. |
| `.ci/run` is above the 10-minute aim | It took 17 minutes on 8 cores with an empty HOME: 167 unit and top-level runs (166 passed, uc2_scatter failed as listed) and 41 mutants. |
| No coverage | Not run in this release. |
| Small build layout stops behind the clock tree | The tree's skew (266 ps) and the setup miss of the synthesized netlist (411 ps by the synthesis estimate) leave hold and setup open at once. See Layout. |
| Input hold delay | Every input path needs about the clock tree's latency of hold delay, because the input minimum delay of 50 ps counts from the ideal edge. eb_ras took 8,431 hold buffers, about a quarter of its synthesized cells. |
