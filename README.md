# Ebony-DCLS

Ebony-DCLS is a rollback safety subsystem for up to four dual-core RV64 lockstep pairs. Every
store of a pair is held in a shared 64 KB epoch store buffer until both cores' write streams and
checkpoints of its epoch have compared equal. A detected upset discards the pair's uncommitted
state and restores its last committed checkpoint to both cores, while the other pairs keep their
bandwidth shares.

```
            core 0 (main)   core 1 (checker)        x NumPairs
               |  AXI4 + control |
          +----v-----+     +-----v----+
          |eb_capture|     |eb_capture|
          +----+-----+     +-----+----+
      writes   |  copies   +-----v------+     +-----------+
     +---------+---------->| eb_compare |---->| eb_epoch  |--- limits, halt, restore
     |         |  reads    +------------+     +-----+-----+
     |    +----v-----+                              | commit / discard
     |    |  eb_fwd  |<----------------+            |
     |    +----+-----+                 |   +--------v--------+   +---------+
     +-------->|---------------------->+-->|     eb_sbuf     |<->| eb_quota|
               |                           | 1,024 x 64 B    |   +---------+
               |                           +--------+--------+
               |           +---------+              | committed lines
               +---------->|eb_drain |<-------------+
                           +----+----+
       eb_ckpt (checkpoints)    | AXI4 manager        eb_csr (APB4)
```

## Builds

| Build | Pairs | Store buffer | File list |
|---|---|---|---|
| Large | 4 | 256 sets x 4 ways, 1,024 lines | `rtl/eb_large.f` |
| Small | 1 | 64 sets x 4 ways, 256 lines | `rtl/eb_small.f` |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests on fixed seeds |
| `make elab` | synthesis reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line RTL faults of the units whose own tests pass, each run against that test |
| `make model` | protocol models (outside CI) |
| `make synth` | full-size synthesis at the slow corner |

`.ci/run` installs what the tests need and runs lint, elab, test and mutants. The commands of
the simulator, synthesis, equivalence and layout tools are kept in `tools/` (see
`tools/README.rst`).
