=============
Design review
=============

The architecture was reviewed before design work by working concrete cases
through it. Each row below is a fault that was shown with a failing case, the
fix now in the architecture or the interface specification, and the test or
run that covers it. A test marked "not yet run" is planned under that name and
is listed as a known issue until it passes.

Review of the architecture
==========================

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A device read or shared atomic issued right after commit, before the
       checker's copy arrived. A flipped address bit read the wrong device
       register, and a rollback while the read was in flight made the replay
       issue it again.
     - device read twice, faulty byte escapes
     - The I/O unit issues only after the checker's copy compared equal.
       Issued accesses complete and are logged, and a replay waits for a
       pending entry.
     - commit and replay model, passed. uc3_replay (large, two seeds, and
       small), passed
   * - DR-2
     - A shared atomic took its line lock and then needed a way in a set full
       of other pairs' open lines of the same line. The lock deferred their
       commits, so no way was freed.
     - deadlock
     - Allocate way and quota first, then lock, then read.
     - io_shared_atomic_full_set, passed
   * - DR-3
     - Epoch N+1 failed while N was still closing. Waiting for N pushed restart
       past 136 cycles and tied recovery to other pairs' traffic.
     - restart target missed
     - A rollback discards every uncommitted epoch at once and restores the
       committed checkpoint. The logs replay N.
     - commit and replay model, passed. uc1_upset (``+halt_hold``), passed
   * - DR-4
     - Pair 0 failed every epoch and its open lines held all four ways of some
       sets. Pair 1 was refused there until pair 0's discard.
     - fairness missed, containment broken
     - Set rule: an uncommitted allocation leaves a free or committed way for
       each other active pair with no uncommitted line in the set.
     - store buffer model. tb_sbuf set rule, passed. uc2_contain, passed
   * - DR-5
     - An interrupt due at a boundary closed in front of a presented device
       read. The core trapped before the read retired, the read issued anyway,
       and the core read again after the handler.
     - device read twice, false mismatch
     - Such an interrupt is delivered at the next count, after the presented
       instruction retires, and that count is logged.
     - commit and replay model, passed. irq_front_device, passed
   * - DR-6
     - A private AMO retired at its W beat. The next store to the same line
       merged first, and the AMO's write overwrote it.
     - data corruption
     - An atomic serializes its pair. AMOs retire on their R response.
     - io_private_amo_order, passed
   * - DR-7
     - The epoch's last line was still in the gather register at commit, so
       the drain and other pairs' fwd read stale bytes from the bank.
     - data corruption
     - The gather register is flushed at the main core's marker, and commit
       waits for the flush.
     - store buffer model. tb_sbuf, conflict and watermark, passed
   * - DR-8
     - A descriptor line waited behind an older copy while the doorbell device
       write of the same commit issued at once.
     - ordering violation
     - Device accesses wait for the pair's lines committed at or before their
       epoch.
     - io_doorbell_order, passed
   * - DR-9
     - At steady state in use case 2, slow pairs filled the buffer to 85% and
       pair 1 was refused in half its new lines.
     - fairness missed
     - Line limits in proportion to the weights, refused sets move to the front
       of the drain order, checkpoint streams overlap the next epoch.
     - uc2_contain, passed, with the store buffer lookahead of the interface
       specification (Store buffer lookup)
   * - DR-10
     - A 4-beat fill before each store. A 32-beat replication FIFO stopped the
       main core at a skew of 8 writes.
     - skew target missed
     - Replication FIFO of 128 beats per pair.
     - skew, passed: 32 write beats and 128 replicated beats are reached and
       the next one waits
   * - DR-11
     - The byte masks of the lines had no storage.
     - area, unprotected state
     - Masks are stored with the data under SECDED, 648 bits per line.
     - tb_sbuf ECC injection, passed
   * - DR-12
     - An 8-byte load took bytes 0-3 from an older committed line. A younger
       copy drained before the load's memory read, which returned its bytes
       4-7.
     - torn load (minor)
     - A line in an outstanding read's overlay is pinned until the read
       returns.
     - store buffer model, passed for this case. tb_sbuf pins and forward,
       passed
   * - DR-13
     - Freeing a way left its bit in other lines' same-tag masks, so a reused
       way looked like an older copy.
     - possible deadlock (minor)
     - Freeing a way clears its bit in every mask of the set.
     - store buffer model invariant on the masks. tb_sbuf, passed
   * - DR-14
     - Both cores load X = 5, store 6 into their write-through L1s, and the
       epoch rolls back. Nothing invalidates the L1s, so the replay reads 6
       and commits 7. Fills answered during halt leave undefined data in L1.
     - data corruption, false fence
     - Core contract rule K7: both cores invalidate their L1 data caches and
       drop halted fills and untaken interrupts before restart, within the
       restore. The core models have an L1.
     - uc1_upset with the core models' L1 data cache, passed.
       rollback_many_reads, passed
   * - DR-15
     - Pairs 0 and 1 both run AMOADD on shared X = 5. Both read 5 before
       either takes the line lock, and X ends at 6.
     - lost update, broken spinlock
     - Shared atomics allocate, lock, read, write and unlock in that order. The
       lock excludes other pairs' shared atomics on the line.
     - io_shared_atomic_race, passed
   * - DR-16
     - A device write and the following lock release commit together. The
       release is visible through fwd at once while the device write waits
       behind draining lines, so another pair reaches the device first. Under
       steady stores a single counter never reaches zero.
     - ordering violation, device write starved
     - The first ordinary store after a device write closes the epoch in
       front. That epoch commits after the device write's B, and shared
       atomics wait for it too. A device write waits only for lines committed
       at or before its epoch.
     - io_device_write_release, passed
   * - DR-17
     - An interrupt delivered at count 1,500 is logged with epoch N+1. The
       replay closes at 1,200 and 1,400, and the commit of the new N+1 drops
       the entry before 1,500. The interrupt is never taken.
     - interrupt lost
     - The log is keyed by delivery count. An entry is dropped when the epoch
       whose checkpoint holds the taken interrupt commits, and every restart
       delivers the remaining entries again.
     - commit and replay model, failed with the epoch key and passed with the
       count key. model_irq_log_epoch_key, passed
   * - DR-18
     - With eight 4-beat fills outstanding at a mismatch, the halt
       acknowledgement after the answers and then the restore put restart at
       about 128 cycles.
     - restart target missed
     - Cores acknowledge halt without waiting for their responses. The answers
       run at one beat per cycle in parallel with the restore, restart waits
       for both, and each core has at most 64 R beats outstanding.
     - uc1_upset and rollback_many_reads (eight 4-beat fills outstanding at the
       mismatch), passed
   * - DR-19
     - Four active pairs with weights 1:4:2:1 store single beats to random
       lines. The set rule closes each epoch after about 20 lines, and with an
       80-cycle checkpoint per epoch pair 1 commits about 0.25 beats per cycle
       against a share of 0.5.
     - fairness missed for scattered stores
     - None in this release. The bound is stated in the interface
       specification. Three active pairs, or stores that fill lines, are not
       limited. A per-pair overflow buffer for refused lines is the proposed
       change and needs its own review.
     - uc2_scatter, fails and is listed as a known issue: each healthy pair
       gets about a third of the port against 0.571, 0.286 and 0.143

Found with the protocol models
==============================

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - The main core takes an interrupt due at count c, then presents a store
       at c that is refused. The limit drops to c, so the checker ends the
       epoch before taking the interrupt and the checkpoints of a fault-free
       epoch differ.
     - false mismatch, replay or fence of a healthy pair
     - A close in front at a delivery count waits until the checker has taken
       the interrupt.
     - commit and replay model, failed without the rule and passed with it.
       model_irq_front_close, passed
   * - DR-21
     - A main core presents a read while its own older store is still
       presented. The read is looked up before the store merges and later
       returns memory that already holds the store.
     - wrong load value
     - Core contract rule K1: a request is presented only after the previous
       one was accepted.
     - seen in an early store buffer model, which now assumes K1.
       model_read_after_store, passed
   * - DR-22
     - A main-core read looks up a line whose gather data is in the flush
       stage, neither in the gather register nor in the bank.
     - wrong load value
     - The overlay covers the pair's flushes in flight, either from the flush
       stage or by the lookup waiting until the bank is written.
     - store buffer model, failed without the rule and passed with it.
       model_fwd_flush, passed
   * - DR-23
     - Pair 0's line in way w is flushed and then discarded. Pair 1 allocates
       way w and reads the line before its own first flush. The overlay takes
       the bank of way w as pair 1's open line and returns pair 0's
       discarded byte.
     - discarded data visible to another pair
     - Each way has a written flag, cleared at allocation and set by its
       first flush. A line adds nothing to an overlay until the flag is set.
     - store buffer model, failed without the flag and passed with it.
       model_stale_bank, passed
   * - DR-24
     - A write is presented at the count where the budget ends. Its lookup
       allocates a line of the old epoch, the marker flushes the still empty
       gather register, and the write then takes a second line in the new
       epoch. The empty line commits and holds a way, once per epoch.
     - ways and quota lost to empty lines
     - A write beat is offered to the store buffer only while the core's count
       is below its limit.
     - store buffer model, failed without the rule and passed with it.
       model_marker_alloc, passed

Found in simulation
===================

These faults were shown by unit and top-level tests while the I/O,
interrupt and RAS units were added and the store buffer lookahead was built.
Each fix is in the RTL and in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-25
     - A device read raised a close in front, but the I/O unit accepted it in
       the same cycle. The read belonged to the closing epoch and could issue
       ahead of that epoch's stores.
     - ordering violation
     - The main core's device reads, shared atomics and the first store after
       a device write are offered only while the core stands at the first
       instruction of its epoch. Otherwise they wait and close in front.
     - tb_capture front hold, passed
   * - DR-26
     - A discard cut a checkpoint stream in the middle. The rest of the stream
       was signed into the next epoch, every later signature differed, and a
       healthy pair rolled back.
     - false rollback
     - Compare takes checkpoint words only while a marker waits for them.
     - tb_compare cut stream, passed. commit_mismatch, passed
   * - DR-27
     - A commit and a discard of one pair met in one cycle. The committing
       lines were freed while quota and the drain order still counted them,
       so their data never drained and the pair filled its lines.
     - data loss, fence of a healthy pair
     - A discard in the cycle of a commit frees only the epochs that stay
       uncommitted.
     - tb_sbuf commit and discard in one cycle, passed. commit_mismatch_drift,
       passed
   * - DR-28
     - A lookahead allocation was held for a pair after quota refused it, so
       its beat waited for the held line instead of being refused.
     - hang of one pair
     - A held allocation is dropped once quota refuses the pair, and the beat
       takes a new lookup.
     - tb_sbuf, passed
   * - DR-29
     - Two delivered interrupts were logged and the pair rolled back. On
       replay the main core reached the second count before the checker had
       passed the first, so the second could not be delivered in time.
     - interrupt lost or moved
     - At most one delivered interrupt of a pair is uncommitted. The next is
       delivered after that entry's epoch commits.
     - tb_irq, passed
   * - DR-30
     - An interrupt was delivered at a margin close while both cores waited in
       WFI. Their early end pulled the boundary below the delivered count and
       neither core woke.
     - hang of one pair
     - Delivery waits until a core stands at the end of the oldest open epoch.
     - tb_irq, passed
   * - DR-31
     - A logged interrupt was delivered again one cycle after restart, when a
       core had already retired the logged count.
     - interrupt lost
     - The replayed delivery comes with the restart pulse.
     - tb_irq, passed. uc3_replay, passed
   * - DR-32
     - A device read issued before the store buffer had counted the lines of
       the commit just made, so a descriptor line could still be undrained.
     - ordering violation (I2)
     - The I/O unit issues only once the store buffer has counted the lines
       of the latest commit.
     - io_doorbell_order, passed

Review of the release changes
=============================

The changes made for the release (the first epoch, error accounting, the
return of borrowed lines and the retimed units) were worked through in the
same way, by cases taken from the known-issues list and from the new rules.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-33
     - The main core's reset checkpoint was hit by an upset. The signatures
       differed, so nothing had committed and there was no checkpoint to
       restore, while both cores already ran the first epoch of instructions.
       The pair stayed halted.
     - hang of one pair
     - The first limit above 0 is given only when the reset checkpoint has
       committed. A detection before that restarts both cores with no restore
       words. It counts as the failure of the first run, so three replays
       follow and the fourth detection in a row fences the pair (DR-64).
     - tb_epoch, passed. first_ckpt_upset, first_chk_write_upset,
       first_fence and first_fence_replays on both builds, passed
   * - DR-34
     - One load read two copies of a line with a corrected word each, in two
       banks in one cycle. The store buffer reported one error, so ERR_COUNT
       and the bucket rose by one and overflow stayed clear.
     - errors lost from the count
     - A report carries its most severe error, a flag for more than one and
       the number of further corrected errors. The RAS unit counts them all
       and sets overflow.
     - tb_ras, tb_compare, tb_ckpt and tb_sbuf, passed. ras_sbuf_copies on
       both builds, passed
   * - DR-35
     - The manager answered SLVERR or DECERR to a fwd read. The core got the
       response (a DECERR unchanged), and no record was written.
     - error unrecorded
     - The fwd unit reports ErrMgrResp with the read's address once per read
       and answers every error beat with SLVERR.
     - tb_fwd, passed. io_mgr_err_fwd with SLVERR and DECERR on both builds,
       passed
   * - DR-36
     - A starved owner waited for borrowed lines that drained behind the
       committed lines of every other pair, so its wait grew with the other
       pairs' traffic and had no bound for a proof.
     - no bound on the return of reserved lines
     - While a pair is starved the drain serves the pairs that hold borrowed
       lines first. The bound is stated in the interface specification
       (Quota).
     - tb_drain, passed. Reservation return proof (quota part), passed.
       reclaim_bound and starve, passed: longest starvation 1,968 cycles
       against a bound of 25,300
   * - DR-37
     - While a pair was starved, favour took the drain's turn from a pair that
       still held a deficit of 6 beats. After the starvation that pair took
       the turn back with 8 and served short lines while another pair waited
       9 counted cycles against a bound of 8.
     - manager port bound missed
     - The arbiter clears the deficit of a pair whose turn favour takes.
     - drain-turn proof (k-induction, the bound of the Manager port section
       with no condition on deficits), passed
   * - DR-38
     - Restores of two pairs read a corrected checkpoint word each in one
       cycle. The checkpoint store sent one report, for the lower pair, with
       one further corrected error, so pair 0's checkpoint record counted both
       words and pair 2's record counted none. In the compare unit a forced
       mismatch in the cycle of an uncorrectable FIFO word took the report,
       and the FIFO record never saw the uncorrectable word.
     - errors counted in the wrong record
     - The checkpoint store reports each pair apart, to its own record. FIFO
       words behind a forced, marker or signature mismatch are sent in the
       FIFO report, the uncorrectable word first.
     - tb_ckpt, tb_ras and tb_compare, passed. ras_* and uc5_escalation on
       both builds, passed
   * - DR-39
     - Borrowers filled the sets that an owner below its reservation wrote
       to, while other sets still had free ways. The owner's writes waited
       over 1,300 cycles, but the owner was never starved, because starvation
       needed a full buffer, which uneven sets never reach. Borrowing and the
       reclaim closes never stopped for it.
     - no bound on the return of reserved lines
     - A pair is starved while it holds fewer than its reserved lines and a
       write of it waits refused with its set full. It stays starved until
       it allocates a line, holds its reservation, is discarded or becomes
       inactive.
     - tb_quota, passed. Reservation return proof with a cover of a set-full
       starvation, passed. starve and reclaim_bound (seeds 1 and 2, and with
       a write response latency of 100), passed
   * - DR-40
     - A borrow permission was registered in the cycle in which a set-full
       refusal started a starvation, and the next cycle's allocation used it
       while the pair was starved.
     - a line borrowed while a pair is starved
     - Borrowing is gated by the starved state of the next cycle.
     - Reservation return proof (found it as a counterexample at step 7),
       passed. tb_quota with the NoBorrowWhileStarved assertion, passed
   * - DR-41
     - The manager held AW and W ready low for longer than PAIR_TIMEOUT. The
       main core's writes waited for lines, the checker caught up and waited
       for them, and the compare counted those cycles as a stall. The pair
       timed out four times at one count and was fenced with no fault.
     - healthy pair fenced
     - A cycle in which only the checker waits, for a main core whose
       request waits for the block, is not a stall. A cycle in which any
       main-core entry or checkpoint word waits for the checker is one.
     - tb_compare cases for a held write and read, passed. mgr_hold and
       mgr_hold_timeout on both builds, passed
   * - DR-42
     - Both cores started a checkpoint stream, the main core finished it and
       the checker stopped inside its own while the main core's next request
       waited for the block. Neither core counted as ahead in the stream, so
       the compare never timed out.
     - hang of one pair
     - A core whose finished stream waits for the other core's counts as
       ahead, and a word taken from the core behind counts as progress.
     - tb_compare, passed
   * - DR-43
     - A flipped prot bit of a checker store was not detected and its epoch
       committed. The compared attributes held the class, AWATOP, lock, size,
       burst and len, but not cache and prot, which the Core port section
       says are compared.
     - upset not detected
     - The compared write and read records carry cache and prot. The skew
       and record FIFOs grow by 7 bits within their existing macros.
     - tb_capture and tb_compare, passed. cover_fault_kind with prot and
       cache bits on both builds, passed
   * - DR-44
     - The manager held the port while the drain's line buffer held committed
       lines of pair 0, and software then cleared the allow bit of its
       region. The lines had been checked when the drain took them, so 44
       beats were written outside the region after the change.
     - write outside a firewall region
     - The firewall is checked in a registered stage in front of AW, again
       every cycle while a line waits there, and at most three bursts may
       wait for W data, so at most 13 beats follow a change.
     - tb_drain, passed. cover_drain_firewall_held (small) and
       cover_drain_firewall on both builds, passed. Firewall proof, passed
   * - DR-45
     - A committed line with two flipped bits in one store buffer word raised
       the fatal record, the fence, NMI and fault_n, but its corrupted bytes
       were still written on the manager port.
     - corrupt data written to memory
     - The uncorrectable word of a drained line goes out with its strobes
       clear, and the rest of the line is written. A line whose byte mask
       word is uncorrectable is freed unissued.
     - tb_drain, passed. cover_sbuf_double on both builds, passed
   * - DR-46
     - A close in front of a device read applied late, because the previous
       epoch was still closing. Meanwhile both cores had their device reads
       taken into the capture queue and presented the next load. The
       pending interrupt was then delivered at the boundary plus one, for an
       instruction that both cores had already presented, so they could not
       take it there.
     - false mismatch, repeated on replay
     - An interrupt is not delivered at the boundary plus one while a core
       has a read presented or queued behind the held device read or shared
       load-reserved. It waits for a later boundary. K1 now says a read is
       presented only for an instruction below the limit.
     - irq_close_front_ahead on both builds, passed. ras_corrected with
       target 5 in Verilator, passed before the merge with the port timing
       change of the capture unit
   * - DR-47
     - A fwd read had its firewall compare registered when it entered the
       drain's issue stage, and waited there for a tracker while the manager
       held AR ready low. Software then cleared the allow bit of its region,
       and the read was issued outside the region on the old answer.
     - read outside a firewall region
     - The read waiting in the issue stage is compared again every cycle, so
       an AR is checked against the firewall of two cycles before it is
       first offered, as a write's AW is. The simulation property of the
       read side checks that rule.
     - fw_read_held on both builds, passed. On the design before the fix,
       the test's own issue check fired in four of its six rows (a read
       first offered 20 to 25 cycles after the change). fw_domain_change on
       both builds, passed
   * - DR-48
     - A pair's reads waited behind an AR that the manager held. Software
       cleared the allow bit of their region, and the next read, refused at
       the core port, was answered SLVERR at once, ahead of the older reads
       of the same core. In another run a cacheable read was answered ahead
       of an older device read that waited for the manager. The core port
       answered in order per ID only.
     - read answers out of order
     - The response trackers of the capture unit answer an entry only when
       every older entry of the core has been answered, so reads and writes
       are answered in the order they were accepted, whatever their IDs.
     - fw_read_held and fw_domain_change on both builds, passed. soak on
       the large build with seed 2 (line fills behind a held device read),
       passed
   * - DR-49
     - A device read that the drain's firewall refused came back to the I/O
       unit as SLVERR beats, and the I/O unit recorded it as a manager
       error response, although it never reached the manager port.
     - false error record
     - The drain marks the beats of a refused device read as it does for a
       fwd read, and the I/O unit records no manager error for them. The
       drain's firewall record is the only one.
     - fw_read_held with a device read on both builds, passed
   * - DR-50
     - A core with its L1 data cache read 24 instructions ahead of its
       retired count. A pending interrupt closed the epoch with the margin
       of 16, so line fills for instructions above the new limit were
       already presented, and the interrupt was delivered at that limit
       below them, which K10 does not allow.
     - interrupt taken at different points by the two cores
     - K1 bounds a core's reads to less than 8 instructions ahead of its
       retired count. A close with the margin takes its count up to four
       cycles before the limit applies, and a core retires at most two
       instructions a cycle, so the close finds every presented read below
       its limit. The core models look ahead at most that far, and their
       K10 check counts only reads whose request reached the block, not L1
       hits.
     - soak and soak_reset on both builds, passed
   * - DR-51
     - A write or read with lock set and two beats was accepted. The write
       was answered OKAY with no record, and the read was answered one
       EXOKAY beat without last, so the core waited for a second beat
       that never came.
     - pair hangs, refusal not recorded
     - The burst check refuses an exclusive access or atomic of more than
       one beat with SLVERR and an ErrBurst record, as the core port
       requires.
     - rules_burst and rules_read_shapes with +exclusive on the small
       build, passed
   * - DR-52
     - PAIR_CTRL.enable was cleared under traffic. The specification said
       that the cores of a disabled pair see a limit of 0, which a core
       already past 0 could not follow.
     - specification unclear
     - A disabled pair is given no new limit. After reset its cores see 0,
       and a pair disabled while it runs keeps the limit it has.
     - rules_disable with +limit_held on both builds, passed
   * - DR-53
     - A core hit by an upset ended its epoch below its limit. Epoch
       control took every marker below the limit as an early end at WFI,
       so an early main core moved the checker's limit down, the epoch
       committed and the core's later retirements passed its limit, which
       only a simulation assertion noticed. An early checker was rolled
       back, but the marker mismatch that epoch control found itself
       reached no error record.
     - upset epoch not rolled back, pair hangs, detection not recorded
     - A marker below the limit is an early end only if ``close_req`` was
       high in the cycle before it and the partner has not passed its
       count. Any other early marker keeps both limits, so the epoch
       cannot commit and the first mismatch rolls it back. A count above
       the limit and a second marker before a new limit are detected as
       marker mismatches. Epoch control reports its own detections on a
       port of its own to the pair's mismatch record.
     - cover_marker_upset, six rows on both builds, passed. tb_epoch and
       tb_ras cases of the new detections, passed
   * - DR-54
     - PAIR_CTRL.fence_clear was written while the fenced halt was still
       answering reads owed to the main core. The trackers kept six of
       them, and the first read of the restarted pair was answered with
       the data and ID of an old one.
     - data given to a core that never asked for it
     - fence_clear empties the capture units' trackers, queues and
       response registers of the pair in the cycle it acts, and nothing
       owed before it reaches a core. Manager reads still outstanding stay
       marked stale and keep their tracker and credit until their last
       beat.
     - cover_fence_reads with +rerun on both builds and the fence_clear
       case of tb_capture, passed
   * - DR-55
     - A device read was issued before a fence, and its data was still out
       after two further halts and a fence clear. Answers queued in the I/O
       unit were not dropped at a halt, and the capture unit told stale
       answers apart by one generation bit, which two halts bring back to
       its old value. The answer could be taken for a later request.
     - data given to a core that never asked for it
     - The I/O unit takes a request only while the pair is not halted, and a
       halt empties its head and its response queue. The capture unit drops
       every I/O answer during a halt and asserts that any other carries the
       current generation. The issued read still fills its log entry.
     - the held-answer and slow-read cases of tb_io (eight seeds), passed.
       release_stale_io on both builds with answer latencies of 450 to
       2,000 cycles, passed
   * - DR-56
     - The ready registers of the ports left reset from the first stage of
       the reset synchronizer, so that they accept in the first cycle after
       the release. That stage can be metastable in the cycle in which
       ``rst_ni`` rises, and a ready register could leave reset late or
       settle late in its first cycle.
     - a port accepts a cycle late or unsettled after reset
     - The synchronizer has three stages. The release takes effect at the
       third edge, and the ready registers leave reset from the second
       stage at the second edge. The first stage drives no other register.
     - the synchronizer case of tb_lib, and first_cycle, ras_reset_mid,
       the escalation runs and every run with reset in its name on both
       builds, passed
   * - DR-57
     - Device writes came back to back while the manager held its writes,
       and the hold queue had room for the next write but not for a whole
       line. The capture unit took a device write only with room for a
       line, and the I/O unit refused one only when the write itself did
       not fit, so the write was neither taken nor refused. No close in
       front was raised, the epoch never ended and the hold queue was
       never released.
     - pair hangs
     - The I/O unit's next-cycle permission for a device write asks for
       the room of the write at its head, the same room that acceptance
       asks for. A write that fits is taken, and one that does not is
       refused and closes the epoch in front of it.
     - cover_hold_full with +every=1 on the small build, and the other
       cover_hold_full rows, io rows, uc3_replay and uc1_upset on both
       builds, passed
   * - DR-58
     - An input edge arrived in the cycle in which the pending interrupt
       of that input was chosen for delivery. The clear of the delivery
       won over the edge, so the input was delivered once where the Inputs
       rule of the interface specification makes it pending again.
     - interrupt lost
     - An edge in the decision cycle sets the input pending again, with
       the routed pair of its own edge, and an assertion checks it.
     - release_irq_edge_delivery on both builds and the decision-cycle
       cases of tb_irq (mutant M52), passed
   * - DR-59
     - Both cores presented a device read as a WRAP burst of two or four
       beats. The I/O unit issued it at the manager port as INCR from the
       core's address, so the device returned the registers after the
       address instead of those of the wrap window, and a four-beat read ran
       into the next line.
     - wrong device registers read, wrong data
     - The I/O unit keeps the burst of the core's request with its address,
       size and length, and issues the device read or shared atomic's read
       in that shape.
     - io_dev_wrap on both builds and the WRAP case of tb_io, passed
   * - DR-60
     - The main core hung below its limit with nothing presented, while its
       checker presented the next store. The checker's AW was accepted and
       its W beat waited for a main-core copy. The compare counted a checker
       write only once its beat was taken, so no cycle was a stall and the
       pair never timed out.
     - pair hangs
     - The checker's capture unit reports each cycle in which its W beat is
       presented and not taken or its AW is queued with no beat taken, and
       the compare counts it as a stall. The main core's own write held at
       its port excuses that wait, like a write waiting for a line, so a
       pair whose main core waits at its limit is not timed out.
     - rules_hang_main with the beat presented and with the AW alone on both
       builds, and the write wait cases of tb_capture and tb_compare, passed
   * - DR-61
     - An upset flipped a bit in each of the two words of an interrupt log
       entry. Both were corrected in place, but the interrupt unit reported
       one error a cycle, so the record counted one corrected error and
       kept overflow clear. An uncorrectable word beside a corrected one
       lost the flag for more than one error.
     - errors lost from the count
     - The interrupt unit reports both words of an entry in one report,
       with the flag for more than one error and the count of further
       corrected ones, as the other sources do.
     - ras_irq_log_double (bit 71 and bit 85) on both builds and the log
       word cases of tb_irq, passed
   * - DR-62
     - A shared load-reserved waited at the I/O unit for the commit in front
       of it, while a private load accepted after it went to fwd at once.
       fwd answers a pair in request order and the capture unit answers a
       core in acceptance order, so the load's answer waited for the
       load-reserved and the load-reserved's read waited behind the load.
     - pair hangs
     - While the I/O unit holds a shared load-reserved or a shared atomic
       that returns a value, the capture unit's reads are held from fwd, so
       the I/O unit's read reaches fwd first.
     - io_lr_read_behind on both builds and the read-behind case of tb_io,
       passed
   * - DR-63
     - A pair held a private and a shared reservation apart. A store-
       conditional to a shared line succeeded after a later load-reserved
       of a private line, and the same with the kinds swapped, so a store
       that the ISA fails was committed and drained.
     - data written that the program did not write
     - A pair holds one reservation. Every load-reserved replaces it, and
       every store-conditional and every rollback clears it, whichever
       region each lies in (interface specification, Atomics).
     - io_sc_pairing with X shared and with X private on both builds and
       the mixed exclusive cases of tb_io, passed
   * - DR-64
     - One core's reset checkpoint differed in every stream it sent, so
       every run ended in a mismatch before the first commit. The first
       detection was counted as a failed replay, and the pair was fenced
       after two replays where every later epoch gets three.
     - pair fenced one replay early
     - A detection before the first commit counts as the failure of the
       first run, and the fourth detection in a row fences the pair.
     - first_fence_replays and first_fence on both builds and
       first_epoch_failures of tb_epoch, passed
   * - DR-65
     - The main core stopped after the AW of an ordinary store was accepted
       and before it presented the W beat. Its checker presented the same
       store, whose beat waited for the main copy. The main core's queued
       AW counted as a write held by the block, so every cycle of the
       checker's wait was excused and the pair never timed out.
     - pair hangs
     - A main core's write counts as held by the block only while its W
       beat is presented and not taken. A queued AW alone waits for the
       core's own beat, so the checker's wait for it is a stall. The other
       terms of the excuse (a beat waiting for a line, a read at fwd or the
       manager port, a request at the I/O unit) each need a presented beat
       or an accepted read.
     - rules_hang_main with the main core's AW alone, rules_hang_main_kinds
       with a burst cut after its first beat, a device write and an atomic
       (private and shared) cut before their beat, each on both builds, and
       the write wait cases of tb_capture, passed
   * - DR-66
     - An upset ended a checker's epoch below its limit. The main core's
       next store went to a line whose set already held the pair's line of
       that epoch, and the set rule refused it. The refusal could not close
       the epoch in front of the store, because the checker had left it, and
       the checker's copy waited for the main copy. The blocked main core
       excused every cycle of that wait, so the pair never timed out.
     - pair hangs
     - A cycle in which either core is ahead in the checkpoint stream is a
       stall, whatever the main core waits for. The stall timeout then ends
       every epoch that a checker left early while its main core waits for a
       close in front (interface specification, Checker and Early ends).
     - rules_early_refuse (set rule on the large build, set full on the
       small build, at PAIR_TIMEOUT 4,096 and 200), rules_early_front with a
       device read, a shared atomic and the first store after a device
       write, each on both builds, marker_upset_sweep on large seeds 1 to 40
       and small seeds 1 and 2, and the early end cases of tb_compare,
       passed

Review of the store buffer state split and port timing
======================================================

The first store buffer layout kept about 51 bits of every line in flops and
could not be routed at 480 MHz, and the block's outputs were formed through
logic after their registers. The plan was changed to keep about 21 bits a line
in flops, move the tags to RAM, register the store buffer's wide inputs and
every top-level output, and time the ports against the clock tree's latency.
One reviewer worked cases through the change. The store buffer rows name the
cases of tb_sbuf and tb_quota and the top-level tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A write-through L1 presents store k+1 together with its AW only
       after store k retires. With W ready fully registered, each AW
       reaches an empty queue and every store takes two cycles.
     - store rate halved
     - W ready is formed from registered state of the core and its pair,
       the store buffer's registered ready among it, ANDed with a compare of
       the arriving or queued AW's line and epoch against the store buffer's
       registered gather line. That compare is the one input-to-output path,
       listed in the port timing table. A store to a new line takes a cycle
       more.
     - ``make ports``, which finds W ready the only output not driven from a
       register, with paths from the same core's AW valid, address bits 39:6,
       user and lock alone. The port rule checks of every top-level run,
       which check that a main core's device write or atomic never has its
       first beat taken in the cycle of its AW and a cacheable write only in
       the 4 KB page of the previous AW, that a write taken in its arrival
       cycle has a count 3 below the limit, that no store is taken in the
       epoch of a device write, that no B comes before the last beat of its
       write and at most 64 R beats are owed when a read is taken, that
       nothing is taken before the release of reset, and that no handshake
       is unknown, passed in every run of ``make test`` on both builds.
       release_store_rate on both builds (one beat per cycle to
       the gather line, one cycle more for the next line or a new page, and
       the lookup wait of a run of single stores to new lines), also with
       ``+refused`` (refused writes to the gather line taken in the cycle of
       their AW), passed. release_lookup_rate on the large build (four pairs
       storing to new lines) fails and is listed: 589 of the 602 cycles that
       owe a new line take one
   * - SR-2
     - A tag row of four ways spans two SECDED words. A double-bit upset in
       one word makes the next allocation in the set rewrite another pair's
       tag with good check bits, so a committed line is missed by fwd and a
       second open copy is made without order.
     - data corruption
     - Each way's tag is its own SECDED word with its own write enable. An
       allocation writes only its way, and a bad tag follows its own line's
       rule.
     - sr2_tag_inj_directed (single and double flips in each tag RAM, on open
       and committed lines) of tb_sbuf, passed. sbuf_tag_ecc at the top
       level, single and double flips in each tag RAM on both builds and on
       the raw_load program of the large build, passed. Flips in fwd's tag
       RAM run the conflict program variant that reads every new line back
       while it is open, because the conflict program reads most of its
       lines only after they drain, and on the large build no load met the
       flip while its line was live
   * - SR-3
     - A write reaches the lookup in the cycle before a detection and
       allocates its way in the cycle of the flash discard, so the way stays
       open and commits with a later epoch of the same number. The marker's
       flush can overtake the epoch's last beat, and a registered quota
       permission lets several pairs take the one spare pool line.
     - data corruption
     - Every entry of the store buffer's write port boundary, lookup pipeline
       and held results carries its pair's discard count and is dropped
       before it writes any state when the count is stale or its pair is
       discarded in that cycle. The marker's flush passes through the beats'
       boundary register behind the epoch's last beat. The store buffer
       registers the quota permission at its boundary, and the quota unit
       counts the allocation of the current cycle and gives the permission
       for each case of the allocation in the cycle between (none, own,
       another pair's), which the store buffer selects.
     - sr3_discard_lookup_directed and sr3_marker_directed of tb_sbuf,
       sbuf_detect_sweep and the NoAllocAtOwnDiscard_A assertion of the top
       level, and tb_quota, which checks that the pool is never overdrawn and counts
       allocations of the last pool line while another pair above its
       reservation could also allocate (532 and 306 on its two seeds),
       passed. sbuf_pool_race at the top level, passed. sbuf_detect_sweep on
       both builds, with detections 0 to 12 cycles after a new-line store's
       arrival and 2 cycles before to 8 after its first beat's acceptance (1
       before on the stream program), every drained byte from a store newer
       than the last one drained at its address and below the count both
       cores have passed since the last restore, and every line freed after
       the program. sbuf_marker_sweep on both builds, with markers 1 to 4
       cycles behind the last beat of the epoch's last store and the same
       drain checks. These passed
   * - SR-4
     - In the cycle of an allocation fwd reads the old tag row, matches the
       freed line's tag and layers the previous occupant's bytes into a load.
       A shared atomic's line can be picked by the drain before its write.
     - data corruption
     - fwd takes the tag write of the previous cycle over its read. A per-line
       written bit, set by the line's first bank write, gates fwd and the
       drain pick.
     - sr4_fwd_alloc_directed and sr4_atomic_line_directed, passed
   * - SR-5
     - One stated latency for the virtual clock cannot match the slow and
       fast corners' trees, so the report fails at one corner or overstates
       hold slack at the fast corner.
     - sign-off missed
     - Late and early latencies for the virtual clock. After the clock tree
       the flow sets them to the median tree latency measured at WC and at
       BC, and every later repair and the final report use them. The stated
       values of each block only steer placement and the repairs before the
       tree.
     - layout report check of ``make pnr-eb_quota`` and ``make
       pnr-eb_capture`` on RTL 406c540: the medians measured after the tree
       (92.23 and 47.15 ps, 145.78 and 73.67 ps) were used by the repair
       after the tree, global routing, detailed routing and the final
       report, passed. The check fails a layout of the earlier flow and a
       report in which a step used other values. Layout report check of
       ``make pnr`` on the present RTL, every block (small build 474.93 and
       273.83 ps), passed

Review of the registered inputs, W ready and tag write-back
===========================================================

Whole-block synthesis missed the clock on a path from a core's AW address
through the choice of lookup to the tag RAM, and the small build's layouts
missed setup on W ready and on inputs that took part in a decision in their
own cycle. The plan was changed so that a main core's W ready is a register
ANDed with the gather-line compare, or a second register for queued writes,
every other input is registered before any decision, the virtual clock takes
the measured tree latencies after the clock tree, and corrected tags are
written back. Two reviewers worked cases through the change.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-6
     - An AMO or store-conditional to the gather line arrives with AW and W
       together. The permission register is set and the line compare hits,
       so the operand beat is merged into the gather register as data and
       the R with the old value never comes.
     - data corruption and hang
     - The compare also requires AWATOP zero and AWLOCK clear on the
       arriving AW.
     - wready_gather_atomic on both builds with the port probe every cycle,
       against the reference model, passed; the port probe bound into every
       top-level run checks that W ready is never given to an atomic or
       exclusive AW on the compare alone
   * - SR-7
     - A corrected tag is queued for write-back, its way is freed and
       reallocated, and the late write-back puts the old tag over the new
       one, so a later copy of the line is not ordered behind it or a load
       misses its own open line.
     - data corruption
     - Allocations keep the tag RAM's write port. A write-back goes with no
       allocation or beside one in its set by way enable, and is dropped
       when its way was freed or allocated after the read. The error is
       recorded when the write-back is made or the word was overwritten.
     - sr7_reads_directed, sr7_alloc_directed and sr7_freed_directed in the
       store buffer's unit test, passed. sbuf_tag_writeback on both builds
       with target 8, target 9 and 12 flips, passed
   * - SR-8
     - The permission for cycle t is formed from the count reported at t-2.
       The core reaches its limit in t-1 and presents the next epoch's store
       in t, which the register and compare take into the closing epoch, so
       the pair rolls back at every replay and is fenced.
     - hang (healthy pair fenced)
     - A request that has just arrived is taken only when the registered
       count is at least 5 below the limit, since the count passes the
       control port registers and a core retires two instructions a cycle.
       A request that has stood at the port since that count was reported
       is taken while the count is below the limit.
     - wready_limit on both builds, with budgets 37 to 45 and lags of one
       and two cycles, and sbuf_marker_sweep with the marker at the limit on
       both builds, passed with no rollback of a healthy pair
   * - SR-9
     - With W ready as a register ANDed with the compare, a write whose line
       is not the gather line is never taken: a halted pair's presented
       beat, a device write, a queued atomic, and a checker a line behind.
     - hang
     - A checker's W ready is its register alone, set while its limit of
       its epoch is given and the skew FIFO holds main copies of that epoch
       for its next beats, whatever its count. A second register per core
       takes queued writes that need no compare, and W ready is the OR of
       the two terms.
     - wready_halt_drop and wready_held_first (device write and atomic) on
       both builds, passed. wready_checker_rate on both builds, passed: no
       wait in 1,803 to 1,880 beats a line behind per pair on the large
       build and 4,888 on the small build
   * - SR-10
     - A beat accepted in the cycle of a detection sits in a new input
       register and is pushed into the skew FIFO after the pair's FIFOs were
       emptied. The first replayed checker store meets it and mismatches,
       again at every replay.
     - hang (healthy pair fenced)
     - Every register that the input rule adds on a pair's path (the
       capture unit's AW and beat registers, the control port registers of
       markers and checkpoint words) carries the pair's discard count and
       drops a stale entry.
     - wready_detect_sweep on both builds, and sbuf_detect_sweep on both
       builds at every offset from a beat's arrival and from a new line's
       first accepted beat (-1 to 8), passed
   * - SR-11
     - With the lookup's turn loaded from registered demand, a pair that
       misses the turn waits two more cycles, and four pairs storing to new
       lines get 0.8 lookups per cycle.
     - target missed
     - Requests waiting in registers are served first under a registered
       select, and the turn for the arriving AW goes to a pair whose beat is
       taken in this cycle. Compares against held results and lookaheads are
       made a stage later, where they cancel the lookup.
     - the store buffer's unit test (192 new lines in 192 cycles), passed.
       release_lookup_rate with four pairs takes a new line in 0.997 of the
       owed cycles where one in every cycle is required (listed as a known
       failure)
