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

## Release

This is not a release, because of the misses below and because some rows of Measured results
were measured on earlier RTL. On the RTL of this repository, `make synth` and then `make pnr`
passed from a clean checkout: every block was laid out with no negative setup or hold slack at
either corner and no router DRC, every routed netlist was proved equal to its RTL, and the small
build's synthesized netlist passed the netlist test. `make regress` was not run on it. The
features of the requirements are all built. The runs of `make test` listed in
`dv/tests/known_failing.txt` (uc2_scatter and release_lookup_rate) fail, and no known failure is
a data corruption or a hang. The misses, each detailed under Known issues, are:

| Target | Best figure | Make target |
|---|---|---|
| Whole large build at 480 MHz with the 150 ps that layout needs, and the large build's spread of tree latencies to spare on paths from inputs | the clock is met with 167 ps to spare, and the worst path from an input to a register (a main core's AW address to the capture unit's take register) has 16.6 ps beyond the 150 ps, against a spread of about 200 ps | `make synth` |
| New-line lookups, all pairs, 1 per cycle | 1,928 of the 1,934 cycles that owe a new line take one with four pairs at the top level (tb_sbuf: 192 in 192 cycles) | `make test` (release_lookup_rate, listed) |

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

The interface specification (`doc/interface.rst`, with the register map in `doc/registers.rst`)
is the reference for everything seen at the ports and registers. The design review, Formal
verification, Coverage and Physical design documents are in `doc/` beside it.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | builds the test programs, then runs unit and top-level tests on fixed seeds |
| `make regress` | further seeds of top-level runs that CI already makes (outside CI) |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make ports` | fails on any path from an input to an output of the large build, and on any output not driven from a register, that the port timing table of the interface specification does not allow |
| `make coverage` | line, branch and cover-point coverage in Verilator over the unit tests and the runs of `dv/cover/top_runs.txt`, per build (`make coverage-models` and `make coverage-runs` split it in two) |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each against its unit's own test |
| `make formal` | SymbiYosys proofs of the five system properties on the formal build |
| `make planted` | the deliberate faults of `formal/planted.tsv`, each of which must fire its property's assertion |
| `make model` | the protocol models of `model/` (outside CI) |
| `make synth` | synthesis of the whole large build at the slow corner |
| `make synth-unit UNIT=eb_sbuf` | synthesis of one unit of the large build at the slow corner |
| `make pnr` | layout of every block, with the report check, the equivalence check of each routed netlist and the netlist test (outside CI) |
| `make pnr-eb_ras` | one block (`small` or a unit name) through layout synthesis, layout, report check and equivalence check |
| `make pnr-synth-small` | the layout synthesis of one block alone |
| `make pnr-check-eb_ras`, `make pnr-equiv-eb_ras` | the report check or the equivalence check of an existing layout |
| `make pnr-gates` | the netlist test of the small build (after `make pnr-synth-small` or `make pnr-small`) |

The commands, options and versions of the simulator, synthesis, equivalence and layout tools are
kept in `tools/`, and `tools/README.rst` lists which tool runs each step.

`.ci/run` installs what the tests need (the RISC-V cross compiler and the device tree compiler
from Debian, the Spike ISA simulator from PyPI's `spike` package) and runs lint, elab, test,
mutants, coverage, formal and ports. Its stages add up to about 19,400 s of CPU, or about 40
minutes of 8 cores with no core idle. On this RTL, `.ci/run` in a fresh clone with an empty HOME
passed every stage in about 62 minutes: `make test` passed 439 runs, and the 2 runs listed as
known failures failed as listed.

The core models are driven by commit logs of test programs (`dv/tests/cases/`) built with
gcc-riscv64-unknown-elf for rv64ima and run on Spike with `--log-commits`. They have a
write-through L1 data cache, take interrupts through a short handler that logs each one to
memory, and present AMOs and LR/SC as AXI5 atomics and exclusive accesses.

## Layout

`make pnr` takes each block through synthesis and the stock OpenROAD-flow-scripts flow on ASAP7
from one configuration (`syn/pnr/config.mk`) and one SDC (`syn/eb.sdc`), at the slow (WC) and
fast (BC) corners. The small build is laid out whole. The large build is laid out unit by unit
at its own parameters: eb_capture, eb_compare, eb_sbuf, eb_quota, eb_fwd, eb_epoch, eb_ckpt,
eb_io, eb_irq, eb_drain, eb_ras and eb_csr. Units with a pair parameter are laid out for pair 0,
and eb_capture for the main core. Floorplan, macro placement, clock tree, repair, port timing,
checks and the layout figures are described in the Physical design document.

Each routed netlist is proved equal to its RTL from reset, and a proof that ends without an
answer fails. The small build is too large for one proof against its RTL. Synthesis keeps its
twelve units and its reset synchronizer as modules, and `make pnr-equiv-small` first proves the
synthesized netlist part by part: the top against the small build's RTL with the units as black
boxes, and each unit's module against the unit's RTL at the parameters of its place. It then
proves the routed netlist, which the layout reads flat, against the whole synthesized netlist.
The pair wiring of eb_pair is laid out only inside the small build.

Besides the flow tools of `tools/`, `make pnr` needs what the netlist test's programs are built
and run with: the RISC-V cross compiler and the device tree compiler (Debian's
gcc-riscv64-unknown-elf and device-tree-compiler) and Spike (PyPI's `spike`), which `.ci/run`
installs. It checks for them and builds the test's programs before the first layout, and stops
there when one is missing. `make pnr-<block>` needs none of them.

## Measured results

Each row gives the make target and the RTL it was measured on. This RTL is that of this
repository. Rows that name an earlier commit were not measured again after the RTL changed. The synthesis script aims at 0.928 of the period, so a unit that meets its clock
shows about 150 ps to spare and that time is kept for the wires of layout (see
`tools/README.rst`).

| Target | Specification | Measured | RTL | Make target |
|---|---|---|---|---|
| Restart after detection | 100 cycles at most | 92 cycles worst over 240 rollbacks in the uc1_upset runs (large seeds 1 to 5, small seed 1) and rollback_many_reads with eight 4-beat fills outstanding (both builds) | this RTL | `make test` |
| Upsets of use case 1 | 200 points on fixed seeds | 240 upsets injected and rolled back, 40 in each uc1_upset run (large seeds 1 to 5, small seed 1), and a run that injects or rolls back fewer than its 40 fails | this RTL | `make test` |
| Faulty bytes at the manager port, use case 1 | none | none, final memory equals Spike's in every uc1_upset run | this RTL | `make test` |
| Use case 2, healthy pair's share per 10,000 cycles | within 5% of its weight share | within about 1% of 0.571, 0.286 and 0.143 in every window, pair 0 fenced with its record (uc2_contain) | b629956 | `make test` |
| Use case 3, device reads and interrupts | each device read once, replays from the log, interrupts at the instruction count of the fault-free run | device reads once each over 12 upsets per run, every interrupt that no rollback overtook taken at its fault-free count and every discarded delivery taken again at the same count, final memory equals Spike's (uc3_replay on large seed 1 and the small build, large seed 2 in `make regress`) | b629956, seed 2 on earlier RTL | `make test`, `make regress` |
| Use case 4, drain port use while committed data waits | 90% of write beats | 99.4%, W beats in 16,388 of 16,484 cycles with committed data waiting, each pair storing 64 KB (uc4_drain) | b629956 | `make test` |
| Use case 5, fatal error to NMI / fault_n | 24 / 48 cycles | 2 / 2 cycles after the report reaches the RAS unit, 3 / 3 after the word leaves the RAM (uc5_escalation on every pair and the small build, tb_ras) | b629956 | `make test` |
| Detection before the first commit | restart without restore, three failed replays, fence at the fourth detection | passes on both builds (first_ckpt_upset, first_chk_write_upset, first_fence, first_fence_replays) | this RTL | `make test` |
| Compare skew | 32 writes | 32 writes of skew and 128 replicated read beats reached on every pair, memory equals Spike's (skew, both builds) | b629956 | `make test` |
| Manager port transactions outstanding | 32 reads and 32 writes at most, PAIR_CREDITS reads per pair | writes reach 32, each pair's reads reach its 8 credits, at most 29 at once with four pairs (mgr_outstanding, both builds), and the memory model fails any run that passes 32 | b629956 | `make test` |
| Write acceptance within a line | 1 beat per cycle | 96 beats with no stall (tb_sbuf), 5,604 stores to the gather line with AW and W together and none waiting (release_store_rate, both builds) | b629956 | `make test` |
| Write acceptance across consecutive lines | 1 beat per cycle, one cycle more at each new line | 32 consecutive lines per pair: 31 stalled cycles for one pair, one at each line after the first, and 128 for four pairs together (tb_sbuf) | b629956 | `make test` |
| New-line lookups, all pairs | 1 per cycle | 192 lookups in 192 cycles with 4 pairs (tb_sbuf), and at the top level 1,928 of the 1,934 cycles that owe a new line take one (release_lookup_rate, listed as failing) | b629956 | `make test` |
| Manager port wait of a pair with committed data | the bound of the interface specification (Manager port) | longest wait 70 cycles under the bound for every pair (tb_drain) | b629956 | `make test` |
| Writes waiting for lines while the manager holds AW and W ready low | no compare timeout, rollback or fence | writes waited up to 16,652 cycles against a PAIR_TIMEOUT of 4,096 with no timeout, and memory equals Spike's (mgr_hold, both builds). A checker that stops presenting still times out 4,096 cycles after its last compare (mgr_hold_timeout, both builds) | b629956 | `make test` |
| Return of borrowed lines | the bound of the interface specification (Quota) | longest starvation 1,020 cycles against a bound of 18,517 (starve), 1,968 against 25,300 (reclaim_bound, seeds 1 and 2, seed 2 in `make regress`) and 97 and 194 cycles with a write response latency of 100, 585 and 480 cycles against bounds of 1,900 and 1,823 (tb_drain seeds 1 and 2) | b629956, seed 2 of reclaim_bound on earlier RTL | `make test`, `make regress` |
| Write beats issued after a firewall change | at most 13 (interface specification, Manager port) | at most 8, with AW or W held by the manager, by allow bit and by domain, and no AR first offered against a firewall older than two cycles (fw_write_held, fw_read_held, fw_domain_change, both builds) | b629956 | `make test` |
| Property assertions in simulation | each fires on its planted fault | 5 of 5 fire (commit gate, single drain, reservation return, drain turn, firewall) | b629956 | `make planted` |
| Further seeds of CI runs | pass | uc1_upset +points=40 +halt_hold on large seeds 1 to 10 and small seeds 1 and 2 (181 rollbacks, worst restart 91 cycles), uc3_replay +points=12 +halt_hold, reclaim_bound (longest starvation 1,965 cycles against a bound of 25,285) and soak on large seed 2, all passed | earlier RTL | `make regress` |
| Formal proofs of the five properties | each proved, bounded proofs state their depth | commit gate (k-induction, depth 4), reservation return (k-induction, depth 8, with a cover run reaching a set-full starvation), drain turn (k-induction, depth 3, the full bound of the Manager port section), firewall (k-induction, depth 2), single drain (bounded, depth 14), all PASS | this RTL | `make formal` |
| Line and branch coverage | 90% of each, per build | large 99.2% lines (2,838 of 2,862), 98.7% branches (1,850 of 1,874), small 97.6% lines (2,789 of 2,857), 91.9% branches (1,714 of 1,866), over 168 runs with the unit tests, all passing. Cover points 126 of 157 (large) and 136 of 155 (small), every point hit by a run of one build or listed in `dv/cover/known_unhit.txt` | this RTL | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 50 rows: 43 killed, 5 proved equivalent (M03, M41 and M51 by the equivalence checker on the large build, M05 and M50 by SymbiYosys miters), M28 and M44 waived | this RTL | `make mutants` |
| Paths from an input to an output in the same cycle, and outputs not driven from a register | only those of the port timing table (interface specification, Port timing) | 16 path groups, all into a main core's W ready from the same core's AW valid, line address bits, user and lock, and the main cores' W ready is the only output not driven from a register (4 groups), none outside the table | this RTL | `make ports` |
| Clock at the ASAP7 slow corner, per unit of the large build | 480 MHz (2,083 ps) with 150 ps for layout | met by every unit, with 150 to 174 ps to spare by the layout estimate (eb_capture 161, eb_sbuf 161, eb_compare 161, eb_epoch 166, eb_irq 153, eb_io 158, eb_ras 163, eb_csr 151, eb_ckpt 152, eb_drain 174, eb_fwd 150, eb_quota 161) | this RTL (each unit run on a commit whose files of that unit are those of this RTL) | `make synth-unit UNIT=...` |
| Clock at the ASAP7 slow corner, whole large build | 480 MHz (2,083 ps) with 150 ps for layout, and the spread of tree latencies spared on paths from inputs | clock met with 167 ps to spare, 672,570 cells; the worst path from an input to a register has 16.6 ps beyond the 150 ps (Known issues) | this RTL | `make synth` |
| Layout at 2,083 ps: no negative slack at WC or BC, no router DRC, every net routed | every block | met by the small build and the twelve units in one run (Physical design, Results); the least setup slack at WC is eb_sbuf's 4.8 ps, then the small build's 5.7 ps | this RTL | `make pnr` |
| Routed netlist equal to the RTL | every block | every unit's routed netlist proved against its RTL; the small build's synthesized netlist proved part by part (15 parts, the store buffer's in 54 s) and its routed netlist proved against the synthesized one in 15 s | this RTL | `make pnr` |
| Netlist of the small build in uc1_upset, from unknown register values | passes, every control output known through reset and 16 cycles after it | passes on the synthesized netlist (343,395 cells), 40 upsets injected and rolled back, worst restart 92 cycles | this RTL | `make pnr` (`make pnr-gates`) |

## Known issues

| Item | Reason |
|---|---|
| Input paths do not spare the tree latency spread | `make synth` meets 480 MHz with 167 ps to spare, but its worst path from an input to a register, from a main core's AW address through the capture unit's head request, the store buffer's held-result match and next port and the I/O unit's atomic readiness to the capture unit's take register, has 16.6 ps beyond the 150 ps for layout, where the spread of about 200 ps between the late and early tree latencies is to be spared. Taking the atomic's line compare off the store buffer's next port would shorten it. Two designs of the registered write port and one of the capture unit's head request were the attempts. |
| A new line costs the first beat one cycle | The first beat of a store to the next line is accepted a cycle after its AW (488 of 496 next-line stores in release_store_rate), so a pair streaming consecutive lines is accepted at 0.909 beats per cycle. A store to a line that no held result serves waits four cycles, so single stores to new lines are accepted at 0.200 per cycle. The interface specification (Acceptance, Store buffer lookup, Performance) states these figures. |
| New-line lookups of four pairs at the top level | release_lookup_rate takes a new line in 1,928 of the 1,934 cycles that owe one away from a commit or a free (0.997) against 1 per cycle, while tb_sbuf measures 192 lookups in 192 cycles. Two designs of the registered lookup select were the attempts, and the test is listed as failing. |
| Scattered single-beat stores miss the weight shares (uc2_scatter, design review DR-19) | On the quarter of the scatter program that `make test` runs, the three healthy pairs drain 0.32 to 0.34 of the bytes each against 0.571, 0.286 and 0.143, because each pair presents one request at a time under rule K1 and a store to a line that no held result serves waits four cycles. The test stays listed. |
| Shared atomics hold their line lock until their one-instruction epoch commits | Each shared atomic costs two epoch closes, as the interface specification states. |
| One uncommitted interrupt per pair | A second pending interrupt waits for the commit of the first. Interrupt priority is fixed (the RAS interrupt, then the lowest input). |
| Mutants M28 and M44 waived | Each changes a reset value that is read only under a qualifier. M28 was proved equivalent on the small build, and on the large build the equivalence checker ended undecided at 1,800 s and 2,400 s. M44 changes the reset value of the store buffer's drain output queue; its miter at the formal build passed the base case and its induction step was undecided after 38 minutes. These are the two that may stay waived. M05 is proved only for the formal build. |
| Other cases found by reading | The manager port's AW ready still acts in its own cycle in the drain. An ERR_INJECT flip taken by a flush written in a discard cycle lands in the discarded line and is never reported, as the interface specification states. The capture unit relies on the core contract for no AW or AR in the cycle of fence_clear and asserts it. A checker that is itself faulty can have a write accepted past its limit while the skew FIFO holds main copies of its epoch; the compare, the count checks or the stall timeout then detect it. The store buffer forms its take a second time for a cycle without a commit or discard, to keep those inputs off the port's next line; assertions tie the two forms together in simulation, and no proof does. eb_capture.sv, eb_epoch.sv, eb_sbuf.sv, eb_compare.sv and eb_io_head.sv hold about 615 to 700 lines of logic each, past the split at about 600. |
| io_device_write_release cannot follow lock contention | The trace-driven cores cannot spin, so a run with a contended spinlock ends as inconclusive and fails. None occurred in the listed runs. |
| A pair disabled longer than PAIR_TIMEOUT can time out | A pair whose PAIR_CTRL.enable is cleared for longer than PAIR_TIMEOUT while its checker has not matched every main-core beat in the skew FIFO takes a compare timeout and a rollback, because a main-core beat that waits for the checker is a stall whatever the main core waits for (interface specification, Checker). A probe run of rules_disable with a hold of 6,000 cycles, with the checker write wait and on the RTL before it, rolled back each held pair once and ended at its image. The specification states no exception for a disabled pair, so no test asserts either outcome. |
| Stall timeout cases found by reading, not simulated | A main core's device read or shared load-reserved that the capture unit holds for a close in front, while the epoch in front of it is still closing, does not count as a wait for the block, so the checker's copy waiting at the compare is a stall. When that commit waits for the manager port (a device write's B response that the order of device writes and stores needs) for longer than PAIR_TIMEOUT, a healthy pair would time out and roll back. A PAIR_TIMEOUT of 0 turns the stall timeout off, which the register map does not state. In rules_early_front with a held device read, the timeout came PAIR_TIMEOUT cycles after the checker's last R beat and not after the checker's AR for that read, which the block took five cycles later. The Checker section does not say whether that AR counts as a compared request. |
| A main core's held write excuses the checker's wait, tested in the unit only | The main core's W beat presented and not taken at its port (a device write or atomic at its limit) excuses a checker write that waits for it, and an accepted AW whose beat the main core has not presented excuses nothing. The capture unit's testbench checks the wait flag of both cores in every cycle, but no top-level run holds a main core's device write at its limit for longer than PAIR_TIMEOUT. |
| A replayed shared load-reserved sets no reservation | A rollback clears the pair's reservation, and a replayed shared load-reserved is answered from the I/O log without setting it again, so the store-conditional after it fails, which the ISA allows as a spurious failure. |
| Thin setup slack at WC in two layouts | eb_sbuf meets setup at WC by 4.8 ps and the small build by 5.7 ps (`make pnr`), both on paths from inputs launched at the virtual clock's late latency. A change to the logic near those inputs, or to the flow, can turn either into a miss, and `make pnr` then fails. |
| Port timing across corners | The SDC's virtual clock has one late and one early latency for both corners, so during repair output setup at WC, output hold at BC, input hold at WC and setup of the W ready path at WC are pessimistic by their difference (91 ps for eb_fwd on earlier RTL, and 201 ps for the small build). The flow sets up no timing mode for each corner. |
