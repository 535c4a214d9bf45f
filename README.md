# Ebony-DCLS

Ebony-DCLS is a rollback safety subsystem for up to four dual-core RV64 lockstep pairs. Every
store of a pair is held in a shared 64 KB epoch store buffer until both cores' write streams and
checkpoints of its epoch have compared equal. A detected upset discards the pair's uncommitted
state and restores its last committed checkpoint to both cores, while the other pairs keep their
bandwidth shares. The block is written in SystemVerilog for ASAP7 at 480 MHz.

```
            core 2p (main)     core 2p+1 (checker)          x NumPairs
               | AXI4 + control    | AXI4 + control
          +----v-----+        +----v-----+
          |eb_capture|        |eb_capture|
          +--+--+--+-+        +----+-----+
    writes   |  |  | copies        |
     +-------+  |  +------->+------v-----+     +-----------+
     |          |           | eb_compare |---->| eb_epoch  |--> limit, halt, restart
     |    reads |           +------------+     +-----+-----+
     |     +----v-----+                              | commit / discard
     |     |  eb_fwd  |<--------------+              |
     |     +----+-----+   overlay     |     +--------v--------+   +----------+
     +----------|-------------------->+---->|     eb_sbuf     |<->| eb_quota |
                |                           | 1,024 x 64 B    |   +----------+
                |  reads   +----------+     +--------+--------+
                +--------->| eb_drain |<-------------+ committed lines
                           +----+-----+
   eb_ckpt (checkpoints)        | AXI4 manager           eb_csr (APB4)
```

## Builds

| Build | Pairs | Store buffer | File list |
|---|---|---|---|
| Large | 4 | 256 sets x 4 ways, 1,024 lines of 64 B | `rtl/eb_large.f` |
| Small | 1 | 64 sets x 4 ways, 256 lines of 64 B | `rtl/eb_small.f` |

Simulation also needs `rtl/eb_macros.f`, the models of the ASAP7 SRAM macros. Synthesis takes
the macros from their Liberty files instead.

## Features that work

- Per-core AXI4 128-bit subordinate with classification by a 16-region table, firewall by
  16-bit domain mask (SLVERR), DECERR outside every region, and burst checks.
- Store buffer of 1,024 lines with byte masks under SECDED, gather registers, coalescing within
  an epoch, same-tag ordering across epochs and pairs, flash commit and discard, the set rule
  that keeps a way for every other active pair, and forwarding of a pair's own open lines and
  every committed line to its reads.
- In-order compare of both cores' write streams with a 32-beat skew FIFO, read replication to
  the checker, CRC-64 checkpoint signatures, marker alignment and a stall timeout.
- Epoch control with closes on budget, refused allocation, watermark and WFI, and the rollback
  sequence: halt, discard, answers to owed requests, parallel restore of both cores from the
  double-buffered checkpoint store, restart, retries and fence.
- Quota with reserved lines, shared pool, borrowing, reclaim and watermarks.
- Drain with DWRR over committed lines, per-pair read credits, firewall before issue and ID
  remap, 32 reads and 32 writes outstanding.
- APB4 registers with lock, counters and ERR_INJECT into the store buffer, the checkpoint store,
  the compare FIFOs or a forced mismatch. The C header is `sw/eb_regs.h`.

The specification is `doc/interface.rst` (with `doc/registers.rst`), and the design review
table is `doc/design_review.rst`.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | builds the test programs, then runs unit and top-level tests on fixed seeds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each against its unit's own test |
| `make model` | the protocol models of `model/` (outside CI) |
| `make synth-unit UNIT=eb_sbuf` | synthesis of one unit of the large build at the slow corner |

`.ci/run` installs what the tests need (the RISC-V cross compiler and the device tree compiler
from Debian, the Spike ISA simulator from PyPI's `spike` package) and runs lint, elab, test and
mutants. The commands of the simulator, synthesis, equivalence and layout tools are kept in
`tools/` (see `tools/README.rst`).

The core models are driven by commit logs of test programs (`dv/tests/cases/`) built with
gcc-riscv64-unknown-elf and run on Spike with `--log-commits`.

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Restart after detection | 100 cycles at most | 91 cycles worst over 213 upsets (uc1_upset with `+halt_hold`, 10 large seeds and 2 small) | `make test` |
| Faulty bytes at the manager port, use case 1 | none | none, final memory equals Spike's | `make test` |
| Drain port use while committed data waits | 90% of cycles | 99.8% (uc4_drain) | `make test` |
| Healthy pair's share per 10,000 cycles | within 5% of its weight share | missed: 0.458 / 0.361 / 0.181 against 0.571 / 0.286 / 0.143 (uc2_contain) | `make test` |
| Write acceptance within a line | 1 beat per cycle | 96 beats behind a beat of the same line with no stall (tb_sbuf) | `make test` |
| New-line lookups, all pairs | 1 per cycle | 192 lookups in 192 cycles with 4 pairs (tb_sbuf) | `make test` |
| Mutants killed | every one, at most two waived | 24 of 30 killed, 6 survivors listed in `dv/mutants/known_survivors.txt` | `make mutants` |
| Clock at the ASAP7 slow corner, per unit, by the synthesis estimate | 480 MHz (2,083 ps) | met by eb_sbuf (492,681 cells, 8 ps to spare), eb_compare (3 ps), eb_epoch (0 ps), eb_ckpt (27 ps), eb_quota (6 ps), eb_fwd (19 ps), eb_drain (17 ps), eb_csr (12 ps); missed by eb_capture by 5 ps | `make synth-unit UNIT=...` |

## Known issues

| Item | Reason |
|---|---|
| eb_io, eb_irq and eb_ras are not built | Device accesses and atomics wait forever (their request is never accepted), no interrupt is delivered, `nmi_o` stays low and `fault_n` high, the RAS register window answers PSLVERR, and error events are not recorded. |
| Use case 2 shares missed (uc2_contain) | A pair's new line waits for the 4-stage lookup, so a streaming pair stores about 0.3 beats per cycle and no healthy pair stays backlogged. The lookup must be started ahead of the current line's beats. |
| skew reaches 69 of 128 replicated beats | The test's loads take about 20 cycles each, so 1,500 cycles of checker stall hold about 70 beats. The read-record FIFO holds 128 reads. |
| first_cycle (large) fails | The test presents pair 0's first load before it configures the firewall, and the load is answered DECERR as the specification requires. |
| uc1_upset without `+halt_hold` fails on some seeds | In that mode the core model withdraws a presented request at halt, which rule K6 of the core port forbids. |
| Set rule limits scattered stores (design review DR-19) | With four active pairs an epoch of single-beat stores to random lines closes after about 20 lines. No change in this release. |
| Core models have no L1 data cache | Rule K7 (L1 invalidation before restart) and multi-beat fills are not exercised. |
| Use cases 3 and 5 not run | They need eb_io and eb_ras. |
| eb_capture misses 480 MHz by 5 ps in unit synthesis | The path from the AW input through classification to the eb_io request, which a write beat now uses in the cycle its AW is accepted. |
| Mutant survivors | Six one-line faults survive their unit's own test (`dv/mutants/known_survivors.txt`); four are likely equivalent but not proved. |
| `.ci/run` takes about 16 minutes on 8 cores | Above the 10-minute aim. The large-build top-level tests and the store buffer mutants are the longest runs. |
| No coverage, formal proofs, synthesis of the whole block, layout or equivalence run | Not run in this release. |
| New-line lookups in the small build | One pair presents one beat at a time (rule K1), so it gets a new line about every 4 cycles. The figure of 1 per cycle is met across the four pairs of the large build. |
| Synthesis lint warns of reads past the end of 1-entry and 3-entry arrays (SV-276) | In eb_capture and eb_csr; simulation gives x there and the netlist any value. |
