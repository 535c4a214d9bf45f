========
Coverage
========

Code coverage of the RTL is measured in Verilator, because the simulator of
``make test`` counts no line or branch coverage. ``make coverage`` builds every
unit testbench of ``dv/unit`` and the top-level testbench ``tb_top`` of both
builds with line and user coverage, runs every unit test on its seeds and a
chosen set of top-level runs, merges the results of each build and fails when
either figure of either build is below 90%. The top-level models also carry
the cover points listed below, which are bound into the RTL modules from
``dv/cover`` and are never part of the design or of ``make test``.

The command is ``make coverage`` (``COVER_JOBS`` sets the number of runs at
once, 3 by default). It needs the test programs of ``make cases``, which the
target builds first. Everything it writes is placed in ``build/cover``.

Measurement
===========

Builds and runs
---------------

Every model is verilated with ``--cc --exe --main --timing --assert
--coverage-line --coverage-user`` and compiled at ``-O1``. All models are
built under one make with one job for each core (``--build-jobs``). A unit
model compiles in one job of its own, and the two top-level models share the
jobs that the units leave. Verilator joins the generated files of a model into
three groups for each job, so the last groups of one top-level model compile
beside the groups of the other. The compiler is called
through ccache when ccache is installed. Verilator inlines every task into
the process that calls it, so ``tb_top`` starts each test in an initial
process of its own, which waits for the test name and runs only when the name
is its own. The unit tests and the top-level runs then run ``COVER_JOBS`` at a
time, the large top-level runs first.

Each run must exit with status 0 and print the pass line of its testbench. A
run that fails, a model that does not build, a missing coverage file or a
merge that fails makes the target fail.

=======  ===============================================  ===================================
Figure   Runs merged                                      Source of the runs
=======  ===============================================  ===================================
large    every unit test except ``csr_small`` and         ``dv/unit/*/files.f`` with their
         ``ras_small``, and the large top-level runs      seeds, ``dv/cover/top_runs.txt``
small    ``csr_small``, ``ras_small`` and the small       ``dv/unit/*/files.f`` with their
         top-level runs                                   seeds, ``dv/cover/top_runs.txt``
=======  ===============================================  ===================================

A unit test belongs to the build whose parameters it is compiled with, so the
small figure takes only the two unit tests that define ``EB_SMALL``. The
top-level runs are those of the test list that start from reset, with one
seed for each test, build and set of plusargs, less the runs that add nothing
to the others. The runs that start from a random state, the further seeds of
``uc1_upset`` and the known failure ``uc2_scatter`` are left out. Of the 108
runs of the list, 98 are kept (65 large and 33 small).

A run adds nothing when every line point, branch point and cover point that it
hits is also hit by a kept run, lines and branches counted within its build
and cover points over both builds. ``python3 dv/run_coverage.py --redundant``
lists such runs, longest first, after the figures. Every run that a table of
cover points below names is kept. The ten small runs below were left out on
the measurement of the small build:

* ``io_lrsc``, ``io_private_amo_order``, ``io_shared_atomic_race``
* ``model_fwd_flush``, ``model_marker_alloc``, ``model_read_after_store``
* ``rollback_many_reads``, ``sameline``, ``smoke``, ``watermark``

A run that fails in ``make test`` as well is listed in
``dv/tests/known_failing.txt``, and a run that fails only in Verilator in
``dv/cover/known_failing.txt``, each with its reason. Such a run is reported
as a known issue and does not fail the target, but it gives no coverage data,
because Verilator writes the coverage file only when the run finishes.

Line and branch figures
-----------------------

Verilator has no option for branch coverage. Its line coverage writes two
kinds of points, and both figures are taken from them over the files of
``rtl/`` (the SRAM models of ``rtl/macros`` excluded):

* A line point is placed on every block of statements (a process body, an arm
  of an ``if`` or a ``case`` item) and names the source lines that the block
  spans. The line figure counts source lines. A line is hit when every line
  point that spans it was executed at least once, summed over all instances of
  its module and all runs of the build.
* A branch point is placed on each of the two arms of every ``if`` (the arm
  that skips the body included when the source has no ``else``) and of every
  conditional operator. The branch figure counts these points together with
  the line points of ``case`` items, each taken as one branch of its
  ``case``. A branch is hit when it was taken at least once in any instance.

A figure counts the points of every model merged into it. Code that a
parameter of the build leaves out of the elaboration has no points in that
build, and only the top-level model holds every file of ``rtl/``. The
annotated sources of each build are written to ``build/cover/annotate_large``
and ``annotate_small``, and ``build/cover/large_files.txt`` and
``small_files.txt`` give the figures per file.

Exclusions
----------

``dv/cover/exclusions.txt`` lists every excluded line with its reason, one
row per line. A point that starts on a listed line leaves both figures, and
so does every listed line that a line point spans. No module or file is
excluded as a whole, and a row that matches no point of either build fails
the target, so the list follows the RTL.

=========================  =================================================================
Excluded                   Reason
=========================  =================================================================
``data_columns()`` of      a constant function that only sets a localparam at elaboration
``eb_secded_enc`` and
``eb_secded_dec``
default arms in            the enum or the branch above leaves no value for them
``eb_io_head`` (two),
``eb_io_alu``,
``eb_ras_rec`` and
``eb_csr``
=========================  =================================================================

Results
-------

Both figures come from the coverage stage of ``.ci/run`` on the RTL of commit
3dc4e40 (168 runs: 107 for the large build with its unit tests, 61 for the
small build with ``csr_small`` and ``ras_small``), with the exclusions of the
list above. Every run passed. The large build hits two branches fewer than
on the RTL of commit 0993021. The missed branches include the hold arm of
eb_io's error register, taken only when a log error and a manager error come
in one cycle. The two runs were not compared branch by branch.

=====  ==================================  ===============  ===============  ============
Build  Runs merged                         Lines            Branches         Cover points
=====  ==================================  ===============  ===============  ============
small  top-level runs, ``csr_small`` and   2,789 of 2,857   1,714 of 1,866   136 of 155
       ``ras_small``                       (97.6%)          (91.9%)
large  top-level runs and the other unit   2,838 of 2,862   1,850 of 1,874   126 of 157
       tests                               (99.2%)          (98.7%)
=====  ==================================  ===============  ===============  ============

The large ``skew`` run, which had failed its own check in Verilator, passes in
both simulators. It had also failed in the simulator of ``make test`` on seed
4. Two testbench faults caused it: the run's epochs were long enough for the
set rule to refuse a store of the main core while its checker was held back,
so the replication FIFO never filled, and the core models took the lowest free
read ID, which depends on response timing and broke K1. ``HeldTakenTogether``
is hit by the store buffer unit test, and ``CloseMarginReclaim_C`` by the
large build's ``cover_reclaim_close``. Three points stay unhit, each listed in
``dv/cover/known_unhit.txt`` with its reason.

The ``io`` unit test, built with the collector ``eb_cover_io``, passes in
Verilator on seeds 1 to 8 (``python3 dv/run_coverage.py --filter unit/io/``).
Alone it covers 263 of 279 lines (94.3%) and 296 of 312 branches (94.9%) of
the I/O path, and hits 13 of the 14 points of ``eb_cover_io``.

Build time
----------

The machine was never idle while these times were taken. Its load was 20 to
110 on 8 cores, so the times are far above those of an idle machine, and the
CPU times are the better guide.

====================================================  ===============  ==============
Step                                                  Wall             CPU
====================================================  ===============  ==============
both top-level models, four groups each, two jobs     1,639 s          34 min with
each (load 30 to 50)                                                   four runs
small top-level model with ``csr_small`` and          1,260 s          not taken
``ras_small``, 18 groups, six jobs in all (load 50
to 110)
47 small runs and unit tests, three at once, merge    504 s            not taken
both top-level models, six groups each, two jobs      2,527 s          49 min
(load 20 to 44)
====================================================  ===============  ==============

One generated source file of 1.3 MB compiled in 11 s of CPU at ``-O0`` and in
31 s at ``-O1``. The run time of a model built at ``-O0`` was not measured.

Faults found in Verilator
-------------------------

Three faults stopped the Verilator builds and were fixed in the testbench:

* A comment in ``eb_apb_driver`` began with the word Verilator, which
  Verilator reads as a pragma, so no top-level model was built.
* The collector ``eb_cover_pair`` read the head state of the I/O path from
  ``eb_io``, where it now lives in ``eb_io_head``.
* The ``io`` unit testbench called its task ``fail`` from a function and
  filled an enum field with a plain zero. ``fail`` is now a function and the
  field is set to its no-op value.

Every small run passes in Verilator. Twelve of them first stopped with an APB
access of ``eb_apb_driver`` that saw no PREADY for 64 cycles. The driver now
drives a setup that follows a finished transfer in the same time step at the
falling edge, which keeps the cycle timing of every transfer.
The large unit tests that were built earlier (``ckpt``, ``compare``, ``csr``,
``drain``, ``epoch`` and ``fwd``) pass in Verilator on seeds 1 and 2.

Verilator and the simulator of ``make test`` draw different random numbers from
the same seed, so a run of one seed takes other latencies and upsets in each.
Three large runs failed only in Verilator:

* ``irq_all_pairs`` and ``irq_fenced`` (``+halt_hold``) raised one input for
  every pair in a loop of non-blocking writes to bits of ``irq``. Verilator
  kept only the last write, so only pair 3 saw an edge (``irq_i`` was
  ``0x8`` at the block). The tests now set the edges in a local vector and
  write ``irq`` once, and ``irq_reset_pending`` does the same. The three tests
  pass in the simulator of ``make test`` with the change.
* ``ras_corrected`` (``+target=5 +pair=1``, seed 5) shows a design fault. Pair
  1 stands at count 778 with a device read of the main core held, and the
  block closes the epoch in front of it. The checker's device read was
  accepted, and the checker presents reads up to count 781 behind it (K1).
  The block then delivers RAS interrupt 63 for count 779 (Q2), which the
  checker cannot take before the instruction at 779 (K10). The fault is fixed
  (design review DR-46), and the run passes.

Points known to be unhit
------------------------

The directed runs ``cover_*`` of ``dv/tb/tests_cover.svh``,
``first_ckpt_upset`` and ``io_mgr_err_fwd`` in ``dv/cover/top_runs.txt``
reach the points that the other runs miss, and ``dv/cover/known_unhit.txt``
lists none. A discard and an allocation of one pair in one cycle cannot occur,
because a halted pair offers no write and halt rises with the discard. The
Atomics section of the interface specification gives this order for the
shared atomic's first write as well, so the case is checked as the assertion
``NoAllocAtOwnDiscard_A`` of ``eb_top`` in every top-level run instead of as a
cover point.

Directed runs
-------------

The small rows that the directed runs add to ``dv/cover/top_runs.txt`` were
run in the small top-level model (``python3 dv/run_coverage.py --no-build
--filter top/small`` with those rows). The model was compiled at ``-O0`` file
by file, because its grouped ``-O1`` build had not finished after 40 minutes
at a machine load of about 70. Every run passed except ``cover_irq_halt`` in
its earlier form, and each point that the tables below name for a small run
was hit, except ``K7RestartIrqDropped_C``.

The rows of ``cover_irq_halt``, ``irq_close_front_ahead`` and
``cover_sbuf_double`` were later measured in both top-level models, built at
``-O1`` (``python3 dv/run_coverage.py --filter
cover_irq_halt,irq_close_front_ahead,cover_sbuf_double``). All six runs
passed. ``cover_irq_halt`` hit ``K7RestartIrqDropped_C`` on both builds, in
its fourth trial on the large build and its twelfth on the small one, and
``irq_close_front_ahead`` hit ``FrontReadWithheld_C`` on both builds.

The runs of ``dv/tb/tests_cover.svh`` each reach a case that the other tests
leave out and check its outcome against the specification. Runs that need a
program shape no test program has build it from the loaded trace, as a list
of records the core models execute like any other trace.

===============================  ========================================================================
Run                              Case and check
===============================  ========================================================================
``cover_line_mgr_err``           SLVERR on one committed line write: ErrMgrResp record with the line,
                                 no rollback, memory image as the ISA simulator left it
``cover_drain_firewall``         the allow bit of a pair's region is cleared while its last epoch is
                                 open (cores in WFI): no beat of it reaches the manager port, ErrFirewall
                                 record in the pair's window
``cover_drain_firewall_held``    as above with committed lines held behind the manager port: the lines
                                 that the drain holds are refused, ErrFirewall record
``cover_read_issue_firewall``    three fwd reads wait for the pair's only read credit while the allow
                                 bit is cleared: SLVERR to both cores, ErrFirewall record of the first
``cover_irq_log_fatal``          two flipped bits in an interrupt log entry: fatal ErrIoLogEcc record with
                                 address bit 39, pair fenced, NMI and fault_n
``cover_wfi_close``              an interrupt while both cores wait in WFI: markers at the WFI count,
                                 delivery at that count
``cover_fence_clear``            a pair fenced with an interrupt logged, its cores reset, then
                                 fence_clear: status enabled only, no restore word, limit 0
``cover_reset_lock``             reset while a shared atomic holds its line lock, then the whole run again
``cover_w4``                     device writes ahead of shared atomics with B held (W4)
``cover_hold_full``              device writes only, one record in four (``+every=N``), with the manager
                                 port held until the hold queue fills
``cover_amo_forms``              AtomicLoad sent as AtomicStore and AtomicSwap as AtomicCompare, private
                                 and with ``+shared``: memory and shared words as the ISA simulator left
                                 them
``cover_fault_kind``             one checker upset of an attribute (``+bit=7`` size, ``+bit=1`` prot),
                                 of a read address, or a refused burst of a main-core store: the
                                 record kind and one rollback
``cover_irq_halt``               a forced mismatch timed so that a delivery comes in the first halt
                                 cycle: the cores drop it and the restart brings it again
``cover_sbuf_double``            two flipped bits in a store buffer word, read at drain (fatal, fence)
                                 or read back while open with ``+prog=sameline`` (rollback)
``cover_discard_alloc``          forced mismatches while every pair stores to scattered lines
``cover_discard_atomic``         forced mismatches swept over the allocations of shared atomics: every
                                 atomic executes once and the shared words end as the ISA simulator
                                 left them
``cover_reclaim_close``          a starved owner makes a borrower close with the margin (large build)
``cover_ckpt_wait``              epochs of 24 instructions with every checker marker 48 cycles late: the
                                 main core's stream waits on ``ckpt_ready``, every marker follows whole
                                 streams of 80 words (K5), no rollback, memory as the ISA simulator left it
===============================  ========================================================================

Cover points
============

The cover points are ``cover property`` statements (named ``..._C``) in
collector modules, one per RTL module they watch, bound with ``bind`` so that
the RTL is unchanged:

==================  ===============  ==================================================
Collector           Bound into       Points
==================  ===============  ==================================================
``eb_cover_pair``   ``eb_pair``      closes, rollback and fence, core contract, I/O
                                     rules and atomic operations
``eb_cover_irq``    ``eb_irq_pair``  interrupt rules
``eb_cover_ras``    ``eb_ras``       error sources and kinds
``eb_cover_drain``  ``eb_drain``     manager errors and the firewall at drain
``eb_cover_sbuf``   ``eb_sbuf``      requests that meet inside the store buffer
``eb_cover_top``    ``eb_top``       block reset under traffic, requests that meet
                                     between pairs
``eb_cover_io``     ``eb_io``        atomic operations of the I/O head
==================  ===============  ==================================================

A point of a module that has several instances (a pair, a generate loop) is
hit when any instance hits it. ``build/cover/points.txt`` lists every point,
the collectors' and the RTL's own, with the number and names of the runs that
hit it over both builds. The target fails while a point is hit by no run,
unless the point is listed in ``dv/cover/known_unhit.txt`` with its reason.
Such a point is reported by name, and a listed point that a run hits is
reported as hit. The collector ``eb_cover_io`` is listed in ``dv/cover/cover.f`` and in
``dv/cover/unit_io.f``, which the script adds to the ``io`` unit build.
The tables name one run that hits each point, "none" for a point that no
measured run hit and "not measured" for a point that the measured models did
not yet contain.

Closes
------

A point is hit for each trigger of the Closes table of the interface
specification in the cycle in which it sets the new limit. A close with the
margin counts for each trigger that was pending when it applied.

================================  =============================================================  ==============================================
Point                             Case                                                           Run
================================  =============================================================  ==============================================
``CloseBudget_C``                 instruction budget, the epoch ends at its limit with no close  ``backpressure`` (small)
``CloseRefuseSetRule_C``          refused allocation, set rule                                   none
``CloseRefuseSetFull_C``          refused allocation, set full                                   ``conflict`` (small)
``CloseRefuseQuota_C``            refused allocation, quota                                      ``skew`` (small)
``CloseFrontDeviceRead_C``        device read presented                                          ``io_device_rw`` (small)
``CloseFrontSharedRead_C``        shared load-reserved presented                                 ``io_lrsc_shared`` (small)
``CloseFrontSharedAtomic_C``      shared atomic or store-conditional presented                   ``io_lrsc_shared`` (small)
``CloseFrontStoreAfterDevice_C``  first ordinary store after a device write                      ``io_device_rw`` (small)
``CloseFrontHoldFull_C``          device write that finds the hold queue full                    hit (make coverage)
``CloseBehindShared_C``           shared atomic or SC that writes, closed behind the access      ``io_lrsc_shared`` (small)
``CloseMarginDeviceWrite_C``      device write accepted                                          ``io_device_rw`` (small)
``CloseMarginWatermark_C``        watermark                                                      ``model_irq_log_epoch_key`` (small, halt_hold)
``CloseMarginReclaim_C``          reclaim request from a line owner                              ``cover_reclaim_close`` (large)
``CloseMarginIrq_C``              pending interrupt                                              ``irq_all_pairs`` (small)
``CloseWfi_C``                    WFI with a close requested                                     ``cover_wfi_close`` (small)
================================  =============================================================  ==============================================

Rollback and fence
------------------

The points take a rollback in each state of the pair's epochs and each way to
a fence (Rollback, retries and fence).

===============================  =================================================  ==================================
Point                            Case                                               Run
===============================  =================================================  ==================================
``RollbackOpenOnly_C``           rollback with one uncommitted epoch, the open one  ``commit_mismatch`` (small)
``RollbackClosingAndOpen_C``     rollback with a closing and an open epoch          ``commit_mismatch`` (small)
``RollbackWithCommit_C``         commit and rollback in the same cycle              ``commit_mismatch_drift`` (small)
``RollbackBeforeFirstCommit_C``  detection before the first commit                  ``first_ckpt_upset`` (small)
``RollbackRetry_C``              rollback of a replay                               none
``FenceThirdFailure_C``          third failed replay of one epoch                   none
``FenceHaltTimeout_C``           halt not acknowledged in 64 cycles                 ``hang_fence`` (small)
``FenceRestoreError_C``          uncorrectable checkpoint word during the restore   ``uc5_escalation`` (small, pair=0)
``FenceClear_C``                 fence_clear of a fenced pair                       ``cover_fence_clear`` (small)
``FenceClearWithReads_C``        fence_clear while main-core reads are outstanding  ``cover_fence_reads`` (small)
===============================  =================================================  ==================================

Core contract
-------------

Each rule of the core contract is seen at the main core's ports, K5 by ``eb_cover_top`` at the
top-level port and the others by ``eb_cover_pair``.

===================================  =========================================================  ===========================================
Point                                Case                                                       Run
===================================  =========================================================  ===========================================
``K1ReadOutstandingLaterRequest_C``  K1, a later request presented while a read is outstanding  ``backpressure`` (small)
``K2StoreRetiresAtLastBeat_C``       K2, retired grows after the last W beat of a store         ``backpressure`` (small)
``K3RetireTwo_C``                    K3, retired grows by 2 in one cycle                        ``backpressure`` (small)
``K3RetiredAtLimit_C``               K3, retired equals limit                                   ``backpressure`` (small)
``K4MarkerWithRequest_C``            K4, a request stays presented across the marker            ``conflict`` (small)
``K5CheckpointBackpressure_C``       K5, a main core's word waits for ckpt_ready at the port    ``cover_ckpt_wait`` (small)
``K6HaltWithRequest_C``              K6, halt while a request is presented                      ``commit_mismatch`` (small)
``K6AnswerDuringHalt_C``             K6, owed R beats answered during halt                      ``hang_fence`` (small)
``K7RestartReadOwed_C``              K7, restart after a halt with reads outstanding            ``irq_restore`` (small, halt_hold)
``K7RestartIrqDropped_C``            K7, restart after a delivery during halt                   ``cover_irq_halt`` (small)
``K8ReadAnswered_C``                 K8, R beats taken while the core runs                      ``backpressure`` (small)
``K9RestartAfterRestore_C``          K9, restart after the restore words                        ``commit_mismatch`` (small)
``K9RestartWithoutRestore_C``        K9, restart with no restore words                          ``first_ckpt_upset`` (small)
``K10IrqAtLimit_C``                  K10, delivery at a count equal to the limit                ``irq_all_pairs`` (small)
``K10IrqInside_C``                   K10, delivery at a count below the limit                   ``uc3_replay`` (small, points=12,halt_hold)
``K11WfiBothCores_C``                K11, both markers at a WFI below the limit                 ``cover_wfi_close`` (small)
``K12SecondDelivery_C``              K12, a second delivery to the pair                         ``irq_all_pairs`` (small)
===================================  =========================================================  ===========================================

Device accesses and atomics
---------------------------

The points cover rules I1 to I4, W1 to W4 and every AWATOP operation. I5 is a
sizing rule with no event of its own.

===========================  =====================================================================  =======================================
Point                        Case                                                                   Run
===========================  =====================================================================  =======================================
``I1WaitDeviceWrites_C``     I1, a device read or shared access waits for device write B responses  ``io_doorbell_order`` (small)
``I1Issue_C``                I1, a device read issued on the manager port                           ``io_device_rw`` (small)
``I2WaitCommittedLines_C``   I2, a device read or shared access waits for committed lines           ``io_device_rw`` (small)
``I3ReplayWaitsForData_C``   I3, a replay reaches a log entry still waiting for data                ``io_device_rw`` (small)
``I4ReplayFromLog_C``        I4, a replay answered from the log                                     ``io_rollback_read`` (small, halt_hold)
``W1DeviceWriteAccepted_C``  W1, a device write accepted into the hold queue                        ``io_device_rw`` (small)
``W2ReleasedWriteIssued_C``  W2, a released device write issued                                     ``io_device_rw`` (small)
``W3CommitDeferred_C``       W3, a commit deferred by a device write's B                            ``io_device_rw`` (small)
``W4SharedWaitsForB_C``      W4, a shared atomic waits for released device writes                   ``cover_w4`` (small)
``AtomicStoreAdd_C``         AtomicStore ADD                                                        ``cover_amo_forms`` (small)
``AtomicStoreClr_C``         AtomicStore CLR                                                        ``cover_amo_forms`` (small)
``AtomicStoreEor_C``         AtomicStore EOR                                                        ``cover_amo_forms`` (small)
``AtomicStoreSet_C``         AtomicStore SET                                                        ``cover_amo_forms`` (small)
``AtomicStoreSmax_C``        AtomicStore SMAX                                                       ``cover_amo_forms`` (small)
``AtomicStoreSmin_C``        AtomicStore SMIN                                                       ``cover_amo_forms`` (small)
``AtomicStoreUmax_C``        AtomicStore UMAX                                                       ``cover_amo_forms`` (small)
``AtomicStoreUmin_C``        AtomicStore UMIN                                                       ``cover_amo_forms`` (small)
``AtomicLoadAdd_C``          AtomicLoad ADD                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadClr_C``          AtomicLoad CLR                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadEor_C``          AtomicLoad EOR                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadSet_C``          AtomicLoad SET                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadSmax_C``         AtomicLoad SMAX                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicLoadSmin_C``         AtomicLoad SMIN                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicLoadUmax_C``         AtomicLoad UMAX                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicLoadUmin_C``         AtomicLoad UMIN                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicSwap_C``             AtomicSwap                                                             ``io_mix`` (small, max_cycles=60000)
``AtomicCompare_C``          AtomicCompare                                                          ``cover_amo_forms`` (small)
``AtomicWord_C``             an atomic on 4 bytes                                                   ``io_mix`` (small, max_cycles=60000)
``AtomicDouble_C``           an atomic on 8 bytes                                                   ``io_mix`` (small, max_cycles=60000)
``AtomicShared_C``           an atomic executed over committed state                                ``io_shared_amo`` (small)
===========================  =====================================================================  =======================================

Interrupts
----------

The points cover rules Q1 to Q6, the delivery withheld at the boundary plus
one and the interrupt log.

=========================  ============================================================  ==============================================
Point                      Case                                                          Run
=========================  ============================================================  ==============================================
``Q1DeliverAtBoundary_C``  Q1, delivery at the boundary count                            ``irq_all_pairs`` (small)
``Q2DeliverAfterFront_C``  Q2, delivery at the boundary count plus one                   ``irq_front_device`` (small)
``Q3DropPastCount_C``      Q3, log entry dropped by a commit past its count              ``irq_all_pairs`` (small)
``Q3DropTakenInside_C``    Q3, log entry dropped by a commit at its count, taken inside  ``model_irq_front_close`` (small)
``Q4Redeliver_C``          Q4, the logged interrupt delivered again with the restart     ``model_irq_log_epoch_key`` (small, halt_hold)
``Q5PendingDuringHalt_C``  Q5, an interrupt pending during a halt                        ``irq_restore`` (small, halt_hold)
``Q6FrontHold_C``          Q6, a close in front held for the checker's take              ``model_irq_front_close`` (small)
``PendingWhileLogged_C``   an interrupt pending while the log is occupied                ``irq_all_pairs`` (small)
``RasIrqDelivered_C``      the RAS interrupt delivered with ID 63                        ``ras_corrected`` (small, target=2,pair=0)
``LogCorrected_C``         corrected word of the interrupt log                           none
``LogUncorrectable_C``     uncorrectable word of the interrupt log                       ``cover_irq_log_fatal`` (small)
``FencedWithEntry_C``      a pair fenced while its log holds an entry                    ``cover_fence_clear`` (small)
``FrontReadWithheld_C``    no delivery at the boundary plus one while a read waits       ``irq_close_front_ahead`` (small)
                           behind a held device read or shared load-reserved (K1)
=========================  ============================================================  ==============================================

Errors
------

Every row of the Errors table is taken as its report reaches the RAS unit or
leaves the drain, together with the escalation outputs.

===========================  ===================================================  ==============================================
Point                        Case                                                 Run
===========================  ===================================================  ==============================================
``ErrDecodeCore_C``          address in no enabled region                         ``first_cycle`` (small)
``ErrFirewallCore_C``        domain not allowed in the region                     ``io_firewall`` (small)
``ErrBurstCore_C``           burst shape refused                                  ``cover_fault_kind`` (small, kind=burst,bit=8)
``ErrMmAddr_C``              compare mismatch of the address                      ``uc1_upset`` (small, points=40)
``ErrMmData_C``              compare mismatch of the data                         ``io_rollback_read`` (small, halt_hold)
``ErrMmStrb_C``              compare mismatch of the strobes                      ``uc1_upset`` (small, points=40)
``ErrMmAttr_C``              compare mismatch of the attributes                   ``cover_fault_kind`` (small, kind=attr,bit=7)
``ErrMmEpoch_C``             compare mismatch of the epoch                        ``cover_marker_upset`` (small, core=main,gap=40)
``ErrMmRead_C``              compare mismatch of a read                           ``cover_fault_kind`` (small, kind=read)
``ErrMmSig_C``               checkpoint signature mismatch                        ``model_irq_log_epoch_key`` (small, halt_hold)
``ErrMmMarker_C``            marker counts differ                                 ``cover_marker_upset`` (small, core=checker,gap=1)
``ErrTimeout_C``             compare stall over PAIR_TIMEOUT                      ``hang_fence`` (small)
``ErrForced_C``              forced mismatch                                      ``commit_mismatch`` (small)
``ErrFifoEccUncorrected_C``  uncorrectable compare FIFO word                      ``ras_escalation`` (small, stage=2)
``ErrFifoEccCorrected_C``    corrected compare FIFO word                          ``ras_corrected`` (small, target=3,pair=0)
``ErrFence_C``               third failed replay or fatal error, fence record     ``hang_fence`` (small)
``ErrHaltTimeout_C``         halt not acknowledged in 64 cycles                   ``hang_fence`` (small)
``ErrIoLogEccCorrected_C``   corrected I/O log word                               none
``ErrIoLogEccFatal_C``       uncorrectable I/O log word                           none
``ErrMgrRespDeviceRead_C``   manager error on a device read                       none
``ErrSbufEccCorrected_C``    corrected store buffer word                          none
``ErrSbufEccOpen_C``         uncorrectable store buffer word in an open line      ``cover_sbuf_double`` (small, prog=sameline,expect=open)
``ErrSbufEccCommitted_C``    uncorrectable store buffer word in a committed line  ``cover_sbuf_double`` (small)
``ErrCkptEccCorrected_C``    corrected checkpoint word                            ``ras_corrected`` (small, target=2,pair=0)
``ErrCkptEccFatal_C``        uncorrectable checkpoint word                        ``uc5_escalation`` (small, pair=0)
``ErrMgrRespLine_C``         manager write error reported by the drain            none
``ErrFirewallDrain_C``       firewall error reported by the drain                 ``cover_drain_firewall`` (small)
``ErrMgrRespFwd_C``          manager error on a fwd read                          ``io_mgr_err_fwd`` (small)
``ErrIrqLogEccCorrected_C``  corrected interrupt log word                         none
``ErrIrqLogEccFatal_C``      uncorrectable interrupt log word                     ``cover_irq_log_fatal`` (small)
``ErrMgrRespLineWrite_C``    manager error on a line write                        ``cover_line_mgr_err`` (small)
``ErrMgrRespDeviceWrite_C``  manager error on a device write                      none
``ErrFirewallLineDrain_C``   line fails the firewall at drain                     ``cover_drain_firewall`` (small)
``ErrFirewallReadIssue_C``   read fails the firewall at issue                     ``cover_read_issue_firewall`` (small)
``RasIrq_C``                 RAS interrupt raised                                 ``ras_corrected`` (small, target=2,pair=0)
``Nmi_C``                    nmi_o asserted                                       ``commit_mismatch`` (small)
``FaultN_C``                 fault_no asserted                                    ``commit_mismatch`` (small)
===========================  ===================================================  ==============================================

Requests that meet
------------------

The points take the rows of the Requests that meet table that can be seen at
the ports of the store buffer and between pairs.

==============================  ===============================================  ================================
Point                           Case                                             Run
==============================  ===============================================  ================================
``MeetTwoPairsSameLine_C``      two pairs write the same line                    none
``MeetTwoPairsCommit_C``        two pairs commit in one cycle                    none
``MeetCommitAndDiscard_C``      one pair commits while another discards          none
``MeetTwoPairsRefused_C``       two pairs refused in one cycle                   none
``MeetTwoRefusedOneSet_C``      two refused pairs in one set                     none
``MeetDiscardAndFlush_C``       discard and a flush of that pair in flight       ``uc1_upset`` (large, points=40)
``MeetCommitAndFlush_C``        commit while a flush of the pair is in flight    ``backpressure`` (small)
``MeetTwoAtomicsOneLine_C``     two shared atomics on one line                   none
``MeetLockDefersCommit_C``      shared atomic against another pair's commit      none
``SharedReservationHeld_C``     a shared reservation held                        ``io_lrsc_shared`` (small)
==============================  ===============================================  ================================

Reset under traffic
-------------------

The block reset is asserted alone in each kind of activity (Reset).

=========================  ========================================  ===========================================
Point                      Case                                      Run
=========================  ========================================  ===========================================
``ResetCoreTraffic_C``     a core request presented                  ``irq_reset_pending`` (small)
``ResetManagerTraffic_C``  manager transactions outstanding          ``io_reset_mid`` (small)
``ResetRegisterAccess_C``  an APB transfer in progress               ``uc3_replay`` (small, points=12,halt_hold)
``ResetRollback_C``        a pair halted or restoring                ``ras_reset_mid`` (small)
``ResetEscalation_C``      nmi_o asserted                            ``ras_reset_mid`` (small)
``ResetDeviceAccess_C``    a device access or line lock in progress  ``cover_reset_lock`` (small)
``ResetIrqPending_C``      an interrupt pending                      ``ras_reset_mid`` (small)
=========================  ========================================  ===========================================
