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
--coverage-line --coverage-user`` and compiled at ``-O1``, the two top-level
models at the same time. Verilator inlines every task into the process that
calls it, so ``tb_top`` starts each test in an initial process of its own, which
waits for the test name and runs only when the name is its own. The generated
model then splits into many source files of at most a few megabytes, which
compile in parallel. A generated source file over 4 MB would be compiled at
``-O0``, and none is that large. Each run must exit with status 0 and print
the pass line of its testbench. A run
that fails, a model that does not build, a missing coverage file or a merge
that fails makes the target fail.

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
seed for each test, build and set of plusargs (108 runs, 65 large and 43
small). The runs that start from a random state, the further seeds of
``uc1_upset`` and the known failure ``uc2_scatter`` are left out.

A top-level run that fails in Verilator although it passes in the simulator
of ``make test`` is listed in ``dv/cover/known_failing.txt`` with its reason.
It is reported as a known issue and does not fail the target, but it gives no
coverage data, because Verilator writes the coverage file only when the run
finishes.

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
default arms in ``eb_io``  the enum or the branch above leaves no value for them
(two), ``eb_io_alu``,
``eb_ras_rec`` and
``eb_csr``
=========================  =================================================================

Results
-------

The small figure was measured with the split testbench over the 43 small
top-level runs of ``dv/cover/top_runs.txt`` (``python3 dv/run_coverage.py
--filter top/small``), without the small unit tests. The large top-level
model was measured over its 62 top-level runs (``--filter top/large``),
without the unit tests. Its runs took 892 s with two runs at once. A cover
point counts as hit in either build, so the points hit only by large runs
are taken off the list of points known to be unhit.

Three large runs fail in Verilator and give no coverage data. ``irq_all_pairs``
stops with "pair 0: 4 raised interrupts never delivered" and passes in the
simulator of ``make test`` on the same seed. ``irq_fenced`` (``+halt_hold``)
stops with "pair 1: 3 raised interrupts never delivered", and
``ras_corrected`` (``+target=5 +pair=1``, seed 5) with "core 2 interrupt 63
delivered for count 779, the core has retired 778 and presented up to 781".
These two were not yet run in the simulator of ``make test``, and the cause of
all three is not yet found.

=====  ===================  ===============  ===============  ============
Build  Runs merged          Lines            Branches         Cover points
=====  ===================  ===============  ===============  ============
small  43 top-level runs    2,302 of 2,392   1,398 of 1,555   85 of 140
                            (96.2%)          (89.9%)
large  62 top-level runs    2,333 of 2,392   1,451 of 1,555   104 of 140
                            (97.5%)          (93.3%)
=====  ===================  ===============  ===============  ============

The ``io`` unit test, built with the collector ``eb_cover_io``, passes in
Verilator on seeds 1 to 8 (``python3 dv/run_coverage.py --filter unit/io/``).
Alone it covers 263 of 279 lines (94.3%) and 296 of 312 branches (94.9%) of
the I/O path, and hits 13 of the 14 points of ``eb_cover_io``.

Every small run passes in Verilator. The 43 runs took 189 s with two runs at
once. The small branch figure is below 90% without the unit tests
``csr_small`` and ``ras_small``, which were not run with this model. With
them the earlier small model reached 91.4%. ``make coverage`` fails while the
large figure is missing.

Build time
----------

The times below were taken at a machine load of 30 to 70 on 8 cores.

=================================  ==========================  ==========================
Step                               One initial process         A process for each test
=================================  ==========================  ==========================
Verilator, large ``tb_top``        277 s, largest file 22 MB   221 s, largest file 2.5 MB
Verilator, small ``tb_top``        not taken                   105 s, largest file 2.9 MB
C++ build, small ``tb_top``        about 35 minutes            875 s, four jobs
C++ build, large ``tb_top``        not finished                1,045 s, two jobs
=================================  ==========================  ==========================

Verilator joins the generated files into as many groups as the build jobs
it is given (``-j``), and each group is compiled as one unit. With four jobs
the groups of the small model held 9 to 11 MB of source each, and the last
two took about 14 minutes, so more groups than jobs may balance the build
better.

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

Points known to be unhit
------------------------

Every point below is listed in ``dv/cover/known_unhit.txt``. The reasons come
from the small and large top-level runs and the ``io`` unit test.

=============================================  ===========================================================================================================
Point                                          Reason
=============================================  ===========================================================================================================
``eb_cover_drain.ErrFirewallLineDrain_C``      no small or large top-level run of the list hits it
``eb_cover_drain.ErrFirewallReadIssue_C``      no small or large top-level run of the list hits it
``eb_cover_drain.ErrMgrRespLineWrite_C``       no small or large top-level run of the list hits it
``eb_cover_io.AtomicCompareShared_C``          the io unit test issues no compare on a shared line, as its shared operations are loads and swaps
``eb_cover_irq.FencedWithEntry_C``             no small or large top-level run of the list hits it
``eb_cover_irq.LogUncorrectable_C``            no small or large top-level run of the list hits it
``eb_cover_pair.AtomicCompare_C``              no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreAdd_C``             no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreClr_C``             no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreEor_C``             no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreSet_C``             no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreSmax_C``            no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreSmin_C``            no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreUmax_C``            no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.AtomicStoreUmin_C``            no top-level run of the list issues it, and the io unit test hits its mirror in eb_cover_io on seeds 1 to 8
``eb_cover_pair.CloseFrontHoldFull_C``         no small or large top-level run of the list hits it
``eb_cover_pair.CloseMarginReclaim_C``         no small or large top-level run of the list hits it
``eb_cover_pair.CloseWfi_C``                   no small or large top-level run of the list hits it
``eb_cover_pair.FenceClearWithReads_C``        no small or large top-level run of the list hits it
``eb_cover_pair.FenceClear_C``                 no small or large top-level run of the list hits it
``eb_cover_pair.K11WfiBothCores_C``            no small or large top-level run of the list hits it
``eb_cover_pair.K7RestartIrqDropped_C``        no small or large top-level run of the list hits it
``eb_cover_pair.K9RestartWithoutRestore_C``    no small or large top-level run of the list hits it
``eb_cover_pair.RollbackBeforeFirstCommit_C``  no small or large top-level run of the list hits it
``eb_cover_pair.W4SharedWaitsForB_C``          no small or large top-level run of the list hits it
``eb_cover_ras.ErrFirewallDrain_C``            no small or large top-level run of the list hits it
``eb_cover_ras.ErrIrqLogEccFatal_C``           no small or large top-level run of the list hits it
``eb_cover_ras.ErrMgrRespFwd_C``               no small or large top-level run of the list hits it
``eb_cover_ras.ErrSbufEccCommitted_C``         no small or large top-level run of the list hits it
``eb_cover_ras.ErrSbufEccOpen_C``              no small or large top-level run of the list hits it
``eb_cover_ras.g_pair.ErrBurstCore_C``         no small or large top-level run of the list hits it
``eb_cover_ras.g_pair.ErrMmAttr_C``            no small or large top-level run of the list hits it
``eb_cover_ras.g_pair.ErrMmEpoch_C``           no small or large top-level run of the list hits it
``eb_cover_ras.g_pair.ErrMmMarker_C``          no small or large top-level run of the list hits it
``eb_cover_ras.g_pair.ErrMmRead_C``            no small or large top-level run of the list hits it
``eb_cover_sbuf.MeetDiscardAndAllocation_C``   no small or large top-level run of the list hits it
``eb_cover_top.ResetDeviceAccess_C``           no small or large top-level run of the list hits it
=============================================  ===========================================================================================================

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
``eb_cover_io``     ``eb_io``        atomic operations of the I/O head, in the
                                     ``io`` unit build only
==================  ===============  ==================================================

A point of a module that has several instances (a pair, a generate loop) is
hit when any instance hits it. ``build/cover/points.txt`` lists every point,
the collectors' and the RTL's own, with the number and names of the runs that
hit it over both builds. The target fails while a point is hit by no run,
unless the point is listed in ``dv/cover/known_unhit.txt`` with its reason.
Such a point is reported by name, and a listed point that a run hits is
reported as hit. The unit collector ``eb_cover_io`` is listed in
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
``CloseFrontHoldFull_C``          device write that finds the hold queue full                    none
``CloseBehindShared_C``           shared atomic or SC that writes, closed behind the access      ``io_lrsc_shared`` (small)
``CloseMarginDeviceWrite_C``      device write accepted                                          ``io_device_rw`` (small)
``CloseMarginWatermark_C``        watermark                                                      ``model_irq_log_epoch_key`` (small, halt_hold)
``CloseMarginReclaim_C``          reclaim request from a line owner                              none
``CloseMarginIrq_C``              pending interrupt                                              ``irq_all_pairs`` (small)
``CloseWfi_C``                    WFI with a close requested                                     none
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
``RollbackBeforeFirstCommit_C``  detection before the first commit                  none
``RollbackRetry_C``              rollback of a replay                               none
``FenceThirdFailure_C``          third failed replay of one epoch                   none
``FenceHaltTimeout_C``           halt not acknowledged in 64 cycles                 ``hang_fence`` (small)
``FenceRestoreError_C``          uncorrectable checkpoint word during the restore   ``uc5_escalation`` (small, pair=0)
``FenceClear_C``                 fence_clear of a fenced pair                       none
``FenceClearWithReads_C``        fence_clear while main-core reads are outstanding  none
===============================  =================================================  ==================================

Core contract
-------------

Each rule of the core contract is seen at the main core's ports.

===================================  =========================================================  ===========================================
Point                                Case                                                       Run
===================================  =========================================================  ===========================================
``K1ReadOutstandingLaterRequest_C``  K1, a later request presented while a read is outstanding  ``backpressure`` (small)
``K2StoreRetiresAtLastBeat_C``       K2, retired grows after the last W beat of a store         ``backpressure`` (small)
``K3RetireTwo_C``                    K3, retired grows by 2 in one cycle                        ``backpressure`` (small)
``K3RetiredAtLimit_C``               K3, retired equals limit                                   ``backpressure`` (small)
``K4MarkerWithRequest_C``            K4, a request stays presented across the marker            ``conflict`` (small)
``K5CheckpointBackpressure_C``       K5, a checkpoint stream waits for ckpt_ready               ``forward`` (small)
``K6HaltWithRequest_C``              K6, halt while a request is presented                      ``commit_mismatch`` (small)
``K6AnswerDuringHalt_C``             K6, owed R beats answered during halt                      ``hang_fence`` (small)
``K7RestartReadOwed_C``              K7, restart after a halt with reads outstanding            ``irq_restore`` (small, halt_hold)
``K7RestartIrqDropped_C``            K7, restart after a delivery during halt                   none
``K8ReadAnswered_C``                 K8, R beats taken while the core runs                      ``backpressure`` (small)
``K9RestartAfterRestore_C``          K9, restart after the restore words                        ``commit_mismatch`` (small)
``K9RestartWithoutRestore_C``        K9, restart with no restore words                          none
``K10IrqAtLimit_C``                  K10, delivery at a count equal to the limit                ``irq_all_pairs`` (small)
``K10IrqInside_C``                   K10, delivery at a count below the limit                   ``uc3_replay`` (small, points=12,halt_hold)
``K11WfiBothCores_C``                K11, both markers at a WFI below the limit                 none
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
``W4SharedWaitsForB_C``      W4, a shared atomic waits for released device writes                   none
``AtomicStoreAdd_C``         AtomicStore ADD                                                        none
``AtomicStoreClr_C``         AtomicStore CLR                                                        none
``AtomicStoreEor_C``         AtomicStore EOR                                                        none
``AtomicStoreSet_C``         AtomicStore SET                                                        none
``AtomicStoreSmax_C``        AtomicStore SMAX                                                       none
``AtomicStoreSmin_C``        AtomicStore SMIN                                                       none
``AtomicStoreUmax_C``        AtomicStore UMAX                                                       none
``AtomicStoreUmin_C``        AtomicStore UMIN                                                       none
``AtomicLoadAdd_C``          AtomicLoad ADD                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadClr_C``          AtomicLoad CLR                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadEor_C``          AtomicLoad EOR                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadSet_C``          AtomicLoad SET                                                         ``io_mix`` (small, max_cycles=60000)
``AtomicLoadSmax_C``         AtomicLoad SMAX                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicLoadSmin_C``         AtomicLoad SMIN                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicLoadUmax_C``         AtomicLoad UMAX                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicLoadUmin_C``         AtomicLoad UMIN                                                        ``io_mix`` (small, max_cycles=60000)
``AtomicSwap_C``             AtomicSwap                                                             ``io_mix`` (small, max_cycles=60000)
``AtomicCompare_C``          AtomicCompare                                                          none
``AtomicWord_C``             an atomic on 4 bytes                                                   ``io_mix`` (small, max_cycles=60000)
``AtomicDouble_C``           an atomic on 8 bytes                                                   ``io_mix`` (small, max_cycles=60000)
``AtomicShared_C``           an atomic executed over committed state                                ``io_shared_amo`` (small)
===========================  =====================================================================  =======================================

Interrupts
----------

The points cover rules Q1 to Q6 and the interrupt log.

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
``LogUncorrectable_C``     uncorrectable word of the interrupt log                       none
``FencedWithEntry_C``      a pair fenced while its log holds an entry                    none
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
``ErrBurstCore_C``           burst shape refused                                  none
``ErrMmAddr_C``              compare mismatch of the address                      ``uc1_upset`` (small, points=40)
``ErrMmData_C``              compare mismatch of the data                         ``io_rollback_read`` (small, halt_hold)
``ErrMmStrb_C``              compare mismatch of the strobes                      ``uc1_upset`` (small, points=40)
``ErrMmAttr_C``              compare mismatch of the attributes                   none
``ErrMmEpoch_C``             compare mismatch of the epoch                        none
``ErrMmRead_C``              compare mismatch of a read                           none
``ErrMmSig_C``               checkpoint signature mismatch                        ``model_irq_log_epoch_key`` (small, halt_hold)
``ErrMmMarker_C``            marker counts differ                                 none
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
``ErrSbufEccOpen_C``         uncorrectable store buffer word in an open line      none
``ErrSbufEccCommitted_C``    uncorrectable store buffer word in a committed line  none
``ErrCkptEccCorrected_C``    corrected checkpoint word                            ``ras_corrected`` (small, target=2,pair=0)
``ErrCkptEccFatal_C``        uncorrectable checkpoint word                        ``uc5_escalation`` (small, pair=0)
``ErrMgrRespLine_C``         manager write error reported by the drain            none
``ErrFirewallDrain_C``       firewall error reported by the drain                 none
``ErrMgrRespFwd_C``          manager error on a fwd read                          none
``ErrIrqLogEccCorrected_C``  corrected interrupt log word                         none
``ErrIrqLogEccFatal_C``      uncorrectable interrupt log word                     none
``ErrMgrRespLineWrite_C``    manager error on a line write                        none
``ErrMgrRespDeviceWrite_C``  manager error on a device write                      none
``ErrFirewallLineDrain_C``   line fails the firewall at drain                     none
``ErrFirewallReadIssue_C``   read fails the firewall at issue                     none
``RasIrq_C``                 RAS interrupt raised                                 ``ras_corrected`` (small, target=2,pair=0)
``Nmi_C``                    nmi_o asserted                                       ``commit_mismatch`` (small)
``FaultN_C``                 fault_no asserted                                    ``commit_mismatch`` (small)
===========================  ===================================================  ==============================================

Requests that meet
------------------

The points take the rows of the Requests that meet table that can be seen at
the ports of the store buffer and between pairs.

==============================  ===============================================  ==========================
Point                           Case                                             Run
==============================  ===============================================  ==========================
``MeetTwoPairsSameLine_C``      two pairs write the same line                    none
``MeetTwoPairsCommit_C``        two pairs commit in one cycle                    none
``MeetCommitAndDiscard_C``      one pair commits while another discards          none
``MeetTwoPairsRefused_C``       two pairs refused in one cycle                   none
``MeetTwoRefusedOneSet_C``      two refused pairs in one set                     none
``MeetDiscardAndAllocation_C``  discard and allocation of one pair in one cycle  none
``MeetDiscardAndFlush_C``       discard and a flush of that pair in flight       none
``MeetCommitAndFlush_C``        commit while a flush of the pair is in flight    ``backpressure`` (small)
``MeetTwoAtomicsOneLine_C``     two shared atomics on one line                   none
``MeetLockDefersCommit_C``      shared atomic against another pair's commit      none
``SharedReservationHeld_C``     a shared reservation held                        ``io_lrsc_shared`` (small)
==============================  ===============================================  ==========================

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
``ResetDeviceAccess_C``    a device access or line lock in progress  none
``ResetIrqPending_C``      an interrupt pending                      ``ras_reset_mid`` (small)
=========================  ========================================  ===========================================
