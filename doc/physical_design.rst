===============
Physical design
===============

Each block is taken from its layout netlist to a routed design by the stock
OpenROAD-flow-scripts flow on ASAP7, at the slow (WC) and the fast (BC)
corner. The small build is laid out whole. The large build is laid out unit by
unit at its own parameters: eb_capture, eb_compare, eb_sbuf, eb_quota, eb_fwd,
eb_epoch, eb_ckpt, eb_io, eb_irq, eb_drain, eb_ras and eb_csr. Units with a
pair parameter are laid out for pair 0, and eb_capture for the main core. All
blocks share one configuration (``syn/pnr/config.mk``) and one SDC
(``syn/eb.sdc``). The tool that runs each step and its own settings are listed
in ``tools/README.rst``.

``make pnr-BLOCK`` runs one block (``small`` or a unit name) through
synthesis, layout, the report check and the equivalence check.
``make pnr-synth-BLOCK`` runs the synthesis alone, ``make pnr-check-BLOCK``
and ``make pnr-equiv-BLOCK`` repeat the checks on an existing layout, and
``make pnr`` runs every block and the netlist test. The flow writes to
``build/pnr/BLOCK``.

Floorplan
=========

======================  ===============================  =====================
Setting                 Value                            Variable
======================  ===============================  =====================
Core utilization        45 %                             ``CORE_UTILIZATION``
Placement density       0.60                             ``PLACE_DENSITY``
Core aspect ratio       1                                ``CORE_ASPECT_RATIO``
Pin spacing             one track                        ``PLACE_PINS_ARGS``
Macro halo              4 um at the sides, 2 um above    ``MACRO_PLACE_HALO``
                        and below
======================  ===============================  =====================

Pins are placed on every track because the units have up to about 3,000 port
bits. The store buffer has the same settings as the other units.

Macro placement
===============

The SRAM macros have their pins on M4 along one edge. The macro placer keeps
the halo on every side of a macro, and ``syn/pnr/macro_snap.tcl`` then turns
each macro to R0 with its origin on the common grid of the M3, M4 and M5
tracks, so that the pins sit on the tracks above and below them. Turning a
macro can bring its pin edge next to a neighbour, which is why the halo is
kept on all sides. The macros are joined to the M5 straps of the power grid
through their M4 pins.

The platform's register file views leave M4 open in a 0.1 um strip along the
pin edge, where the router placed wires against the power pins. The flow
therefore reads copies of these views, made in the block's build folder, in
which M4 is blocked over the whole macro as in the RAM views.

The store buffer's 36 macros are placed by ``syn/pnr/sbuf_macros.tcl``. The
five macros of each bank stand side by side with 12 um between them for the
wires to their west pins, banks 0 and 1 along the bottom edge and banks 2 and
3 along the top. The 16 tag register files stand in two columns of eight at
the east edge, those of the lookup RAM 12 um west of those of the forward RAM,
4 um apart from each other.

Clock tree
==========

The tree is built with sink clustering, repair of the clock nets and a skew
limit of 30 ps, where the tree's own limit is a tenth of the period (208 ps).
The flow marks the clocks propagated after the tree, and every later step
times them so.

Repair
======

Setup and hold are repaired with margins, and hold repair may add buffers up to
half the cell count. The hold buffers HB1xp67 to HB4xp67 stay usable, unlike
the platform's other xp cells, because most short paths between registers need
padding once the hold check carries the clock uncertainty and the margin.

=======================  ======================================  ==============
Step                     Repair                                  Margins (ps)
=======================  ======================================  ==============
After the clock tree     latency update, then the flow's setup   setup 10,
(``cts_hold.tcl``)       and hold repair, then hold again with   hold 35
                         the 50 % buffer cap
After global routing     the flow's repair, then slew and load   slew and load
(``grt_repair.tcl``)     again, then hold again                  20 %, hold 35
After detailed routing   setup and hold on extracted wires       hold 5
=======================  ======================================  ==============

Hold at the fast corner still moves after the last repair on global routes,
so it is repaired again on the extracted wires. The small build has further
setup repair settings, which ``tools/README.rst`` describes.

Port timing
===========

The ports are timed against a virtual clock (``clk_io``) that arrives as late
as the block's own tree, because the registers beyond each port sit behind a
tree of about the same latency in the SoC. Inputs and outputs have 600 ps of
maximum and 50 ps of minimum delay from that clock, and both clocks carry
50 ps of uncertainty. The reset is a false path, since it is synchronized
inside and is not buffered before placement.

Synthesis sees no latency and counts the port delays from the registers'
clock edge. Before the tree, the virtual clock carries the latencies stated
for the block in ``CLOCK_LATENCY_<block>`` (WC as the late value, BC as the
early one), and the real clock carries the late value as ideal latency. These
values only steer placement and the repairs before the tree.

Latency update
--------------

After the clock tree, ``syn/pnr/latency.tcl`` takes the median rise arrival
of the clock at every register clock pin. The latest arrival over both corners
is that of WC and the earliest is that of BC, because every cell of the tree
is slower at WC. The two medians, rounded to 0.01 ps, become the virtual
clock's late and early source latency. They are set as source latency because
a virtual clock loses its network latency once the clocks are propagated. The
flow's own repair after the tree is moved behind the update
(``SKIP_CTS_REPAIR_TIMING``), so every repair after the tree times the ports
against the measured values.

Every step writes its constraints for the next one, so the values set after
the tree are read by global routing, detailed routing, filling and the final
report. To show that they arrived, the hooks after the tree, global routing,
detailed routing and the final report each write the constraints that their
step loaded and record the latencies found there. During repair a port check
takes the late value where the virtual clock launches and the early value
where it captures (the reverse for hold), so output setup at WC, output hold
at BC, input hold at WC and setup of the W ready path at WC are pessimistic by
the difference of the two values. The final report times each corner with its
own value.

The lines are written to ``reports/asap7/BLOCK/base/latency.rpt``:

=======================================  ======================================
Line                                     Meaning
=======================================  ======================================
``measured WC PS sinks PINS``            median at WC after the tree, and the
                                         number of register clock pins
``measured BC PS sinks PINS``            median at BC after the tree
``used STEP late PS early PS``           latencies that ``STEP`` loaded
                                         (``cts``, ``grt``, ``route``,
                                         ``final``)
``used STEP none``                       the virtual clock had no source latency
=======================================  ======================================

Checks
======

Report check
------------

After routing, ``syn/pnr/final_checks.tcl`` reports the worst setup and hold
path of each corner, the latency used for each corner beside the median of the
routed tree, the routed signal nets and the connection of both supply nets.
``syn/pnr/check_reports.py`` prints these figures and fails on any of the
following:

* negative setup or hold slack at either corner, or a slew, capacitance,
  fanout, setup or hold violation in the flow's own count;
* a router DRC or antenna violation, or a DRC count that disagrees with the
  router's report;
* a signal net without wires, or a fault of either supply net;
* no median measured after the tree at either corner, or no register clock
  pin;
* a step after the tree (``cts``, ``grt``, ``route``, ``final``) that recorded
  no latency, or whose latencies differ from the measured medians by more
  than 0.005 ps;
* a corner of the final report timed with a latency other than its measured
  median;
* a missing report, a missing line or a line it cannot read.

The stated latencies are printed for reference and are not checked.

Equivalence
-----------

The routed netlist of each unit is proved equal to the unit's RTL from reset,
with reset held for four cycles, registers free and the synthesis stages as
hints. The proof must end within ``PNR_EQ_BUDGET`` seconds (1,800 by default),
and a run that ends without an answer fails. Synthesis for layout assumes no
power-up value for a register without reset (``PNR_SYNTH_ARGS``, see
``tools/README.rst``), so the netlist behaves as silicon that starts unknown.

The small build is too large for one proof against its RTL, so its routed
netlist is proved in two steps, and ``make pnr-equiv-small`` runs both:

1. The synthesized netlist is proved part by part against the RTL. Synthesis
   keeps the twelve units and the reset synchronizer as modules. Each is built
   in place with the timing of the whole design, but no logic or constant
   crosses its ports, so each module stands for its unit's RTL alone. The two
   places of eb_capture have other parameters and become two modules. The
   reset synchronizer is kept because the equivalence checker finds no
   partner for a register that clears other registers of the same part (the
   control port's input registers lie in the top). Each part is a proof of its
   own within the budget:

   ===============  ==========================  ==============================
   Part             Golden                      Netlist
   ===============  ==========================  ==============================
   top              small build RTL with the    the top module, with the
                    units as black boxes        units' modules as the same
                                                black boxes
   each unit place  unit RTL at the parameters  the unit's module
                    of its place
   ===============  ==========================  ==============================

   The parts are paired by instance name, and the check fails when a unit is
   not a module of the netlist.

2. The routed netlist is proved against the whole synthesized netlist, from
   reset with reset held for four cycles and registers free. The layout reads
   the synthesized netlist flat, so its repairs may buffer across unit ports,
   and the floorplan and the repairs remove logic on which no output of the
   block depends, such as a unit output that the top leaves unread. Neither
   changes what the block's outputs do, which is what this step proves.

The check passes only when every part and the second step are proved.
``PNR_EQ_NETLIST=synth`` runs the first step alone, which shows whether
synthesis kept the hierarchy before any layout is run.

Netlist test
------------

``make pnr-gates`` runs uc1_upset on the small build's synthesized netlist
with the platform's cell models, no timing and every register starting
unknown. ``+known_after_reset`` checks that every control output is known
through reset and the 16 cycles after it. It needs the netlist of
``make pnr-synth-small`` or ``make pnr-small``.

Results
=======

The rows come from one run of ``make synth`` and then ``make pnr`` from a
clean checkout of this repository, on the RTL of commit e42173d (a second
such run, with the netlist test's programs built first, gave the same cells
and slacks), on 8 cores
with the layout on four of them. Tree latency is the median clock arrival at
the register clock pins of the routed design, and the measured latency is
that of the update after the tree. Cells count every placed cell but fillers.
The small build's equivalence column gives the proof of its routed netlist
against its synthesized netlist.

==========  =======================  =======  ==================  =================  ===  =============================  =========================  =============
Block       Target                   Cells    Setup WC / BC (ps)  Hold WC / BC (ps)  DRC  Measured latency WC / BC (ps)  Tree latency WC / BC (ps)  Equivalence
==========  =======================  =======  ==================  =================  ===  =============================  =========================  =============
small       ``make pnr-small``       475,689  5.7 / 526.2         100.8 / 25.1       0    474.93 / 273.83                438.8 / 249.2              proved, 15 s
eb_capture  ``make pnr-eb_capture``  17,439   94.2 / 487.7        106.8 / 34.4       0    129.00 / 67.21                 122.3 / 63.6               proved, 4 s
eb_compare  ``make pnr-eb_compare``  32,837   223.9 / 551.9       125.7 / 30.0       0    166.81 / 91.07                 151.9 / 82.5               proved, 6 s
eb_sbuf     ``make pnr-eb_sbuf``     416,111  4.8 / 520.8         101.7 / 26.2       0    476.82 / 270.55                468.5 / 261.0              proved, 241 s
eb_quota    ``make pnr-eb_quota``    4,589    259.7 / 864.6       85.2 / 32.9        0    92.23 / 47.15                  88.0 / 45.0                proved, 4 s
eb_fwd      ``make pnr-eb_fwd``      51,842   299.6 / 621.5       117.6 / 25.7       0    209.34 / 115.55                196.6 / 107.3              proved, 18 s
eb_epoch    ``make pnr-eb_epoch``    8,380    119.0 / 500.7       112.0 / 32.8       0    125.79 / 62.79                 120.1 / 59.8               proved, 3 s
eb_ckpt     ``make pnr-eb_ckpt``     21,884   524.3 / 984.0       121.3 / 26.6       0    200.46 / 106.19                186.1 / 97.5               proved, 3 s
eb_io       ``make pnr-eb_io``       42,821   179.0 / 532.5       113.4 / 30.5       0    213.41 / 109.90                200.2 / 102.6              proved, 10 s
eb_irq      ``make pnr-eb_irq``      22,255   93.5 / 513.0        119.8 / 31.5       0    154.25 / 83.89                 144.6 / 78.1               proved, 8 s
eb_drain    ``make pnr-eb_drain``    70,351   90.6 / 505.8        115.3 / 30.7       0    236.92 / 122.47                216.5 / 111.1              proved, 14 s
eb_ras      ``make pnr-eb_ras``      56,941   352.7 / 920.6       118.1 / 31.4       0    218.76 / 117.26                210.7 / 111.7              proved, 12 s
eb_csr      ``make pnr-eb_csr``      17,347   602.7 / 1,073.0     113.2 / 32.3       0    142.09 / 75.56                 136.3 / 72.2               proved, 6 s
==========  =======================  =======  ==================  =================  ===  =============================  =========================  =============

The setup slack at WC of the small build and of eb_sbuf is thin, and both
worst paths start at an input, launched at the virtual clock's late latency
with the 600 ps input delay. The small build's runs from a main core's request
(``core_req_i[236]``) to the head register of the capture unit's AW queue.
eb_sbuf's runs from ``may_alloc_i[7]`` to the output ``wr_epoch_next_o[11]``,
and the next from ``lock_line_i[106]`` to a register of the atomic watch.

Synthesis for the small build's layout (``make pnr-synth-small``) gave
343,395 cells, 72,833 of them registers, and kept every unit and the reset
synchronizer as a module. ``make pnr-equiv-small`` proved its parts one after
another:

==================================  ===========================  ========
Part                                Parameters                   Proof
==================================  ===========================  ========
top                                                              3 s
eb_capture (main core)              Checker 0, Pair 0            6 s
eb_capture (checker)                Checker 1, Pair 0            6 s
eb_ckpt                                                          3 s
eb_compare                          Pair 0                       8 s
eb_csr                                                           7 s
eb_drain                                                         16 s
eb_epoch                            Pair 0                       5 s
eb_fwd                                                           10 s
eb_io                               Pair 0                       12 s
eb_irq                                                           4 s
eb_quota                                                         1 s
eb_ras                                                           6 s
eb_rst_sync (reset synchronizer)                                 2 s
eb_sbuf                                                          54 s
routed against synthesized                                       15 s
==================================  ===========================  ========

``make pnr-gates`` passed on the same netlist, with 40 upsets injected and
rolled back and a worst restart of 92 cycles.
