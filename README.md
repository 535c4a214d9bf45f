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
from Debian, the Spike ISA simulator from PyPI's `spike` package) and runs lint, elab, test,
mutants and formal. The commands of the simulator, synthesis, equivalence and layout tools are kept in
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

Figures are from the make target named in each row, on the RTL of this repository unless the
row says otherwise. The synthesis script aims at 0.928 of the period, so a unit that meets its
clock shows about 150 ps to spare and that time is kept for the wires of layout (see
`tools/README.rst`).

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Restart after detection | 100 cycles at most | 91 cycles worst over 290 upsets in 18 uc1_upset runs (large seeds 1 to 10, small seeds 1 and 2) and in rollback_many_reads with eight 4-beat fills outstanding | `make test` |
| Faulty bytes at the manager port, use case 1 | none | none, final memory equals Spike's in every uc1_upset run | `make test` |
| Use case 2, healthy pair's share per 10,000 cycles | within 5% of its weight share | within about 1% of 0.571, 0.286 and 0.143 in every window (uc2_contain); pair 0 fenced with its record | `make test` |
| Use case 3, device reads | once each, replays from the log | once each over 12 upsets per run, final memory equals Spike's (uc3_replay, large seeds 1 and 2, small) | `make test` |
| Use case 4, drain port use while committed data waits | 90% of write beats | 99.9% (uc4_drain) | `make test` |
| Use case 5, fatal error to NMI / fault_n | 24 / 48 cycles | 2 / 2 cycles after the report reaches the RAS unit, 3 / 3 after the word leaves the RAM (uc5_escalation on every pair and the small build, tb_ras) | `make test` |
| Detection before the first commit | restart without restore, fence at the third | passes on both builds (first_ckpt_upset, first_chk_write_upset, first_fence) | `make test` |
| Write acceptance within a line | 1 beat per cycle | 96 beats with no stall, and 32 consecutive lines with no stall for one pair (tb_sbuf) | `make test` |
| New-line lookups, all pairs | 1 per cycle | 192 lookups in 192 cycles with 4 pairs (tb_sbuf) | `make test` |
| Manager port wait of a pair with committed data | the bound of the interface specification (Manager port) | longest wait 70 cycles under the bound for every pair (tb_drain); drain turn proved by k-induction | `make test`, `make formal` |
| Return of borrowed lines | the bound of the interface specification (Quota) | 585 and 480 cycles against bounds of 1,900 and 1,823 (tb_drain seeds 1 and 2); not reached at the top level, see Known issues | `make test` |
| Formal proofs of the five properties | each proved, bounded proofs state their depth | commit gate (k-induction, depth 4), reservation return (k-induction, depth 8), drain turn (k-induction, depth 3), firewall (k-induction, depth 2), single drain (bounded, depth 14), all PASS (`doc/formal.rst`) | `make formal` |
| Property assertions in simulation | each fires on its planted fault | 4 of 5 fire (commit gate, single drain, drain turn, firewall); the reservation-return fault is not shown | `make planted` |
| Line and branch coverage | 90% of each, per build | small 96.2% lines, 89.9% branches; large 97.5% lines, 93.3% branches (top-level runs only, see Known issues) | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 41 rows: 35 killed, 3 proved equivalent (M03 and M41 by the equivalence checker on the large build, M05 by a SymbiYosys miter on the formal build), M28 waived, M37 and M38 not run because their test (unit/irq) fails without them | `make mutants` |
| Clock at the ASAP7 slow corner, per unit of the large build | 480 MHz (2,083 ps) | met with 150 to 167 ps to spare by every unit: eb_capture 155, eb_compare 151, eb_epoch 156, eb_ckpt 162, eb_sbuf 156 (652,953 cells), eb_quota 158, eb_fwd 164, eb_drain 150, eb_io 167, eb_irq 155, eb_ras 157, eb_csr 152 | `make synth-unit UNIT=...` |
| Clock at the ASAP7 slow corner, whole large build | 480 MHz (2,083 ps) | missed by 492 ps: 1,060,860 cells, 155,491 registers | `make synth` |
| Layout at 2,083 ps: no negative slack at WC or BC, no router DRC, every net routed, routed netlist equal to the RTL | every block | met by eb_ras, eb_quota, eb_epoch and eb_csr on an earlier state of their RTL; the other blocks miss it, see Layout | `make pnr-BLOCK` |
| Netlist of the small build in uc1_upset, from unknown register values | passes, every control output known through reset and 16 cycles after it | passes in 18,967 cycles on an earlier state of the RTL, no unknown control output | `make pnr-gates` |

## Known issues

| Item | Reason |
|---|---|
| Whole-block synthesis misses 480 MHz | `make synth` misses by 492 ps (617 ps before this release's retiming). The worst paths end at a main core's W ready and start at the reset synchronizer and at capture's AW FIFO pointer (up to 642 ps late against the 600 ps output delay). Behind them come the firewall registers to the checker capture's region check (289 ps), a core's `retired` count to the epoch unit's registered permission (235 ps) and APB inputs to the register block (222 ps). Two attempts at the W ready path were not taken: comparing the AW with a registered copy of the gather line (478 ps) and accepting a beat only on a hit in that line (473 ps, and uc2_contain then missed pair 1's share). The synthesis report also shows a main core's W ready depending on other pairs' AW inputs, which the port timing rule of the interface specification does not allow; the shared path was not found. |
| Layout not closed | No block passes every layout check on the current RTL, and the small build stops behind its clock tree (see Layout). The rows of the Layout table were measured on earlier states of the RTL. |
| eb_capture's netlist is not proved equal to its RTL | Synthesis gives register bits that no reset sets a constant power-up value, and the equivalence check then finds `cmp_rd_o` different 14 cycles after reset. Whether the output is read in that cycle was not checked. |
| Return of borrowed lines not measured at the top level | reclaim_bound and starve are listed as failing because no run makes an owner starved as the Quota section defines it: the owners wait for lines of full sets while other sets still have free lines. The bound is measured in tb_drain and the quota's part of it is proved, and the planted fault of that property is not shown. |
| A manager that holds every write for longer than PAIR_TIMEOUT fences a pair | In a reclaim_bound variant with the manager holding AW and W ready low, pair 1's writes waited for lines, its compare timed out four times at one count, and the pair was fenced with no fault injected. The interface specification does not say whether a write that waits for a line is a compare stall. |
| Corrected errors can be counted in another record | The checkpoint store reports the corrected words of every pair of one cycle in the record of the reported pair, and the corrected compare FIFO words of a cycle with an uncorrectable word are counted in the pair's mismatch record. |
| Coverage is not in CI | `make coverage` exists and was run only by build filter: the small build's branches are at 89.9% without the unit tests, three large runs (irq_all_pairs, irq_fenced with halt_hold, ras_corrected with target 5) fail in Verilator and pass in the simulator of `make test`, with the cause not found, 37 cover points are not hit (listed with their reasons in `dv/cover/known_unhit.txt`), and its builds took about 15 minutes each on a loaded machine. |
| Drain-turn proof is narrower than the bound | It claims the bound only from the cycle in which no pair holds a deficit above its quantum and line. The drain now clears the deficit of a pair whose turn favour takes, which the proof found missing. The single-drain proof is bounded at 14 cycles. |
| Scattered single-beat stores miss the weight shares (uc2_scatter, design review DR-19) | Each pair is accepted about 0.149 writes per cycle (one request at a time under rule K1 and a three-cycle lookup for every new line), so the shares are a third each against 0.571, 0.286 and 0.143. The test stays listed. |
| Shared atomics hold their line lock until their one-instruction epoch commits | Each shared atomic costs two epoch closes. This is stated in the interface specification. |
| One uncommitted interrupt per pair | A second pending interrupt waits for the commit of the first. Interrupt priority is fixed (the RAS interrupt, then the lowest input). |
| Mutant M28 waived | Proved equivalent on the small build. On the large build the equivalence checker ended undecided at 1,800 s and 2,400 s. M05 is proved only for the formal build. |
| io_device_write_release cannot follow lock contention | The trace-driven cores cannot spin, so a run in which the spinlock is contended ends as inconclusive and fails. None occurred in the listed runs. |
| The interrupt unit test fails (unit/irq) | Since the registered limit (K4) and the restart without restore words (K9) came in, the testbench's own core models fail it. One fault of the models was found and fixed (they took the ended epoch's limit, still shown after the marker, as a new one); seed 1 then ends with a pair never woken from WFI, and seed 2 trips the epoch unit's CountStep assertion. Whether the testbench or the design is at fault is not known. The top-level interrupt runs pass, and mutants M37 and M38 are not run while the test fails. |
| `.ci/run` takes longer than its aim | In a fresh clone with an empty HOME, on 8 cores that other jobs shared, lint, elab and test took about 24 minutes (183 runs: 176 passed, 5 failed as listed and unit/irq failed before it was listed). Mutants (about 2 minutes) and formal (about 15 minutes on the loaded machine) were run apart from it. |
| Input hold delay | Every input path needs about the clock tree's latency of hold delay, because the input minimum delay of 50 ps counts from the ideal edge. eb_ras took 8,431 hold buffers, about a quarter of its synthesized cells. |
