===================
Formal verification
===================

Five properties of the block are proved with SymbiYosys on the formal build
(``EB_FORMAL``, see Interface, Builds) and are checked again, as concurrent
assertions, in every top-level simulation of the large and the small build.
Each proof runs on the unit or group of units that holds the property. The
inputs that the cut leaves open are free, except where an assumption below
restricts them.

Proofs
======

``make formal`` runs the five proofs in parallel (``formal/run_formal.py``,
1,200 s at most each) and fails unless every one ends with PASS. A failed,
undecided or timed-out proof, or one that does not run, fails the target. The
reservation-return and drain-turn files also hold a cover run of the same
model, and such a file passes only if its proof passes and every cover
statement is reached within the cover depth. Four proofs are complete by
k-induction. The single-drain proof is bounded: its
induction, with the line-state invariants as aids, was still open after 10
minutes at depth 3, far past the budget of the target, so the proof is a
bounded model check of 14 cycles from reset. A cover run on the same model
reaches the first hand-over of a line to the drain at step 13 (a new line is
written one cycle after its allocation), so the depth covers a line from
allocation through commit or discard to its first hand-over. A second
hand-over of the same line, a free and a reuse lie beyond the depth and are
left to the simulation checker, whose planted double hand-over fires.

==================  ===================  ==============  =================================  ==========  ========
Property            Proof file           Unit            Method                             Result      Time
==================  ===================  ==============  =================================  ==========  ========
commit gate         commit_gate.sby      eb_epoch        k-induction, depth 4               PASS        13 s
single drain        drain_once.sby       eb_sbuf, cut    bounded model check, depth 14      PASS        487 s
reservation return  resv_return.sby      eb_quota        k-induction, depth 8;              PASS        22 s
                                                         cover, depth 12
drain turn          grant_turn.sby       eb_drain_dwrr   k-induction, depth 3;              PASS        18 s
                                                         cover, depth 14
firewall            fw_issue.sby         eb_drain        k-induction, depth 2               PASS        345 s
==================  ===================  ==============  =================================  ==========  ========

The times are those of one run of ``make formal``, with the five proofs in
parallel on 8 cores at a load average of about 55 from other jobs. The time of
a file with a cover run covers both of its tasks. On a machine at a load
average of 30 to 70 the single-drain check has taken up to 877 s and the
firewall proof up to 750 s, which is why the limit of each proof is 1,200 s.
Since the store buffer takes commit and discard from registers, the
single-drain proof has taken 396 s alone at a load average of about 25 and
1,911 s at a load average of about 40. On the rebuilt store buffer, with its bank writes cut,
it took 964 s alone at a load average of 15 to 40. With the line state's
epoch parity and the epoch rule above it took 109 s alone, and the
reservation-return file with the store buffer's registered permission 2.6 s.

The proofs read copies of the RTL in which ``$onehot(x)``, which the formal
front end lacks, is replaced by the exact expression
``(x != 0) && ((x & (x - 1)) == 0)``. The concurrent checks of the RTL itself
are compiled out for formal reads (``EB_FORMAL``).

Yosys takes only immediate assertions and a clocked ``assert property`` of one
expression, so each property module keeps its history in registers of its
own. The module is bound into the unit, reads internal state by hierarchical
name, and starts from a reset in the first cycle. Properties marked as
induction aids are invariants that make the proof inductive, and they are
proved along with it.

Commit gate
-----------

No write issues on the manager port before both streams of its epoch compared
equal. The proof covers the last step of that chain in ``eb_epoch``: epoch N
commits only if the compare unit has reported equal checkpoint signatures
for N since N last committed or the pair last rolled back, and only if it
reported no unmatched main-core record of N in the decision cycle. Lines of N
are released to the drain only by that commit, which the single-drain proof
shows, and device writes held by the I/O unit are not part of the proof.

The compare unit is cut. Its report of a pending record is an assumption: a
main-core record of epoch N counts as pending until the checker's record
matched it field by field (``eb_compare_pend`` counts it down only on an equal
match).

Single drain
------------

Every committed line drains exactly once, and a discarded line never drains.
The proof runs on the store buffer, ``eb_sbuf``, with a shadow state per line
(free, open, committed, handed over) driven by allocation, commit, discard,
hand-over to the drain and free. It asserts that a line is handed to the drain
only in the committed state, so neither an open, a discarded nor an already
drained line leaves, and that a line is freed only after it was handed over.
That the line then reaches the manager port in bounded time is the drain turn
property. The lines unit writes a new line one cycle after its allocation, and
a discard of the pair in that cycle drops it, so the shadow opens the line at
that write.

The proof keeps the line states, the drain order with its candidate queues,
and the pick, read and output queues of the store buffer. It cuts the lookup,
the gather registers, the banks, the fwd overlay and the atomic unit at the
signals they drive into the kept logic (allocation, bank writes, pins,
refused-set marks, bank grants and read data), which are then free apart from
the assumptions below. A free bank write leaves the written bit of each line
free as well, so the drain pick may find a committed line written or not. The
store buffer takes a write response from a register a cycle after the port,
and the shadow ends a hand-over at that register. That an allocation only takes a free line is the
lookup's own check (``AllocIntoFree`` in the RTL) and is asserted in
simulation (``AllocIntoFree_A``). Epoch numbers are assumed to follow the
epoch unit: a commit names the pair's oldest uncommitted epoch, a discard
leaves that epoch, and a new line belongs to it or to the next one, never to
the epoch that commits in the same cycle. The line state keeps only the
parity of an open line's epoch, so without this rule a free commit would
close a line of another epoch of the same parity.

Reservation return
------------------

Reserved lines are returned within the bound of Interface, Quota. The bound
depends on epoch closes, the drain and the manager port, so the proof covers
the quota unit's part of it, on ``eb_quota`` with two pairs
(``EB_FORMAL_PAIRS=2``).

A pair is starved while it holds fewer than its reserved lines and a write of
it waits refused with every way of its set held (set full, which includes a
full buffer). It stays starved until it allocates a line, holds its
reservation, has its uncommitted epochs discarded or becomes inactive. A
refusal by the set rule or by quota does not starve a pair. The store buffer
reports the refusal of a presented write to the quota unit as a level with its
reason (``refuse_i``, ``refuse_reason_i``), and both inputs are free in the
proof. The starved state and the allocation permission are both registered,
and the store buffer registers the permission again at its boundary. The
borrow permission is computed from the starved state of the next cycle, and
the store buffer takes no borrow grant in the cycle after a set-full refusal,
which covers a starvation that the refusal of that cycle starts. The proof
assumes allocations only where the store buffer's copy of the permission
allows, as the quota unit forms it from the same registers. The proof checks:

* while a pair is starved, no pair's borrowed count rises,
* while a pair is starved, every pair holding borrowed lines is asked to close
  its epoch (``reclaim_close_o``),
* while a pair is starved, a free or a discard that drops lines of a pair
  holding borrowed lines lowers its borrowed count.

A borrower that returns a line at least every G cycles therefore ends the
starvation, or holds no borrowed line, within B G cycles, where B is the sum
of the borrow limits. The three checks act only in starved states, so the
cover run shows that such states are reached. Its cover statement is a cycle
in which pair 0 has just become starved by a set-full refusal in the cycle
before while pair 1 holds a borrowed line, and it is reached at step 7 from
reset. The bound of the specification, with its three assumptions, is checked
in simulation (``ReservationReturned_A``).

Drain turn
----------

Every pair holding committed data is granted the manager port within the
bound of Interface, Manager port. The bound has two parts: the turns of the
other pairs, sum over q of (Q_q + L - 1), and the drain's line buffer and
pipeline, 12 L + 16. The proof covers the first part on the arbiter,
``eb_drain_dwrr``, with two pairs and every PAIR_WEIGHT: a pair that offers a
committed line is picked, or starts a device write, within
Q_q + L - 1 + 1 cycles in which the arbiter can pick. Cycles in which the
line buffer has no room, or in which the store buffer does not take an
offered pick, are not counted. That the room returns within the second part
is checked in simulation (``PickedWithinBound_A``), which counts the whole
bound as the specification states it.

The specification suspends the bound while a pair is starved. The drain
favours the pairs that hold borrowed lines only while a pair is starved, so the
proof restarts the count of a waiting pair in every cycle in which the arbiter
favours a pair (``favour_q`` not zero), and in no other cycle. The bound is
therefore claimed as Interface, Manager port states it. That every deficit
stays within its turn is proved along with it as an induction aid: a pair off
its turn holds less than a line of deficit, and no pair holds more than its
quantum and a line. The arbiter keeps this because it clears the deficit of a
pair whose turn favour takes. On a copy with the earlier arbiter, which
cleared the deficit of the turn holder only when the holder had no request,
the proof fails that aid at step 3 from reset, and a bounded check of the
bound alone fails at step 14.

The cover run reaches a wait one below the bound at step 10. A cover of a wait
equal to the bound was still unreached at step 23 when that run was stopped.

Firewall
--------

No access outside a pair's firewall regions issues. On ``eb_drain`` with two
pairs, every AW and AR that the manager port presents has an address whose
page lies in the lowest-numbered enabled region that holds it, with the allow
bit set for the domain of the pair named in the ID. The reference is written
from Registers, Firewall registers, independently of the drain's region
compare. The proof compares against one page and one pair that are free but
fixed for the run (its initial state), so it holds for every page and pair
without a copy of the rule per queue entry.

Assumptions
===========

=====================  ========================================================================
Proof                  Assumption
=====================  ========================================================================
every proof            reset is asserted in the first cycle
commit gate            the compare unit reports an epoch as pending while one of its main-core
                       records has no equal checker record (compare unit cut)
single drain           the cut lookup allocates only a free line that is not being written, for a
                       pair of the build, and reports the same allocation to the drain order
single drain           the cut banks grant only the drain read that was asked for
single drain           the drain picks only a pair that offers a line, and a line is freed by the
                       drain only after it was handed over, one free per cycle
single drain           no error injection is armed
reservation return     configuration and the set of active pairs do not change
reservation return     the store buffer allocates only where permitted, for at most two open
                       epochs of a pair, and frees only committed lines (its refusals are
                       free)
drain turn             configuration does not change
drain turn             an offered line keeps its span until picked, a device write keeps its
                       request until started, and both fit in one line (store buffer, I/O unit)
drain turn             a pick that the store buffer did not take is offered again
firewall               the region table and the pair domains do not change (they are locked
                       after setup)
firewall               lines come from the pairs of the build
=====================  ========================================================================

The manager's response latency is free in every proof, because none of the
proved parts depends on it. It enters the return bound of Interface, Quota,
which is checked in simulation with the latency seen in the run.

Simulation checker
==================

``dv/sva/eb_props_sva.sv`` holds the same five properties as concurrent
assertions. Its modules are bound into the units in both file lists of the
top-level testbench, so they run in every top-level test of ``make test``.
The simulation versions check the whole build, with four pairs on the large
build, at the full sizes and with every PAIR_WEIGHT. The checker keeps the line
shadow as bit vectors with one mask of open lines per pair and epoch, so a
commit or a discard costs no walk over the lines. With it, sameline on the
small build took 11.2 s of processor time against 11.8 s without it (one run
each, on the shared machine).

=================================  ===========  ==============================================
Assertion                          Bound into   Checks
=================================  ===========  ==============================================
``CommitAfterEqual_A``             eb_epoch     commit only after equal signatures of the epoch
``CommitNothingPending_A``         eb_epoch     commit with no unmatched record of the epoch
``DrainAfterCommitOnce_A``         eb_sbuf      hand-over only of a committed line, once
``FreeAfterDrain_A``               eb_sbuf      free only of a line that was handed over
``AllocIntoFree_A``                eb_sbuf      allocation only of a free line
``ReservationReturned_A``          eb_top       the return bound of Interface, Quota
``PickedWithinBound_A``            eb_top       the turn bound of Interface, Manager port
``WriteInRegion_A``                eb_drain     AW first offered inside the pair's regions, as
                                                the firewall stood two cycles before
``ReadInRegion_A``                 eb_drain     AR first offered inside the pair's regions, as
                                                the firewall stood two cycles before
=================================  ===========  ==============================================

``ReservationReturned_A`` takes the write response latency L_B as the longest
seen so far in the run, and T_S and B from the pairs with PAIR_BORROW.borrow_en
set. A starved interval in which the manager holds AW or W ready low breaks
the first assumption of the bound and is not checked. The top-level tests
``starve`` and ``reclaim_bound`` (large build) reach starvation with borrowed
lines. The borrowers fill the sets while the manager holds every write, and
the owners' first stores meet a full set once the manager has been released.
``PickedWithinBound_A`` is not counted while a pair is starved, where the
specification suspends the turn bound.

Planted faults
==============

``formal/planted.tsv`` lists one deliberate fault per property. They are test
bugs, never part of the design. ``make planted`` (``formal/plant.py``) copies
the RTL, plants each fault into the copy and runs the named top-level test on
it. A row passes only when the test fails on the row's assertion.

=====  ===================  ============================================  =======================
Row    File                 Fault                                         Result
=====  ===================  ============================================  =======================
P1     eb_epoch.sv          commit without the equal signature            fired in smoke, small
P2     eb_sbuf_lines.sv     a picked line stays committed (drains twice)  fired in smoke, small
P3     eb_sbuf_order.sv     only pair 0 offers lines to the drain         fired in starve, large
P4     eb_drain_dwrr.sv     the turn holder keeps the port                fired in uc4_drain, large
P5     eb_drain.sv          address bit 39 flipped at issue               fired in smoke, small
=====  ===================  ============================================  =======================

With P3 planted, pair 0 stays starved with 17 borrowed lines held, and the
assertion fails 9,474 cycles into the starvation against its bound of 9,472.
No write response had been seen in that run, so L_B counted as 0.

Two planted faults were also run against the proofs, on a copy of the sources.
The turn holder fault fails one of the drain turn proof's invariants at step 2
from reset. The commit gate fault leaves the commit-gate proof undecided: the
base case holds to depth 4 and the induction step fails on
``commit_after_equal``, so the target fails but the proof shows no trace from
reset.
