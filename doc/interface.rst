=========
Interface
=========

Ebony-DCLS sits between up to four lockstep pairs of RV64 cores and the
system. Core 2p of the block is the main core of pair p and core 2p+1 is its
checker. Every store of a pair is held in a shared store buffer until the epoch
that made it has been compared and committed. A detected error discards the
pair's uncommitted state, restores the last committed checkpoint to both cores
and replays the epoch. The block has one clock (``clk_i``, 480 MHz) and one
active-low asynchronous reset (``rst_ni``). All timing in this document is in
cycles of ``clk_i``.

Signal and type names are those of the package ``eb_pkg`` and the top-level
module ``eb_top``. Every figure that a test checks is given once, in the
section where it applies.

Builds
======

==============================  ==============  ==============
Parameter                       Large           Small
==============================  ==============  ==============
Pairs (``NumPairs``)            4               1
Store buffer                    256 sets x 4    64 sets x 4
Lines of 64 bytes               1,024           256
Reserved lines per pair         128             128
Shared pool                     512             128
Address / data width            40 / 128 bits   40 / 128 bits
Write skew (``SkewDepth``)      32 beats        32 beats
Read replication per pair       128 beats       128 beats
Checkpoint (``CkptWords``)      80 words        80 words
Manager reads / writes          32 / 32         32 / 32
==============================  ==============  ==============

The formal build (``EB_FORMAL``) has one pair, 4 sets, a skew of 4 beats, a
replication depth of 8 beats and a checkpoint of 4 words.

Top-level ports
===============

==============  =====  =============================  ===========================================
Port            Dir    Type                           Function
==============  =====  =============================  ===========================================
``clk_i``       in     logic                          clock
``rst_ni``      in     logic                          asynchronous reset, active low
``core_req_i``  in     ``core_req_t [NumCores]``      AXI4 subordinate requests, one per core
``core_rsp_o``  out    ``core_rsp_t [NumCores]``      AXI4 subordinate responses
``ctrl_i``      in     ``ctrl_in_t [NumCores]``       control port, core to block
``ctrl_o``      out    ``ctrl_out_t [NumCores]``      control port, block to core
``mgr_req_o``   out    ``mgr_req_t``                  AXI4 manager requests
``mgr_rsp_i``   in     ``mgr_rsp_t``                  AXI4 manager responses
``apb_req_i``   in     ``apb_req_t``                  APB4 register requests
``apb_rsp_o``   out    ``apb_rsp_t``                  APB4 register responses
``irq_i``       in     ``logic [64]``                 wired interrupt inputs, rising edge
``nmi_o``       out    ``logic [NumPairs]``           non-maskable interrupt per pair
``fault_no``    out    logic                          fatal fault, active low
==============  =====  =============================  ===========================================

Every input is sampled on the rising edge of ``clk_i``. All AXI channels
transfer when valid and ready are both high. A valid never waits for ready,
and payload stays stable until it is accepted.

Port timing
-----------

Every output of the block is driven from a register, so a core, the system
interconnect or the register bus can take it late in the cycle. The one
exception is a core's W ``ready``, which is the OR of two terms:

* a permission register ANDed with a compare of the write's AW against the
  store buffer port of the pair (the line and epoch that the port shows from
  its registers), with ``user`` (AWATOP) zero and ``lock`` clear,
* a take register, set for a queued write that needs no compare.

The compare uses the queued AW when one is queued, so it is then between
registers, and the arriving AW otherwise. A write-through L1 presents each
store's AW and W together after the previous store retires, and a refused
write must not retire, so W ``ready`` cannot wait a cycle for the AW without
halving the store rate. A write to the port's line lies in a page that was
classified when the line was taken, so the compare alone stands for the
arriving write. An atomic or exclusive write never matches, because its
operand must reach the I/O unit and not the gather register.

Both registers are formed from the values of the next cycle. The permission
register of a main core is set when, in the next cycle, the core may retire
(see Acceptance), the skew FIFO and the write tracker have room after any
beat of this cycle, the store buffer port is ready, the pair is not halted and
no fence clear is written, no store is held for the front of its epoch, and
the head write is not one already classified as a device write, atomic or
refused write. The take register is set for a queued head write that stays
at the head: every write of a halted pair (dropped and answered), a refused
write, a device write while the hold queue has room, and an atomic or
exclusive write that the I/O unit can take, with its store buffer line when
it writes one. A checker has no compare. Its W ``ready`` is its registers
alone (see Checker).

The class, region and error checks of an arriving request, and the
combinational outputs of other units, stay off W ``ready``. That compare is
the only path from an input to an output of the same cycle:

==================  =====================================================  ==========================================
Output              Inputs of the same cycle                               Reason
==================  =====================================================  ==========================================
W ``ready``         the same core's AW ``valid``, ``addr`` (bits 39:6),    the first beat of a store is accepted in
                    ``user`` and ``lock``                                  the cycle of its AW (see Acceptance)
==================  =====================================================  ==========================================

No input of the control port, the manager port, the APB port or ``irq_i``
reaches an output in the same cycle. W ``ready`` does not depend on W
``valid``, on the W beat or on another core's inputs. The first beat of a
write to the port's line whose size or burst is refused is therefore accepted
in the cycle of its AW like a good one, and it is then dropped. The ready
registers leave reset in time to accept in the first cycle after the release
(see Reset).

Inputs are registered before they take part in a decision. An AR is
classified from its queue register, and a queued AW from its queue register
into a verdict register, which is used from its second cycle at the head. An
arriving AW asks the store buffer for its line only when its page is the page
of the core's previous AW or the page after it, whose verdicts are held in
registers. A checker's write
beat waits one cycle in a register before it is compared, and that register
carries the pair's discard count.

The ports are timed as if the flops outside the block sat on the same
balanced clock tree as the block's own, as they do in the SoC. A virtual clock
launches the inputs and captures the outputs with delays of 600 ps (maximum)
and 50 ps (minimum) at 480 MHz. Its latency is the block's clock insertion
delay, stated per block with a late value for the slow corner and an early
value for the fast corner. ``make ports`` checks the whole block for paths
outside the table above and for outputs that are not driven from a register
through buffers and inverters alone.

Core port
=========

Each core has an AXI4 subordinate with 128-bit data, 40-bit addresses and
4-bit IDs. It carries loads, stores, atomics and device accesses.

Channels
--------

==========  =============  ==========================================================
Channel     Type           Fields used
==========  =============  ==========================================================
AW          ``core_aw_t``  id, addr, len, size, burst, lock, cache, prot, user (AWATOP)
W           ``axi_w_t``    data, strb, last
B           ``core_b_t``   id, resp
AR          ``core_ar_t``  id, addr, len, size, burst, lock, cache, prot
R           ``core_r_t``   id, data, resp, last
==========  =============  ==========================================================

``cache`` and ``prot`` are carried and compared but do not change the
behaviour of the block.

Classification
--------------

A request is classified by the region table of the firewall registers. The
lowest-numbered enabled region whose pages hold the address decides.

=========================================  ===================  =====================================
Condition                                  Class                Path
=========================================  ===================  =====================================
no enabled region holds the address        refused              DECERR, nothing enters
region found, allow bit of domain clear    refused              SLVERR, nothing enters
AWATOP nonzero or ``lock`` set, shared     ``ClsAtomShared``    I/O unit, once over committed state
AWATOP nonzero or ``lock`` set, private    ``ClsAtomPriv``      I/O unit, inside the epoch
region attribute device                    ``ClsDevice``        I/O unit
otherwise                                  ``ClsCache``         store buffer (writes), fwd (reads)
=========================================  ===================  =====================================

An atomic in a device region is classified as an atomic. The domain is the
pair's PAIR_CTRL.domain, stamped by the block and never taken from the core.

Bursts and response codes
-------------------------

A request is accepted as a whole only if it has the following shape:

* burst INCR or WRAP,
* at most 4 beats (len 0 to 3),
* beats of 16 bytes, except that a single beat can be narrower,
* every byte inside one 64-byte line (a WRAP burst must have 2 or 4 beats of
  16 bytes, aligned to its size),
* an exclusive access (``lock`` set) or atomic of one beat.

Any other request gets SLVERR and enters nothing. The block accepts every
beat of a refused write before it answers B.

==========  ==============================================================================
Response    Meaning
==========  ==============================================================================
OKAY        normal completion, also every answer given while the core is halted
EXOKAY      store-conditional that succeeded, or a load-reserved whose reservation is set
SLVERR      burst shape refused, firewall refused, or an error response of the manager port
            to a device access or to a read that missed the buffer
DECERR      address in no enabled region
==========  ==============================================================================

A store-conditional that fails gets OKAY and writes nothing. Every refusal
and every error response also writes an error record (see Errors).

IDs and order
-------------

IDs are returned unchanged. The block answers a core's reads in the order it
accepted them and its writes in the order it accepted them, whatever their
IDs. There is no order between the R and B channels of one core. The data
that a read returns is given under Memory view.

Atomics and exclusive accesses
------------------------------

Atomics are AXI5 atomic transactions with AWATOP in ``aw.user``. An atomic is
one AW and one W beat. An atomic that returns a value (AtomicLoad, AtomicSwap,
AtomicCompare) returns the old value on R with the ID of the AW, and every
atomic also gets a B. A load-reserved is an AR with ``lock`` set, and a
store-conditional an AW with ``lock`` set. An atomic or exclusive access
serializes its pair: the main core's later requests wait until its write is in
the buffer (for a shared atomic, until its committed line is written).

A write with ``lock`` set and more than one beat is refused with SLVERR (see
Bursts and response codes). It is not a store-conditional, never reaches the
I/O unit and leaves the reservation as it was.

Acceptance
----------

The main core's write beats, device accesses and atomics are accepted only
while the core's retired count is below its epoch limit, the pair is active
and not halted. A write beat is offered to the store buffer only under the
same condition, so a line is never allocated for a beat that a marker then
moves into the next epoch. Cacheable reads are not gated by the limit. The
block decides this permission from the count that the core reported two
cycles earlier, because the count passes the control port registers first. A
request that has stood at the port since that report finds the count
unchanged (K2). A request that has just arrived is taken at once only when
that count is at least 5 below the limit, since the core can retire two
instructions in each of the two cycles in between. The last four instructions
of an epoch, a request in the first cycle after a new limit and a request that
must be the first instruction of its epoch (see below) therefore wait two
cycles after they arrive, until the count reported in their first cycle at the
port has reached the block.

A write beat whose line and epoch are those of the store buffer port is
accepted in the cycle it is presented, also in the cycle its AW arrives,
whatever the page of the AW. A write to another line first asks the store
buffer for its line (see Store buffer write port). An arriving AW asks in the
cycle it arrives when it lies in the 4 KB page of the core's previous AW or in
the page after it, and two cycles later otherwise. The first beat is accepted
one cycle after the request when a held lookahead result serves it, and three
or four cycles after the request when it waits for a lookup (see Store buffer
lookup), which serves one new line per cycle for all pairs. The first beat of a main core's device
write, atomic or refused write (other than one to the port's line) is taken
from registered state, three cycles after its AW at the earliest, because the
verdict of a queued AW is registered. A read is accepted only while the core's
outstanding R beats (accepted reads whose last beat has not been returned),
including its own, stay at or below 64. The checker's requests that are not
refused, device writes and atomics among them, are accepted when they can be
compared with the main core's (see Checker).

An AW or AR is classified when it reaches the head of its queue. A change of
the region table or of the domain applies to every request classified from
the second cycle after the register write on. A refused request writes its
error record when it is answered, and a request answered by a halt writes
none. Note that a write to the store buffer port's line is taken by the
compare alone, so a change of the table does not apply to the line that the
pair's gather register already holds.

Three kinds of main-core request must be the first instruction of their epoch:
a device read, a shared atomic (including a shared load-reserved and
store-conditional), and the first cacheable store after a device write that
the same epoch accepted. Such a request is offered to the I/O unit or the
store buffer only while the main core stands at the first instruction of its
epoch, that is, while its retired count equals the start count of its epoch
and is below its limit. Otherwise the block holds the request and closes the
epoch in front of it (see Closes). The request is never taken by the epoch
that is closing, not even in the cycle in which the close is requested.
Private atomics, device writes and other stores are not held.

Checker
-------

The checker's requests never reach the store buffer or the manager port. Each
checker write beat is compared with the oldest main-core beat in the skew FIFO
(address, data, strobes, attributes and epoch), and each checker read request
with the oldest main-core read record (ID, address and attributes, not the
epoch). For requests that are not refused, the checker gets exactly the R
beats and B responses that the main core got, in the same order, R beats of
read k only after its read request k compared equal and B of write k only
after its write k compared equal. The R beat of an atomic that returns a value
follows the rule of its write. A refused request of either core is answered at
its own port and is not compared, so the checker's answer to it can come
before the main core presents the request.

A checker write beat is accepted while the skew FIFO holds the main core's
copy of it beyond the beats already accepted, and while the write's AW is
queued or can be accepted, so the checker keeps one store a cycle after the
main core moves to another line. Only copies of the checker's own epoch count,
and the checker's limit of that epoch must have been given. The checker's count
therefore plays no part, and the rate holds up to its limit and in the cycles
after a limit write. A beat that the permission of the cycle before allowed is
counted as taken, so after a cycle with no beat the beat that meets the last
copy of an epoch can wait one cycle. A checker must therefore present a write's
AW no later than its first W beat, as every core model does. The beat waits one cycle in
a register and is then compared, or dropped when it was refused or taken
during a halt. A beat that is still in the register when the pair is
discarded never reaches compare, and it is answered like a beat taken during
the halt that follows.

The compare stalls while a request, response or checkpoint word of one core
waits for its counterpart from the other core: a main-core beat or read record
that the checker has not matched, a checker request with nothing to compare
with, an R beat or B response the checker has not taken, or one core ahead in
the checkpoint stream. A checker write waits in each cycle that follows one in
which its W beat was presented and not accepted, or its AW was queued with no
beat accepted, and then until its accepted beat is compared. A cycle in which
only the checker waits, for a main core whose presented request waits for the
block (a write beat for a line, a read for fwd or the manager port, a device
access or atomic at the I/O unit), is not a stall, and neither is a cycle in
which the pair is halted. A cycle in which any main-core beat, read record, R
beat, B response or checkpoint word waits for the checker is a stall whatever
the main core waits for, because the block's own wait can depend on the
checker (a line that frees only after the checker ends its epoch). So is a
cycle in which either core is ahead in the checkpoint stream: the main
core's stream waits for no request, and a checker that has ended an epoch
that its main core has not keeps that epoch from closing in front of the main
core's request (see Early ends). The
compare times out (ErrTimeout) after PAIR_TIMEOUT stall cycles with no request
compared, response taken or checkpoint word paired in between. A write that
waits for a line, however long the manager holds the drain, therefore never
times out its pair.

Control port
============

The control port is the block's own. ``ctrl_in_t`` runs from core to block and
``ctrl_out_t`` from block to core. Every signal is sampled on the rising edge
and driven from a register.

Every input of the port is registered once per core (eb_ctrl_in) before it
takes part in a compare or decision, so the block acts on ``retired``,
``marker``, the checkpoint words and ``halt_ack`` one cycle after the core
sends them. Each registered marker and checkpoint word carries the pair's
discard count. One taken in the cycle of a detection, or in the discard cycle
that follows, is dropped, so it cannot end an epoch or start a stream of the
replay. The checkpoint store counts a word taken under the current
``ckpt_ready`` before it forms the next one, so ``ckpt_ready`` falls a cycle
early when the 80th word of a stream may be on its way.

Signals
-------

===================  ====  ======  ===============================================================
Signal               Dir   Width   Meaning
===================  ====  ======  ===============================================================
``retired``          in    64      instructions retired, continued from the restored count
``marker``           in    1       one-cycle pulse, the core ended its epoch at ``retired``
``ckpt_valid``       in    1       checkpoint word valid
``ckpt_data``        in    64      checkpoint word, 80 words per epoch in a fixed order
``halt_ack``         in    1       level, the core has stopped after ``halt``
``limit``            out   64      the core may retire while ``retired`` is below it
``close_req``        out   1       level, a close is requested (WFI ends the epoch)
``ckpt_ready``       out   1       checkpoint word accepted when valid and ready
``restore_valid``    out   1       restore word valid, taken every cycle, no ready
``restore_data``     out   64      restore word
``halt``             out   1       level, stop retiring and presenting requests
``restart``          out   1       one-cycle pulse, resume from the restored state
``irq_valid``        out   1       one-cycle pulse, an interrupt is delivered
``irq_id``           out   6       interrupt input number
``irq_count``        out   64      count at which the interrupt is taken
===================  ====  ======  ===============================================================

``retired`` starts at 0 after reset. After a restart it continues from the
count of the restored checkpoint, which the checkpoint carries. ``limit`` of the main core and of the checker
can differ for a few cycles after a close (see Epochs).

Core contract
-------------

A core attached to the block, and every core model of the testbench, keeps
these rules. A core that ends its epoch away from its limit without a close
request or before a new limit (K4), or retires past its limit (K3), is
detected as an upset (see Early ends). Any other violation is not detected by
the block and can fence a healthy pair.

====  ===========================================================================================
Rule  Requirement
====  ===========================================================================================
K1    Requests are presented in program order and only for instructions that will retire, so
      the request sequence depends on the architectural execution alone and never on response
      timing. A request is presented only after the previous request of the core was accepted
      (its AR, or the last W beat of a write). Reads may be outstanding while later requests
      are presented. A read is presented only for an instruction below ``limit`` and less
      than 8 instructions ahead of ``retired``. A close with the margin takes its count up to
      four cycles before the new limit applies, and a core retires at most two instructions
      a cycle (K3), so every read that it finds presented lies below the new limit. One that
      was presented before a close in front lowered the limit stays presented (K4).
K2    Stores, device accesses and atomics are presented only when they are the oldest
      unretired instruction. A store retires in the cycle its last W beat is accepted. A
      load, AMO, load-reserved or store-conditional retires when its response arrives.
K3    ``retired`` is reported every cycle and grows by at most 2 per cycle. It never passes
      ``limit``.
K4    The core ends its epoch when ``retired`` equals ``limit``, or earlier when it waits in
      WFI while ``close_req`` is high. It pulses ``marker`` and then sends its 80 checkpoint
      words (the state after its last retired instruction, taken as a snapshot) under
      ``ckpt_valid`` and ``ckpt_ready``. It retires nothing until ``limit`` is above
      ``retired`` again, and it ignores ``limit`` in the cycle of its marker and in the
      cycle after it, which still show the limit of the ended epoch. A request that was already presented stays
      presented and belongs to the next epoch.
K5    A checkpoint stream is not interrupted. The next marker is sent only after the
      previous stream was accepted in full.
K6    On ``halt`` the core stops retiring and presents no new request, and raises
      ``halt_ack`` within 8 cycles without waiting for the responses it is owed. A request
      (AW, W beat or AR) that was already presented stays presented until it is accepted,
      as AXI requires, and the block accepts and drops it. The remaining W beats of a write
      whose AW or first W beat was accepted are still sent, also after ``halt_ack``, and are
      dropped in the same way. The core keeps ``r_ready`` and ``b_ready`` high and sinks
      the owed responses as they arrive. Their data is undefined and is never used.
K7    Before restart both cores invalidate their L1 data caches, drop every line fill that
      was outstanding at halt, and drop a delivered interrupt that they have not taken. This
      is done within the restore (at most 80 cycles after ``halt_ack``).
K8    The core keeps ``r_ready`` and ``b_ready`` high while it runs, so responses are never
      held back by the core.
K9    The core takes the 80 words of ``restore_data`` in consecutive cycles, one word each
      cycle while ``restore_valid`` is high, and resumes at ``restart`` from the restored
      state with ``retired`` set to the restored count. A ``restart`` that follows a halt
      with no restore words (a detection before the first commit) resumes from the core's
      current state, which is its reset state with ``retired`` at 0.
K10   A delivered interrupt (``irq_valid`` with ``irq_id`` and ``irq_count``) is made pending
      when ``retired`` reaches ``irq_count``, before the instruction at that count is
      presented or retired. When ``retired`` equals ``limit`` at that count, the core sends
      its marker first and takes the interrupt as the first event of the next epoch.
K11   Both cores meet the same WFI at the same count, so an early end at WFI is taken by
      both.
K12   The core holds at most one delivered interrupt that it has not taken. The block
      delivers the next one only after both cores have passed the count of the previous one.
====  ===========================================================================================

K7 is needed because the L1 data caches are write-through. A discarded store
has already updated both L1s, and a fill answered during halt carries
undefined data. Without the invalidation a replay reads the discarded value
from its own L1, both cores agree, and the wrong result commits. If the main
core was ahead, the two L1s differ, the replayed read requests differ, and a
healthy pair is fenced. The testbench core models therefore include a
write-through L1 data cache that follows K7.

Epoch cycle
-----------

The normal cycle of one epoch, seen at the control port of one core:

1. The block raises ``limit`` at the core's marker for the previous epoch,
   while a checkpoint buffer of that core is free.
2. The core retires up to ``limit``. Writes, device accesses and atomics are
   accepted only below it.
3. The core pulses ``marker`` with ``retired`` equal to ``limit`` (or at WFI
   with ``close_req`` high) and streams 80 words at up to one word per cycle.
   ``ckpt_ready`` is high while a buffer is free, so the stream normally
   overlaps the next epoch.
4. The epoch commits when the conditions under Epochs hold. Nothing is shown
   to the core at commit.

After reset the limit of both cores is 0, so each core first sends the
checkpoint of its reset state, which becomes the first committed checkpoint.
This first epoch holds no instruction. The block raises the limit above 0 only
when it has committed, so the first epoch of instructions never overlaps the
stream of the reset checkpoint and there is always a committed checkpoint to
restore. The same holds after fence_clear.

A detection before the first commit (a signature or marker mismatch of the
reset checkpoints, an uncorrectable word in them, or a compare timeout) has no
checkpoint to restore. Both cores have retired nothing and still hold their
reset state. The block halts the pair, discards both streams, and once both
cores have acknowledged the halt it pulses ``restart`` with no restore words
and a limit of 0, so the cores send the reset checkpoint again. The first
detection counts as the failure of the first run and each later one as a
failed replay, so the fourth detection in a row fences the pair with a fence
record, as in any other epoch. The restart comes within 100 cycles of
detection like every other.

Halt, restore and restart
-------------------------

======================================================  ========================
Step                                                    Cycles after detection
======================================================  ========================
``halt`` asserted, uncommitted state dropped            1
first answer to an outstanding request (OKAY)           4 at most
``halt_ack`` of both cores                              12 at most
first ``restore_valid`` word at both cores              15 at most
last answer to an outstanding request                   68 at most
last of 80 restore words                                94 at most
``restart`` pulse, ``halt`` deasserted                  100 at most
======================================================  ========================

The first-answer bound counts requests whose last beat was taken before the
halt. A write whose beats are still presented is answered after its last
beat, within the 68-cycle bound.

The block answers every outstanding request of both cores with OKAY and
undefined data, one R beat per cycle and one B per cycle on each core,
starting within 4 cycles of halt. It accepts and drops any request still
presented. The cores acknowledge without waiting for these answers, and the
restore runs in parallel with them. With at most 64 outstanding R beats per
core (see Acceptance) the answers end by cycle 68, before the last restore
word. Restart
comes when the restore is done and both cores have been answered in full,
within 100 cycles of detection. The cores restart with the limit of the
oldest discarded epoch, and epochs are numbered again from the committed
epoch plus one.

A halt whose ``halt_ack`` does not arrive from both cores within 64 cycles
fences the pair.

Answers that the block's own units still hold for requests from before the
halt are dropped inside the block. fwd drops the pair's reads in flight, and
the I/O unit drops its head and its queued answers (see I/O unit), so after a
restart or a fence clear a core gets answers only to the requests it
presented since.

Interrupt delivery
------------------

The block pulses ``irq_valid`` to both cores of a pair in the same cycle with
the same ``irq_id`` and ``irq_count``. ``irq_count`` is at or above the
``retired`` of both cores when it is sent. After a restart the block delivers
the logged interrupt that the restored checkpoint has not taken again, with the
``restart`` pulse itself, and its count is then at or above the restored
count (see Interrupts). A core keeps a delivery that comes with ``restart``.

A core takes a delivered interrupt in the first cycle in which its
``retired`` equals ``irq_count``. It takes it inside its current epoch when its
``limit`` is above the count in that cycle, and otherwise after its marker, as
the first event of the next epoch (K10). A count that the core passes within
one cycle is taken inside the epoch.

Epochs
======

Each core's epoch number (4 bits, wrapping) counts the markers that core has
sent since reset or since the last restore. A pair has at most two
uncommitted epochs, one closing and one open.

Closes
------

An epoch ends at its limit. The block lowers the limit when one of these
triggers occurs.

=============================================  ===============================================
Trigger                                        New limit
=============================================  ===============================================
instruction budget (PAIR_BUDGET)               start count + budget (the normal end)
refused allocation of a presented write        main core's count (in front of the write)
device read or shared atomic presented         main core's count (in front of the access)
device write accepted                          max(main, checker count) + 16
shared atomic or SC that writes                main core's count + 1 (behind the access)
first ordinary store after a device write      main core's count (in front of the store)
watermark                                      max(main, checker count) + 16
reclaim request from a line owner              max(main, checker count) + 16
pending interrupt                              max(main, checker count) + 16
WFI with a close requested                     the count at the WFI
=============================================  ===============================================

The margin of 16 instructions is ``CloseMargin``. A limit is never raised by a
close and the end of an epoch is never brought forward while its predecessor
is still closing. A close in front can also wait for an interrupt (rule Q6).

A close in front is requested for as long as the held request waits away from
the first instruction of its epoch (see Acceptance). The core then ends the
epoch at its current count, the held request is offered once the next limit
lets the core retire again, and it becomes the first instruction of the new
epoch. A request that already stands at the first instruction of its epoch
requests no close.

Early ends
----------

A marker below the limit is taken as an early end at WFI when all of these
hold:

* it is the first marker of the oldest open epoch,
* ``close_req`` was high in the cycle before the marker,
* the ``retired`` of the partner is not above the marker's count, or the
  partner sends its marker in the same cycle.

The marker's count then becomes the end of the epoch and the partner's limit,
so both cores end the epoch at the same count (K11), and the epoch commits
under the rules below.

Any other marker away from the core's limit is the result of an upset. The
limits are kept, so the partner ends the epoch at its own limit and the epoch
never commits. The pair rolls back at the first of these detections:

* a write of the core that ended early reaches the compare unit stamped with
  the next epoch while the partner's copy carries the ended one
  (``ErrMmEpoch``),
* the second marker of the epoch arrives with another count
  (``ErrMmMarker``),
* the stall timeout (``ErrTimeout``), when a write of the core that ended
  early waits for a line and its partner waits for that write's copy, or when
  the checker ended early and a request of the main core waits for a close in
  front that cannot come (a refused write, a device read or shared atomic, the
  first store after a device write). The checker is then ahead in the
  checkpoint stream, which no wait of the main core excuses (see Checker).

A core that has not sent the marker of the oldest open epoch and whose
``retired`` is above its ``limit`` can no longer end that epoch. The block
detects it in the cycle after the one in which the count is seen, and the pair
rolls back with a marker mismatch (``ErrMmMarker``). The cycle of a
``restart`` pulse and the cycle after it are not checked, because the count of
the restored checkpoint is taken then. A marker from a core that has not been
given a new limit since its previous marker is detected in its own cycle, also
as a marker mismatch.

Commit
------

Epoch N of pair p commits, as a one-cycle event, when all of these hold:

* both markers for N have arrived with equal counts,
* the two checkpoint signatures (CRC-64) of N are equal,
* every main-core record stamped N (write beats and reads) has been matched
  by the checker,
* the gather register and every flush of a line of N are written,
* both checkpoints of N are written,
* no line lock of another pair's shared atomic defers it,
* every device write released by an earlier epoch has its B response when N
  holds an ordinary store that follows that device write.

A commit makes the pair's N lines committed and visible to every pair, swaps
the checkpoint buffers, releases N's device writes, and drops the I/O and
interrupt log entries that N's checkpoint contains. A detection in the commit
cycle or later rolls back to the new checkpoint.

Rollback, retries and fence
---------------------------

A compare mismatch, a compare timeout, a checkpoint signature or marker
mismatch, a count above the limit or an uncorrectable error in state that
rollback discards starts a rollback. Every uncommitted epoch of the pair is
discarded at once, closing or open: its
lines, its held device writes, both compare FIFOs, its gather register and
its flushes in flight. Its fwd reads in flight are marked stale and their data
is dropped. Accesses already issued by the I/O unit complete and are logged.

Three failed replays of the same epoch in a row fence the pair. So do a halt
not acknowledged in 64 cycles and an uncorrectable error in committed state
(a checkpoint, a committed line, the I/O log). A fenced pair keeps its cores
halted, drops its uncommitted state, still drains its committed lines, and
raises a fence record. It counts as inactive for the set rule and for quota.
Writing PAIR_CTRL.fence_clear after the cores are reset starts the pair as
after reset.

fence_clear acts on a fenced pair only, in the cycle after the access phase of
its write. Neither core port of the pair accepts a transfer in that cycle, and
every answer still owed to either core is dropped there, together with the
requests that the halt accepted and had not yet answered. A core therefore
never gets an R or B beat for a request that it presented before the clear.
The cores must be held in reset when fence_clear is written, because the
answers of the halt stop at the clear. A core may present a request in the
first cycle after it.

Device accesses, atomics and interrupts
=======================================

Device reads and shared atomics
-------------------------------

=====  ========================================================================================
Rule   Behaviour
=====  ========================================================================================
I1     A device read or shared atomic closes the epoch in front of it and issues only after
       that commit, after the checker's copy has compared equal, and after the pair's earlier
       device writes have their B responses.
I2     It also waits until every line that the pair committed before it has been freed, so a
       doorbell never overtakes the data it announces.
I3     Once issued it is never dropped. Its result is logged with the count of the access, and
       a replay that reaches a log entry still waiting for data waits for it.
I4     A replay that reaches a logged access returns the logged data and response and does not
       issue it again. The entry is dropped when the epoch that contains the access commits.
I5     Each device read or shared atomic opens an epoch, so the log needs one entry per
       uncommitted epoch of the pair.
=====  ========================================================================================

Device writes
-------------

=====  ========================================================================================
Rule   Behaviour
=====  ========================================================================================
W1     A device write is accepted into the pair's hold queue and closes the epoch with the
       margin. It gets its B from the block when accepted.
W2     Held device writes issue in order after their epoch commits. A released device write
       issues once every line that the pair committed in the same or an earlier epoch has
       been freed. Lines committed later do not delay it.
W3     The first ordinary store after a device write closes the epoch in front of it. The
       commit of the epoch that holds that store waits until the device write has its B
       response on the manager port.
W4     A shared atomic waits until every released device write of its pair has its B
       response.
=====  ========================================================================================

W3 keeps a lock release that follows a device write behind the device write.
Without it both writes commit together, the release is visible to other pairs
through fwd at once, and the device write can still wait behind hundreds of
draining lines, so another pair takes the lock and reaches the device first.

Atomics
-------

In a private region the I/O unit executes an atomic inside the epoch as a
fwd read, the AMO unit and a normal write, and a replay repeats it. In a
shared region the atomic closes the epoch in front of it and, once I1, I2 and
W4 hold, executes once over committed state in this order:

1. allocate the way and quota of its line with a write that enables no byte,
2. take the line lock,
3. read the beat through fwd (committed lines over memory),
4. log the old value and response, write the new value into the allocated
   line and close the epoch right behind the atomic, so that the epoch holds
   the atomic alone,
5. release the lock when that epoch commits and the line becomes committed.

The lock excludes every other pair's shared atomic on the same line and defers
the commit of every other pair's epoch that holds that line, until step 5. The
store buffer reads the line's set when the lock is taken, and defers every
other pair's commit until that read is done.
Taking the lock after the read would let two pairs read the same old value and
lose one update. Allocating before the lock avoids the deadlock in which the
lock defers the commits that would free a way or return borrowed quota. The
atomic's epoch holds no other line, so its commit is never deferred by another
pair's lock and a lock is never held across a wait for another lock. The
committed line is ordered after older copies like every committed line. A
rollback of the atomic's epoch keeps the lock. The replay finds the logged old
value (I4), does not read again, writes the same new value and closes behind
the atomic again. An atomic that writes nothing (a compare that fails or a read
that returns an error) releases the lock at once, and its empty line drains
with no strobe set.

The write of step 1 is offered to the store buffer only while the pair is not
halted, like every write of the pair, and halt rises in the cycle of the
discard. Its allocation therefore never takes effect in the cycle in which its
own pair discards. A discard before the allocation withdraws the write and its
lookup, and a discard after it drops the allocated line with the rest of the
atomic's epoch. Either way the replay starts again at step 1.

A shared load-reserved executes once over committed state like a device read.
It reads through fwd, logs its data, answers EXOKAY and sets the pair's
reservation for its line. Another pair's commit of an epoch that holds a line
with that address, or another pair's lock on it, clears the reservation. The
store buffer reads the set of the reserved line when the reservation is set,
and defers every other pair's commit until that read is done. A shared
store-conditional takes the lock like an atomic and succeeds only if the
reservation holds when the lock is taken. It clears the reservation, and its
outcome is logged as in I3 and I4, so a replay that reaches it gets the first
outcome and writes the same data again only if it succeeded.

A pair holds one reservation, for a line of a shared or a private region.
Every load-reserved replaces it, and every store-conditional and every
rollback clears it, whichever region each lies in. A store-conditional
therefore succeeds only when the pair's latest load-reserved was to its line
in a region of the same kind and nothing has cleared the reservation since.

Atomic operations
-----------------

The element of an atomic is 4 or 8 bytes at the address of the AW and is
taken little-endian (AWATOP bit 3 must be 0). AtomicCompare carries the
compare value at the address of the AW and the swap value in the other half
of its outbound data, so its AWSIZE is 8 or 16 bytes.

=================  ===========  ===========================================  ======  =========
Operation          AWATOP       New value                                    R       Written
=================  ===========  ===========================================  ======  =========
AtomicStore        01 0 ooo     old ooo data                                 none    always
AtomicLoad         10 0 ooo     old ooo data                                 old     always
AtomicSwap         110000       data                                         old     always
AtomicCompare      110001       swap value                                   old     if equal
=================  ===========  ===========================================  ======  =========

The operation ooo is ADD (000), CLR (001, old and not data), EOR (010), SET
(011), SMAX (100), SMIN (101), UMAX (110) or UMIN (111), signed operations
taking the sign of the element. R returns the whole 16-byte beat that holds the
old element. Every atomic also gets a B. An atomic or exclusive access in a
device region is executed by the shared bit of its region like one in any
other region, so the device attribute does not change it.

A private atomic reads its beat through fwd before the block accepts its W
beat, and the new value is offered to the store buffer together with the
acceptance. A write that the buffer refuses therefore leaves the atomic
unaccepted, and the close in front of it moves the atomic into the next epoch
exactly as it moves an ordinary store, so the compare records of both cores
carry the same epoch. When the read returns an error, nothing is written and R
and B carry SLVERR.

Private exclusive accesses use the pair's reservation with a granule of one
64-byte line. A private load-reserved reads through fwd, answers EXOKAY and
sets the reservation. A private store-conditional succeeds while the
reservation holds for its line, is written like an ordinary store in the cycle
it is accepted and answers EXOKAY. Otherwise it answers OKAY and writes
nothing. Because a rollback clears the reservation, a replay can fail a
private store-conditional that succeeded in the discarded run, which changes
no committed state because that run's write was discarded with its epoch.

I/O unit
--------

Each pair has its own I/O unit. It holds one device read, atomic or exclusive
access at a time (the head), the pair's device write hold queue and the I/O
log.

The I/O log has two entries, one per uncommitted epoch (I5). An entry holds the
count of its access and up to four beats of data and response, each beat
stored as three SECDED words behind the RAM wrapper. The answer to a device
read is always read back from the log, on the first run as on a replay, and a
replayed shared access takes its old value or outcome from the log. A manager
error response is logged as SLVERR and replayed like data. A corrected error
in a read beat writes an ErrIoLogEcc record marked corrected. An uncorrectable
error writes an ErrIoLogEcc record, suppresses the beat and fences the pair.
An entry is dropped at the commit that takes the committed count past its
access, and every entry is dropped when the pair is fenced. ERR_INJECT with
target 5 flips the chosen bits (bit_pos modulo 72) of the first SECDED word of
the next beat written into the target pair's log. A device read is
issued when its entry is allocated, and the entry takes its data even if the
pair rolls back in between. A shared atomic, load-reserved or
store-conditional fills its entry with one beat in the cycle after its read
(or, for a store-conditional, its lock) completes, and a halt in that cycle
leaves it without an entry, so its replay runs as a first run.

An answer of the I/O unit belongs to the request at its head, which it takes
only while the pair is not halted. A halt empties the head and the unit's
response queue, and the capture unit drops every I/O answer that reaches it
while the pair is halted. No answer to a request accepted before a halt or a
fence clear therefore reaches the core after it, whatever the number of halts
and however long the device takes. The issued access itself is never dropped.
Its data fills its log entry when it arrives, and a replay at the same count
takes it from there. After a fence the entry only waits for its data, and no
later request is matched to it.

The hold queue holds 16 device write beats. A device write closes its epoch
with the margin of 16 instructions (W1), so an epoch of single-beat register
writes, the common case, fits the queue while the previous epoch commits. A
write is accepted only when the queue has room for all of its beats, so its
compare records never straddle a boundary. A write that finds no room waits,
and when the queue holds writes of the open epoch the I/O unit closes the
epoch in front of the waiting write, so those writes can commit, issue and
make room. The queue never drops or overwrites a beat.

A device write of one epoch closes the epoch in front of the next ordinary
store (W3), and the commit of every later epoch that holds a store accepted
while device writes were still waiting is deferred until those writes have
their B. The manager error of a device write is recorded by the drain, the I/O
unit records the manager errors of device reads.

Interrupts
----------

=====  ========================================================================================
Rule   Behaviour
=====  ========================================================================================
Q1     A rising edge of an enabled input makes it pending for its routed pair. A pending
       interrupt closes the open epoch with the margin and is delivered to both cores as the
       first event of the next epoch, at the boundary count.
Q2     When the boundary was closed in front of a presented write, device access or atomic,
       the interrupt is delivered at the boundary count plus one, after that instruction
       retires. When a core has a read presented or queued behind a held device read or
       shared load-reserved, the interrupt is not delivered at this boundary and stays
       pending for a later one.
Q3     The delivery is logged with its count (not with an epoch number). The entry is dropped
       when the epoch whose checkpoint contains the taken interrupt commits: the main core
       took it inside that epoch, below its limit.
Q4     After every restart the block delivers the logged interrupt again at its logged count,
       whatever the epoch boundaries of the replay.
Q5     An interrupt that arrives during a halt or a restore stays pending until the next
       boundary. Arrivals are never lost while the pair is active.
Q6     A close in front at a count for which an interrupt is delivered and not yet taken by
       the checker waits until the checker has taken it.
=====  ========================================================================================

Q3 and Q4 matter when a replay closes its epochs at other counts than the
first run. An epoch that covered counts 1,000 to 1,500 with an interrupt
delivered at 1,500 can, on replay, close at 1,200 and 1,400 because a set
conflict refuses a store. A log keyed by epoch number would drop the entry at
the commit of the second replayed epoch, before count 1,500, and the interrupt
would never be taken. Q6 covers the opposite order: the main core takes an
interrupt at count c and then presents a store at c that is refused. The
checker, stopped at a limit of c, would end the epoch before taking the
interrupt and the checkpoints would differ.

Inputs
^^^^^^

The 64 inputs are edge-triggered and sampled every cycle. They are registered
where they enter the block, so an edge acts in the cycle after it is sampled.
A rising edge of an input whose IRQ_ROUTE.en is set in that cycle makes it
pending for the pair in IRQ_ROUTE.pair. A later write of the routing register neither
moves nor cancels an interrupt that is already pending. A further rising edge
while the input is pending is merged into it and is not counted, and the
level of an input has no effect. An edge in the cycle in which a pending
interrupt is chosen for delivery, or in any later cycle, makes the input
pending again, and it is delivered once more at a later boundary.

The RAS interrupt is a one-cycle request of the RAS unit for the pair in
RAS_CTRL.irq_pair. It is pending like an input and is delivered with
``irq_id`` 63, which it shares with input 63. Software tells the two apart by
RAS_STATUS and the RAS records. Among the pending interrupts of a pair the RAS
interrupt is delivered first, then the lowest input number.

Delivery
^^^^^^^^

A pending interrupt of an active pair that is running (not halted, restoring
or fenced) is delivered at the end count b of the oldest open epoch. The
block decides in the first cycle in which either core stands at b while
neither core's ``retired`` nor ``limit`` is above b, and ``irq_valid``
follows in the next cycle. The count is b, or b + 1 when that end was set by
a close in front (Q2). An end closed in front keeps this property after a
rollback, which restores it as the limit. While the interrupt is pending it
also requests a close with the margin, which applies once both cores are in
the oldest open epoch. Delivery waits for a core at the boundary instead of
following the close at once, because cores that wait in WFI end their epoch
early below the margin limit and would never reach it. A boundary that the
cores pass before the delivery is due is not used, and the next one is.

The read request of a device read or shared load-reserved is accepted into
the capture queue before the block can classify it, so its core may present
later reads while the request is held (K1). Until the limit drops to b, both
cores can therefore present reads for b + 1 and later, for example while the
close in front waits for the commit of the previous epoch, and a delivery at
b + 1 would then break K10. The block does not deliver at b + 1 in a cycle in
which a core has a read presented at its port or queued behind such a held
request. That condition holds until the limit is raised, so the interrupt
waits for a later boundary, such as the one that its margin close sets. Reads
are presented only below the limit (K1), so none can appear once the decision
is made.

At most one delivered interrupt of a pair is not yet committed. The next one
is delivered only after the log entry of the previous one has been dropped,
which also meets K12, because both cores have then passed its count.

Log
^^^

Each pair has a log of one entry, the ID and count of its delivered and
uncommitted interrupt. The entry is dropped at the commit of an epoch whose
end count is above the logged count, or equal to it when the main core took
the interrupt inside that epoch. The second case arises when an epoch is
closed in front at the count after the main core took the interrupt there
(Q6). The block tells the two apart from the main core's ``retired`` and
``limit`` in the first cycle in which its count reaches the logged count.

A rollback keeps the entry, and the restart delivers it again with the
``restart`` pulse, before either core retires an instruction. A delivery
decided in the cycle before a halt comes in the first cycle of the halt. The
cores drop it with any other untaken interrupt (K7), and it comes again with
the restart. New pending interrupts wait until the entry is dropped.

One entry is enough, because a pending interrupt is never dropped while the
entry is held. It waits, and it keeps closing epochs with the margin, so the
epoch that holds the logged interrupt ends and commits soon. One entry is
also needed. A pair has two uncommitted epochs and K12 allows one untaken
delivery at a time, so two entries could be live. Replaying two entries would
require the second to be delivered after both cores passed the first count
and before either core reaches the second. The replay's epoch ends do not
stop the main core there when it runs ahead of the checker, so that window
can be empty.

Each entry is held as two words under SECDED (72,64). The count word is the
64-bit count with its 8 check bits. The ID word is the 6-bit ID with the 8
check bits of the 64-bit word that carries the ID in its low bits and zeros
above. The entry is checked every cycle while it is held. A single-bit error
in a word is corrected in place and recorded once as a corrected error. An
uncorrectable error loses the entry and is fatal for the pair, which is fenced.
The error is recorded with kind ``ErrIoLogEcc`` in the I/O log ECC source of
the pair, with bit 39 of ERR_ADDR set and bit 0 naming the word (0 count,
1 ID). The errors of both words of an entry are reported together, as one
unit's errors of one cycle. One pair is reported a cycle, lowest pair first,
and the other pairs hold their errors until reported.

ERR_INJECT target 7 flips bit_pos, and with double_bit also the next bit, of
the next entry written for the target pair. Bits 0 to 71 are the count word
(data, then check bits), 72 to 77 the ID and 78 to 85 the ID's check bits.
Positions from 86 upwards are taken modulo 86, and the core field is ignored.

Disabled and fenced pairs
^^^^^^^^^^^^^^^^^^^^^^^^^

A disabled pair (PAIR_CTRL.enable clear) takes no new interrupt. Its pending
interrupts and its log entry are kept, and delivery continues once it is
enabled and running. A rollback that ends while the pair is disabled still
delivers the logged interrupt with the restart, because the cores resume. A fenced pair takes no interrupt either. Its log entry
is dropped at the fence, because its uncommitted history is never restored.
Its pending interrupts are kept until fence_clear restarts it and it runs
again.

Reset
^^^^^

Reset clears every pending interrupt, every log entry and the routing
registers. While reset is asserted ``irq_valid`` is low and no close is
requested. The inputs count as low during reset, so an input that is high in
the first cycle after the release makes a rising edge in that cycle, which is
taken when its IRQ_ROUTE enables it. After a reset of the whole block every
IRQ_ROUTE.en is clear, so that edge is dropped and the input must rise again
once it is enabled.

Manager port
============

The manager port is one AXI4 manager with 128-bit data and 40-bit addresses.

IDs and outstanding transactions
--------------------------------

The manager ID (``mgr_id_t``) is the pair number followed by a 5-bit tracker
index. At most 32 reads and 32 writes are outstanding. The port accepts any
order of responses among IDs.

A read beat or a write response is registered where it enters the block and
is acted on in the cycle after it is taken, so its tracker and read credit are
free a cycle later. The AR register is loaded only while it is empty, so the
read address channel offers at most one address every second cycle. The AW
register is reloaded in the cycle its address is taken. The W channel holds a
spare beat behind the offered one, so that W ``ready`` moves only the beat
registers and the drained byte count, and it offers a beat every cycle.

Reads
-----

Reads are issued for fwd (main-core reads not covered by the buffer) and for
device reads and shared atomics. They go in round robin among pairs that hold a
read credit. A pair has PAIR_CREDITS outstanding reads (8 by default, 32 in
all). A fwd read is an INCR burst of full 16-byte beats (size 4) from the
first to the last beat of the bytes that the core read covers, in address
order. For a WRAP read these are the beats of its whole wrap window, and a
narrow read takes the one beat that holds it. A device read or a shared
atomic's read has the shape of the core request that caused it, INCR or WRAP,
at most 4 beats, inside one line.

A read is checked against the firewall with its pair's domain, as the region
registers and the domain stood two cycles before the cycle in which its AR is
first offered, so a read that waits for a tracker or for the address channel
is checked again while it waits. An AR that is already offered when the
firewall changes is not withdrawn.

A fwd read answered with SLVERR or DECERR on any beat is recorded once, as
ErrMgrResp of its pair with the address of the manager read, and each such
beat reaches the core as SLVERR. A fwd read or device read that the drain's
firewall refuses gets SLVERR on every beat and is recorded as a firewall error
only.

Writes
------

Writes carry committed lines and released device writes. Pairs are served by
deficit-weighted round robin, with the deficit in beats and a quantum of
PAIR_WEIGHT x 4 beats. A committed line drains as one INCR burst of 16-byte
beats from its first to its last written beat, with its byte mask as strobes,
so a beat can have all strobes low. The drain picks one line per cycle. A
device write issues with the shape the core gave it.

Every issue is checked against the firewall with the owner pair's domain, as
the region registers and the domain stood two cycles before the cycle in which
the AW is first offered. A firewall change therefore also applies to lines
that the drain already holds. A line that fails is freed without being issued
and recorded. An AW that is already offered when the firewall changes is not
withdrawn, because AXI does not allow it, and its burst completes. At most
three bursts, an offered AW included, hold W beats that the drain has not yet
offered. Once a firewall change applies, at most 13 beats of bursts checked
before it are therefore written (three bursts of four beats and one offered
beat).

A line is read from the store buffer with the ECC result of each word, before
its AW. An uncorrectable data word has its eight strobes cleared, so none of
its bytes is written, and the rest of the line is written as committed. When
the uncorrectable word is the line's byte mask, no byte of the line is known
to be committed, and the line is freed without being issued. So is a line
whose written bytes all lie in uncorrectable words. The drain adds no record
of its own in these cases, because the store buffer records the error as fatal
for the owner pair (see Errors).

A pair keeps its turn while its deficit covers the beats of its next line or
device write, so one turn of pair q serves at most Q_q + L - 1 beats,
where Q_q = 4 max(PAIR_WEIGHT, 1) is its quantum and L = 4 is the line
length in beats. A pair that holds a committed line or a released device write
is therefore picked within the following number of cycles, summed over every
other pair q::

   sum(Q_q + L - 1) + 12 L + 16

Here 12 lines is the depth of the drain's line buffer. Not counted are
the cycles in which the manager holds aw_ready or w_ready low against an
offered beat, all 32 write IDs are outstanding, or the store buffer does not
take an offered pick. The bound does not apply while a pair is starved (see
Quota). The drain then serves only the pairs that hold borrowed lines, by the
same deficit rule, for as long as any of them has a request.

Order
-----

===================================================  ===================================================
Order                                                Guarantee
===================================================  ===================================================
Two lines of one pair with the same address          older commit first, the younger waits for the B
                                                     of the older
Lines of one pair, different addresses               oldest commit first, except that a line whose set
                                                     refused another pair moves to the front. Free
Lines of different pairs                             free
Device access after the pair's committed lines       after the B of every line committed at or before
                                                     its epoch
Device writes of one pair                            in program order, each after the B of the previous
Device read after the pair's device writes           after their B responses
Reads among themselves, reads against writes         free
A line in an outstanding read's overlay              the line is not freed until the read returns
===================================================  ===================================================

Memory view
-----------

A main-core read of pair p sees, byte by byte, the newest of: its own gather
register, its own open and closing lines (younger epoch over older), every
pair's committed and draining lines of that address (younger commit over
older), and memory. The buffer part is taken when the read is looked up. The
memory part is read later, and a line in the overlay is pinned until the read
returns, so a younger copy of that line cannot reach memory first and tear
the load.

.. include:: registers.rst

RAS registers
=============

The RAS unit takes the error reports of every unit of the block, keeps one
record per error source and drives the RAS interrupt, ``nmi_o`` and
``fault_no``. It answers the window at 0xC00, and source s has its record at
0xC00 + 0x20 * s.

======  ======================================================  =======================  ==================
Source  Errors recorded                                         Kinds                    Severity
======  ======================================================  =======================  ==================
7p      lockstep mismatch of pair p, forced mismatch            every ``ErrMm*``,        uncorrected
                                                                ``ErrForced``
7p+1    compare timeout of pair p                               ``ErrTimeout``           uncorrected
7p+2    fence of pair p, a halt not acknowledged included       ``ErrFence``,            fatal
                                                                ``ErrHaltTimeout``
7p+3    firewall, decode and burst errors of pair p, at the     ``ErrFirewall``,         uncorrected
        core port and at the drain                              ``ErrDecode``,
                                                                ``ErrBurst``
7p+4    checkpoint ECC of pair p                                ``ErrCkptEcc``           corrected or fatal
7p+5    I/O log and interrupt log ECC of pair p                 ``ErrIoLogEcc``          corrected or fatal
7p+6    manager port error responses of pair p                  ``ErrMgrResp``           uncorrected
28      store buffer ECC, recorded for the line's owner pair    ``ErrSbufEcc``           corrected, or see
                                                                                         below
29      compare skew, read record and replication FIFO ECC      ``ErrFifoEcc``           corrected or
                                                                                         uncorrected
======  ======================================================  =======================  ==================

Sources of pairs beyond the build read as zero and ignore writes. A
corrected error is one that SECDED corrected. An uncorrectable store buffer
word is uncorrected in an open line, where the pair rolls back, and fatal in a
committed line. An uncorrectable checkpoint, I/O log or interrupt log word is
fatal, and so is a fence. Every other error is uncorrected.

A record keeps the first error until software clears valid, and a later error
only sets overflow. When several errors reach one empty record in the same
cycle, the record takes the first in this order of reports and sets overflow:
for each pair in turn the main core port, the checker port, the compare unit,
the compare FIFO words reported apart, the fence report of epoch control and
the I/O unit, then the store buffer, the checkpoint store, the drain, read
forwarding, the interrupt unit, and last the mismatch report of epoch control
of each pair. Every corrected error that reaches the RAS unit is counted,
also while the record is held. A cleared record keeps its last contents until
the next error.

One unit can detect several errors in one cycle, for example in two banks of
the store buffer, in the skew and the replication FIFO of one pair, in the
checkpoint words of both cores, in both words of an interrupt log entry, or a
corrected and an uncorrectable word together. Its report then carries the most
severe of them (at equal severity the lowest bank, FIFO, core or word), the
number of further corrected errors, and a flag that more than one error was
seen. Every one of these errors is counted: each corrected error adds one to
ERR_COUNT and to the bucket level, exactly as if it had come in a cycle of its
own. A record that is already valid, or that takes two or more errors in one
cycle, whether from one report or from several, sets overflow.

The checkpoint store reports each pair apart, so that the errors of one pair
are never counted in the record of another. In the compare unit an
uncorrectable FIFO word leads the report unless a forced, marker or signature
mismatch of the same cycle does. In that case the FIFO words of the cycle are
reported apart for source 29, the uncorrectable word first, and the mismatch
report flags only the other detections of the cycle.

Epoch control reports the marker mismatches and counts above the limit that
it detects itself (see Early ends), and a signature mismatch that it acts on
in a cycle in which the compare unit reports nothing. Its report reaches the
RAS unit in the cycle after detection, which is the cycle in which ``halt`` is
asserted.

==============================  =========================================================
Source                          Address recorded (ERR_ADDR)
==============================  =========================================================
mismatch                        address of the compared write beat or read, 0 for a
                                signature, marker or forced mismatch
timeout                         address of the oldest main-core beat waiting, else 0
fence                           number of the oldest uncommitted epoch
firewall, manager               address of the access or line
checkpoint                      core number x 128 + word index (core 2p or 2p+1)
store buffer                    byte address of the 64-bit word
FIFO                            address of the beat or read, 0 for the replication FIFO
I/O log                         row of the log entry
interrupt log                   word of the log entry, with address bit 39 set
==============================  =========================================================

The cycle counter reads 0 in the first cycle after the synchronized reset
release and counts every cycle. The time of a record is the counter value of
the cycle in which the error report reaches the RAS unit. The store buffer and
the checkpoint store report an ECC error in the cycle after the word leaves
the RAM. A read of ERR_TIME_LO latches the high word of the same record, and
ERR_TIME_HI returns the latched word.

ERR_COUNT counts corrected errors and saturates at 65,535. A write of
ERR_COUNT sets the count, and corrected errors of the same cycle are added to
the written value. The bucket level rises by one for each corrected error,
saturates at 65,535 and is not held at the limit. While the level is above
zero and leak is not 0, it falls by one every leak x 256 cycles, counted from
the cycle in which it rose from zero and from each fall. With leak 0 it never
falls. The RAS interrupt is raised when corrected errors take the count from
below the threshold to the threshold or above, and when they take the level
from below the limit to the limit or above.

======  ============  =======  ===========  ====  =====  =================================================
Offset  Register      Bits     Field        Type  Reset  Description
======  ============  =======  ===========  ====  =====  =================================================
0x00    ERR_STATUS    0        valid        W1C   0      a record is held
0x00    ERR_STATUS    1        overflow     W1C   0      another error came while valid
0x00    ERR_STATUS    3:2      severity     RO    0      0 corrected, 1 uncorrected, 2 fatal
0x00    ERR_STATUS    8:4      kind         RO    0      ``err_kind_e`` of the first error
0x04    ERR_ADDR_LO   31:0     addr         RO    0      address bits 31:0
0x08    ERR_ADDR_HI   7:0      addr         RO    0      address bits 39:32
0x0C    ERR_SYNDROME  7:0      syndrome     RO    0      SECDED syndrome, 0 when not an ECC error
0x10    ERR_TIME_LO   31:0     time         RO    0      cycle counter at the error, bits 31:0
0x14    ERR_TIME_HI   31:0     time         RO    0      bits 63:32, latched by the LO read
0x18    ERR_COUNT     15:0     count        RW    0      corrected errors, saturating
0x18    ERR_COUNT     31:16    threshold    RW    0      interrupt when count reaches it, 0 disables
0x1C    ERR_BUCKET    15:0     level        RO    0      leaky bucket level
0x1C    ERR_BUCKET    23:16    limit        RW    0      interrupt when the level reaches it, 0 disables
0x1C    ERR_BUCKET    31:24    leak         RW    0      the level drops by one every leak x 256 cycles
======  ============  =======  ===========  ====  =====  =================================================

=======  ===========  =====  ===========  ====  =====  ===============================================
Offset   Register     Bits   Field        Type  Reset  Description
=======  ===========  =====  ===========  ====  =====  ===============================================
0x3C0    RAS_CTRL     1:0    irq_pair     RW    0      pair that takes the RAS interrupt
0x3C0    RAS_CTRL     8      irq_en       RW    0      RAS interrupt enable
0x3C4    RAS_ESCAL    15:0   nmi_delay    RW    256    cycles from an unacknowledged uncorrected error
                                                       interrupt to NMI
0x3C4    RAS_ESCAL    31:16  fault_delay  RW    256    further cycles from NMI to fault_n
0x3C8    RAS_ACK      3:0    ack          W1P   0      acknowledges the interrupt and NMI of a pair
0x3CC    RAS_STATUS   3:0    nmi          RO    0      NMI level per pair
0x3CC    RAS_STATUS   8      fault        RO    0      fault_n is asserted
=======  ===========  =====  ===========  ====  =====  ===============================================

The RAS registers are not locked. A write to a read-only RAS register, an
access at 0x3D0 to 0x3FF and a write of RAS_CTRL with irq_pair at or above
the number of pairs get PSLVERR and have no effect. ERR_STATUS takes writes
to its W1C bits and ignores the rest. ERR_BUCKET ignores writes to level.
Bits of RAS_ACK and RAS_STATUS for pairs beyond the build read as zero and
ignore writes.

Interrupts, NMI and fault_n
===========================

==============  =====================================================================================
Output          Behaviour
==============  =====================================================================================
``irq_i``       Rising edge makes the input pending for the pair in its IRQ_ROUTE, if enabled. An
                input routed to an inactive pair is held pending until the pair is active.
RAS interrupt   Raised on an uncorrected or fatal error, on a corrected count reaching its threshold
                and on a bucket reaching its limit, while RAS_CTRL.irq_en is set. eb_irq delivers it
                to the pair in RAS_CTRL.irq_pair like an input, with ``irq_id`` 63.
``nmi_o[p]``    Level. Asserted for a fatal error of pair p within 24 cycles (50 ns) of detection, or
                when an uncorrected error interrupt of pair p is not acknowledged within nmi_delay.
                Cleared by RAS_ACK or reset.
``fault_no``    Low for a fatal error within 48 cycles (100 ns) of detection, or fault_delay after an
                unacknowledged NMI. Stays low until reset.
==============  =====================================================================================

A fatal error is an uncorrectable error in committed state (a checkpoint, a
committed line, the I/O log or the interrupt log) or a fence. Its pair is
fenced and never restored from bad data. An uncorrectable error in an open
line or a compare FIFO is handled as a mismatch of the pair and is
uncorrected, not fatal.

Each pair has one escalation. It starts with an uncorrected or fatal error of
that pair, counted from the cycle in which the RAS interrupt for it is raised,
whether or not the interrupt is enabled. Later errors of the pair do not
restart it. Writing 1 to RAS_ACK.ack[p] ends it and lowers ``nmi_o[p]``, and
an error of the pair in the same cycle as the acknowledge or later starts a
new one. A changed delay applies at once to the time already counted, and a
delay of 0 takes effect in the same cycle as the step before it. A fatal error
asserts ``nmi_o[p]`` and ``fault_no`` whatever the delays and acknowledges
are. Its acknowledge lowers ``nmi_o[p]`` but not ``fault_no``.

====================================================================  =============================
Step                                                                  Cycle
====================================================================  =============================
error report reaches the RAS unit                                     t
record readable                                                       t + 2
RAS interrupt pulse of an uncorrected or fatal error                  t + 2
RAS interrupt pulse of a count threshold or bucket limit reached      t + 3
``nmi_o`` and ``fault_no`` of a fatal error                           t + 2
``nmi_o`` of an unacknowledged uncorrected error                      t + 2 + nmi_delay
``fault_no`` after that NMI, unacknowledged                           t + 2 + nmi_delay + fault_delay
====================================================================  =============================

An acknowledge takes effect at the end of the second access cycle of its APB
write and stops every step due in a later cycle. For a checkpoint or committed
line error the report reaches the RAS unit one cycle after the word leaves the
RAM, so ``nmi_o`` and ``fault_no`` follow 3 cycles after detection. The path
from the report to both outputs is registered.

Reset
=====

``rst_ni`` is asynchronous and active low. Its release is synchronized inside
the block and takes effect at the third rising edge of ``clk_i`` after
``rst_ni`` rises. The ready registers of the ports leave reset at the second
edge, from the synchronizer's second stage, so that they accept in the first
cycle after the release. The first stage, which can be metastable in the cycle
in which ``rst_ni`` rises, drives no other register. While it is low, and until the synchronized release, no port
accepts a transfer: every ready and every valid output is low, PREADY is low,
``nmi_o`` is low and ``fault_no`` is high. The first cycle after the release
accepts a transfer on every port: a core's AR, the APB setup phase and the
manager port's R and B. A core's AW and W are taken only while its count is
below its limit, so not before its pair's first commit. Reset clears every control register, every
count, the locks, the error records and the cycle counter. RAM contents are
not reset and are never read before they are written. The block has one clock
domain, so there is no partial reset. A pair that is fenced is restarted by
fence_clear, which acts on that pair alone as a reset of its state.

After reset every pair is disabled. A disabled pair still takes its cores'
reset checkpoints, and it gives them no limit above 0 until it is enabled. A
disabled pair accepts no write, device
access or atomic, and is given no new limit, so after reset its cores see a
limit of 0. A pair disabled while it runs keeps the limit it was given and
is given the next one once it is enabled again.

Requests that meet
==================

==================================================  ===================================================================
Case                                                Outcome
==================================================  ===================================================================
Two pairs write the same line                       Each gets its own line. Lines never merge across pairs or epochs.
                                                    The drain writes the older commit first.
A write to a line with a committed copy             A new way is allocated. The new line drains after the older copy's
                                                    B.
A read against a draining line                      The line is in the overlay and pinned, so the read sees its bytes
                                                    even if the B arrives before memory answers.
A read against a line that commits after lookup     The read sees the memory image at its memory read. A younger copy
                                                    of a pinned line cannot drain first.
A read against its own write still in a flush       The overlay holds the flush data (taken from the flush stage, or the
                                                    lookup waits until the bank is written).
A read against its own line allocated, not flushed  The line adds nothing to the overlay until its first flush.
Commit and mismatch in the same cycle               The commit takes effect. The rollback restores the new checkpoint.
Commit and flush of a line of that epoch            The commit waits for the flush write.
Discard and allocation of one pair in one cycle     The new line is discarded too.
Discard and a flush of that pair in flight          The flush is cancelled. A bank write of it in the discard cycle
                                                    reaches only a discarded line, which is written whole before a read.
Discard or fence_clear with the pair's fwd reads    Each read that has its AR issued completes at the manager port at
outstanding at the manager port                     whatever latency, and its data is dropped. It keeps its fwd tracker,
                                                    manager ID and read credit until its last beat, so none is reused
                                                    before then. The restarted pair has that many fewer credits
                                                    meanwhile, and other pairs are not held up.
Refused allocation while the predecessor closes     The write waits for the predecessor's commit, then the close.
Two refused pairs in one set                        Each closes in front of its write. The set rule keeps a way free
                                                    or committed for every active pair with no open line there.
Reclaim against an open borrower epoch              The borrower closes with the margin. Its lines stay until they
                                                    drain. The owner is served when a line is freed.
Device write against older committed lines          The write issues after the B of every line committed at or before
                                                    its epoch (W2).
Lock release store after a device write             Closed in front, commits after the device write's B (W3).
Two shared atomics on one line                      The line lock orders them. The second reads the first one's
                                                    result.
Shared atomic against another pair's commit         The commit is deferred until the lock is released.
Interrupt against a presented request               Delivered at the boundary count plus one (Q2).
Interrupt against a held read with reads behind it  Pending until a later boundary (Q2).
Interrupt against a close in front at its count     The close waits for the checker's take (Q6).
Interrupt arriving during a restore                 Pending until the next boundary (Q5).
Interrupt pending while the pair's log is occupied  Waits until the logged interrupt commits, then is delivered.
Second edge of an input that is still pending       Merged into the pending interrupt.
Edge of an input in the cycle of its delivery       A new pending interrupt.
RAS interrupt and input 63 pending for one pair     The RAS interrupt first, both with ID 63.
Replay reaching a pending I/O log entry             Waits for the data.
Marker against a write between lookup and merge     Cannot occur. The write is offered only below the limit, and a
                                                    refused write has no line.
==================================================  ===================================================================

Errors
======

=================================  ==========  ======================  ================================================
Case                               Response    Record (kind)           The pair then
=================================  ==========  ======================  ================================================
address in no enabled region       DECERR      firewall (ErrDecode)    continues
domain not allowed in the region   SLVERR      firewall (ErrFirewall)  continues
burst shape refused                SLVERR      firewall (ErrBurst)     continues
compare mismatch of any field      none        mismatch (ErrMm*)       rolls back
checkpoint signature mismatch      none        mismatch (ErrMmSig)     rolls back
marker counts differ               none        mismatch (ErrMmMarker)  rolls back
count above the limit              none        mismatch (ErrMmMarker)  rolls back
compare stall over PAIR_TIMEOUT    none        timeout (ErrTimeout)    rolls back
uncorrectable in open line, FIFO   none        ECC (ErrSbufEcc,        rolls back
                                               ErrFifoEcc)
corrected error                    none        ECC, corrected          continues, count and bucket updated
uncorrectable in committed state   none        ECC, fatal              is fenced, NMI and fault_n, the line drains
                                                                       with the word's strobes low, or is freed
                                                                       unissued when the word is its byte mask or
                                                                       holds every written byte
third failed replay of one epoch   none        fence (ErrFence)        is fenced
halt not acknowledged in 64        none        fence (ErrHaltTimeout)  is fenced
manager error on a line write      none        manager (ErrMgrResp)    continues, the line is freed
manager error on a fwd read        SLVERR      manager (ErrMgrResp)    continues
manager error on a device read     SLVERR      manager (ErrMgrResp)    continues, the error is logged
manager error on a device write    none        manager (ErrMgrResp)    continues, B was given at acceptance
line fails the firewall at drain   none        firewall (ErrFirewall)  continues, the line is freed unissued
forced mismatch (ERR_INJECT)       none        mismatch (ErrForced)    rolls back
=================================  ==========  ======================  ================================================

Store buffer storage
====================

Each line of the store buffer keeps in flops only the state that flash commit
and discard and the drain pick use. Its tag is kept in two tag RAMs, and its
data, byte mask, tag and written span in the bank of its way.

=========  ====  ================================================================
Field      Bits  Meaning
=========  ====  ================================================================
state      3     free, open, committed, draining, released or freeing
owner      2     pair that wrote the line
parity     1     low bit of the line's epoch number while it is open
batch      3     commit batch of the owner, for the drain order
front      1     the line moves to the front of its owner's drain order
written    1     the bank word holds this line
=========  ====  ================================================================

A pair has at most two uncommitted epochs, and their numbers follow each
other, so the parity tells them apart for commit, discard and the lookup's
hit. Of a pair's two open copies of a line, fwd takes the one whose parity is
that of the pair's newest allocation as the newer.

Each set also keeps two bits for each pair of its ways (12 bits a set):

=====  ===================================================================
Bit    Meaning
=====  ===================================================================
same   both ways hold lines of the same tag, set by an allocation and
       cleared when either line is freed or discarded
first  the lower way was committed before the higher one, written when
       either line commits
=====  ===================================================================

A line's older copies are the committed ways of the same tag that were
committed before it. Copies committed in the same cycle are ordered by pair,
the lower pair's first. A line drains only when it has no older copy, and fwd
layers committed copies in the same order. The written span of every line is
also kept by way from every bank write, for the drain candidates.

Tag RAMs
--------

The write lookup and fwd each read their own tag RAM. Both are written in the
same cycle, when a new line enters the line state (the cycle after its
allocation), and each is also written by its own tag write-back (see Tag
errors). Each way of each tag RAM is a 1R1W RAM of one entry per set, so
an allocation writes only its own way. An entry is a 34-bit SECDED code word,
the 26 tag bits and 8 check bits of the (72,64) code, whose upper 38 data bits
are zero and not stored. Reads are registered. An allocation's write is laid
over a read of its set in the next cycle, so every read agrees with the line state of the
cycle its data is used in, and an allocation still in flight is seen by every
later lookup of its set, fwd's included.

Bank word
---------

A bank word is 720 bits in ten SECDED words:

======  ==================================================================
Word    Contents
======  ==================================================================
0 to 7  data bytes 8k to 8k+7 of the line
8       byte mask
9       tag (bits 29:4), first written beat (3:2), last written beat (1:0)
======  ==================================================================

A flush writes the whole word, merging the byte mask and the span over the
stored ones in a read-modify-write. While a bank merges a read-modify-write,
it grants no plain flush write, because both take the line image from the
same read of the flush queue heads. The first bank write of a line sets its
written bit, and fwd and the drain pick skip a line that is not written,
because its bank word still holds the previous occupant. The drain takes the
address, the span and the data of a line from the word it reads. A drain
candidate gives the line's set in its address, and its span is kept by way
from every bank write. An ECC record of word 8 names the first byte of the
next line, and one of word 9 the byte at offset 8 of the next line. An
uncorrectable word 9 is handled as an uncorrectable byte mask.

Tag errors
----------

Every read of a set decodes the tag of each way. A corrected tag is used as
corrected, and a way whose tag is uncorrectable matches no lookup and no fwd
read. The error follows the rule of its own line:

===========  ============================  ========================================
Line state   Correctable tag               Uncorrectable tag
===========  ============================  ========================================
free         not recorded                  not recorded
open         corrected (ErrSbufEcc), once  uncorrected (ErrSbufEcc), the owner
                                           rolls back
committed    corrected (ErrSbufEcc), once  fatal (ErrSbufEcc) for the owner
===========  ============================  ========================================

A corrected tag is written back into the tag RAM it was read from, two cycles
after the read, so the word is clean again before a second upset can reach
it. Each tag RAM has its own write-back, and the write lookup's reads include
those made for the atomic unit. Allocations keep the write port. A write-back
goes in a cycle with no allocation, or together with an allocation in the same
set, where it writes the other ways and the allocation writes its own. While
an allocation in another set holds the port, the write-back waits, and later
reads of its set are merged into it. A read of another set that finds a
corrected tag in this time is not kept, and a later read of that set finds
the tag again.

A corrected tag is recorded when its write-back is made, or when its way is
found free before the write-back, in which case nothing is written and the
word is replaced at the way's next allocation. The record holds the owner of
the line at the read, the corrected tag and the set as the line address, and
the syndrome. A read made before the write-back took effect is not recorded
again, so one single-bit upset gives at most one corrected record, and at most
one count in ERR_COUNT and the bucket. An upset in a tag that no read decodes
while its line lives is not recorded. Corrected tags of several ways written back
in one cycle give one record (the lowest way) and count once each.

An uncorrectable tag is never written back, because its correct value is not
known. It is recorded by every lookup of its set once and by every fwd read
once when the read leaves its first stage, until the line's own rule removes
the line and the way is allocated again. The record's address is formed from
the tag bits as read, which are not reliable.

ERR_INJECT targets 8 and 9 flip the next tag written into the lookup's or
fwd's tag RAM at an allocation. A write-back is never a target.

Store buffer lookup
===================

A write for a line that is not in the pair's gather register needs a lookup
of its set. The lookup reads the set's tags in its first cycle, decides in its
third and applies the result in its fourth, in which the first beat is
accepted. It serves one new line per cycle for all pairs. Every select of the
tag RAM's read address comes from registers, in this order:

#. a head request waiting in the store buffer's boundary register, in round
   robin among the pairs,
#. the arriving head request of the pair that holds the arrival turn, read
   from the address bits of this cycle,
#. a lookahead (see below), in round robin among the pairs.

The arrival turn goes to a pair whose beat was taken in the previous cycle,
because a core presents its next AW in the cycle after the previous store
retires. A pair that wrote more than one beat into its current or previous
line gets no turn, since its next AW most likely stays in the line. A read for
an arriving head is checked in the next cycle against the boundary register's
copy of that head, and it is cancelled when the head needs no line, a held
result or a lookahead in flight serves it, or the pair was discarded. A
lookahead whose line the registered head asks for becomes that head's lookup.
A head request that arrives on its pair's turn is therefore accepted three
cycles after its AW, and one that waits in the boundary register four cycles
after it. The result of a lookup is one of these:

==========  ==============================================================
Result      Condition
==========  ==============================================================
hit         the pair's own open line of the beat's epoch is in the set
allocate    a free way exists, the set rule holds and quota permits
refuse      set full, set rule or quota (the epoch closes in front)
==========  ==============================================================

The store buffer takes a commit or a discard into its line state in the cycle
after the epoch unit signals it, and the rules of this section that name a
commit or a discard refer to that cycle. No line is swapped into a gather
register in it. Reads see a committed line from the cycle after its
commit, and the drain is offered it five cycles after the commit at the
earliest.

A lookup whose set sees an allocation, a free, a commit or a discard while it
is in flight is repeated. A set read of a new line or reservation of a shared
atomic takes the lookup's tag port for one cycle, and no new lookup starts in
that cycle. In the next cycle it reads the set's line state through the port
that fwd uses, and fwd's first stage waits for that cycle.

Pair activity (for the set rule) and the quota's permission reach the lookup
through registers at the store buffer's boundary, a cycle after its ports
(see Quota).

While a pair writes a line, the lookup also looks up the next line (the
following 64-byte address, in the same epoch) in a cycle that no waiting
request and no arrival turn wants, and holds the result for that pair. When the
head request for that line arrives, the gather register takes the held line in
the next cycle, and the line's first beat is accepted then. This match of the
arriving head against the held result is the one compare of an arriving
address that decides in its own cycle, and it only loads registers (the take
and the write port's line). A held result is dropped, and the
request then waits for the normal lookup, when any of these occurs before the
line is taken:

* an allocation, a free or a refused allocation in its set,
* a commit or a discard of any pair,
* a change of the set of active pairs,
* for a held allocation, the pair's quota no longer permitting one.

The block allocates at most one line per cycle. A held result that would
allocate waits one cycle when the lookup of a waiting request may end with an
allocation in the cycle it would be taken, and it is taken only on its pair's
turn. The turn is decided a cycle ahead. It goes to a pair whose head request
waited for it, then to a pair that presents the last beat of a line, and
otherwise stays with a pair that still holds an allocation. Held results that
hit the pair's own open line are taken by every pair in the same cycle. A
result of refuse is not held. A pair that stores to consecutive lines is
therefore accepted at one beat per cycle within a line and one cycle more at
each line boundary.

Store buffer write port
=======================

Each pair has one write port into the store buffer, shared by the main core's
cacheable writes and the I/O unit's atomic writes. The port shows the line of
the pair's gather register from registers, and beats are presented only for
that line:

=======================  ===  ==========================================================
Signal                   Dir  Meaning
=======================  ===  ==========================================================
``head_valid_i``,        in   the pair's next write that needs a line, with the address
``head_i``                    of its first beat and its epoch
``perm_i``               in   the pair may retire a write in this cycle
``wr_ready_o``           out  a beat for ``wr_line_o`` in ``wr_epoch_o`` presented in this
                              cycle is taken
``wr_line_o``,           out  line and epoch of the gather register
``wr_epoch_o``
``wr_valid_i``,          in   a beat, presented only while ``wr_ready_o`` is high and for
``wr_i``                      that line and epoch
``wr_ready_next_o``,     out  ``wr_ready_o``, ``wr_line_o`` and ``wr_epoch_o`` of the next
``wr_line_next_o``,           cycle, from which the capture unit forms its W ``ready``
``wr_epoch_next_o``           register
=======================  ===  ==========================================================

The capture unit sends a head request for a plain cacheable write at the head
of its AW queue, or arriving, whose line and epoch are not those of the port.
The request is also held in a boundary register of the store buffer, whose
copy the refusals and the stages of the lookup compare. A held result or the
result of a lookup is chosen in the cycle before it is applied, while its head
request waits, and is applied from registers: the gather register
takes the new line, the old one goes to its flush queue, and the port shows
the new line in the same cycle. A result is chosen only while ``perm_i`` is
high, so no line is allocated for a write that a marker has already moved into
the next epoch. An allocation is chosen only if the quota permits it in the
cycle it is applied. That permission is formed in the choosing cycle from the
three cases of ``may_alloc_i`` and ``may_borrow_i``, the allocation of that
cycle and any held set-full refusal, all taken from registers before a discard
can cancel them. It therefore never permits more than the registered
permission of the next cycle.

The chosen line is shown on ``wr_ready_next_o`` in the choosing cycle, and the
capture unit may accept a beat for it on that alone. The result is therefore
applied in the next cycle whatever ``perm_i`` and the quota do then, and
``wr_ready_o``, ``wr_line_o`` and ``wr_epoch_o`` always equal the next-cycle
outputs of the cycle before. A discard of the pair in the cycle of the swap is
the one exception: the swap is dropped and ``wr_ready_o`` is low. The pair is
halted in that cycle, so the capture unit presents no beat.

A marker can move the waiting write into the next epoch in the cycle its line
is applied. The line is then swapped in for the closing epoch and stays empty
unless a beat of that epoch arrives in the same cycle. A line swapped in while
an epoch-end flush is requested or pending is pushed out in the next cycle as
well, unless its epoch is later than that of the line it replaces, so the
closing epoch leaves no line in the gather register. A swapped-in line has no
span until its first beat merges. An allocated line that leaves with no beat is
written as a single beat without strobes at beat 0, and a hit keeps the span
already stored.

An accepted beat enters a boundary register and merges into the gather
register in the next cycle, and fwd sees it from that cycle. The epoch-end
flush passes through the same boundary behind the epoch's last beat, so it
cannot overtake it. Each pair has a discard count of two bits, advanced by
every discard of the pair. Every entry of the boundary registers, of the
lookup pipeline and of the held results carries the count of the cycle it was
made in. An entry whose count is stale, or that meets a discard of its pair,
is dropped before it writes any state, so no line is allocated or swapped in
for a pair in the cycle of its discard.

Quota
=====

A pair's line count covers its open, committed and draining lines. An
allocation is permitted when any of these grants holds:

===========  ===================================================================
Grant        Condition
===========  ===================================================================
reserved     count below the 128 reserved lines, and a line of the buffer is free
pool         count below PAIR_LINE_LIMIT, and the lines held by all pairs stay
             below the buffer size when every active pair's reservation is
             counted as held in full
borrowed     PAIR_BORROW.borrow_en set, borrowed lines below borrow_limit, no
             pair starved, and a line of the buffer is free
===========  ===================================================================

The quota unit registers its permission, and the store buffer registers it
again at its boundary, so a permission is used two cycles after the counts it
was formed from. The quota unit counts the allocation of the cycle in which
it forms the permission, and gives the permission for three cases of the
allocation in the cycle between, one of which the store buffer selects:

=========  =============================================================
Case       Counted in addition
=========  =============================================================
none       nothing
own        one line of the pair itself, also against its borrow limit
other      one line of another pair, as if above that pair's reservation
=========  =============================================================

Reserved and pool grants and the borrow grant are given apart. The store
buffer takes no borrow grant in the cycle after any set-full refusal, which
may start a starvation that the permission in use has not seen. The block
allocates at most one line a cycle, so no case leaves a line uncounted and no
two pairs take the last line of the pool.

A reservation is idle while its pair is inactive (disabled or fenced). Only the
lines that an inactive pair still holds count against the pool, so its unused
reservation serves the pool and borrowing. An active pair's reservation counts
in full even while the pair holds fewer lines.

A pair is starved while it holds fewer than its reserved lines and a write of
it waits refused with every way of its set held (set full, which includes a
full buffer). It stays starved until it allocates a line, holds its
reservation, has its uncommitted epochs discarded or becomes inactive. A
refusal by the set rule or by quota does not starve a pair. While any pair is
starved no pair borrows,
each pair that holds borrowed lines closes its epoch with the margin, and the
drain serves the pairs that hold borrowed lines ahead of all other pairs (see
Manager port). A free or a discarded line of a pair pays back its borrowed
lines first.

The return of borrowed lines is bounded under three assumptions:

* the manager port takes every AW and W beat in the cycle it is offered and
  gives the B response of a write burst at most L_B cycles after its
  last W beat (the write response latency),
* each uncommitted epoch of a borrower commits, or is discarded, at most
  T_S cycles after its close is requested, or after its predecessor
  commits when the predecessor is still closing then, where T_S is the
  largest PAIR_TIMEOUT of the borrowers (the stall timeout),
* the borrowers hold at most B borrowed lines in all, where B is the sum of
  their PAIR_BORROW.borrow_limit.

A pair that becomes starved in cycle t is no longer starved, or no pair holds
a borrowed line, by this cycle::

   t + 2 T_S + 4 B + (ceil(B / 32) + 3) L_B + 512

Lines that other pairs took from the pool while the owner was inactive
are not borrowed lines, and they return as they drain.

The watermark closes the epoch with the margin when cap minus count is at most
PAIR_HEADROOM.headroom, where cap is the larger of these two:

* the reserved lines, or fewer if fewer lines are not held by other pairs,
* PAIR_LINE_LIMIT, or fewer if fewer lines are not held by other pairs with
  every active reservation counted in full.

Borrowable lines are not part of cap.

Performance
===========

=======================================================  ============================================================
Target                                                   Figure
=======================================================  ============================================================
Restart after detection                                  100 cycles
Drain port use while committed data waits                90% of write beats
Healthy pair's drained bytes per 10,000 cycles           within 5% of its weight share (0.95 to 1.05 times the share)
Fatal error to NMI / fault_n                             24 / 48 cycles
Write acceptance, one pair, within a line                1 beat per cycle
Write acceptance, one pair, consecutive lines            1 beat per cycle, one cycle more at each new line
New-line lookups, all pairs                              1 per cycle
=======================================================  ============================================================

The set rule bounds the number of uncommitted lines a pair can hold in one set.
With four active pairs every pair holds at most one uncommitted line per set,
and with three at most two. For stores scattered at random over lines, an
epoch with four active pairs closes after about 20 new lines, the expected
number before two lines share a set among 256. Every epoch needs its 80-word
checkpoint, so a pair commits at most about 20 lines per 80 cycles, or 0.25
lines per cycle, and less while the lines of its closing epoch still hold
their sets. A pair with half the drain weight is owed 0.5 beats per cycle, so
for single-beat scattered stores with four active pairs the weight share is
not reached. With three active pairs an epoch holds about 65 lines before a
third line meets a set, so the rule alone allows about 0.8 lines per cycle.

A second bound holds whatever the number of active pairs. A core presents its
next request only after the previous one is accepted (rule K1), and a beat for
a line that the pair does not hold and that no held lookahead result serves
waits three cycles when the lookup reads its set on arrival and four when it
waits in the boundary register. One pair therefore gets at most one such line
every four cycles, 0.25 beats per cycle for single-beat stores. A pair
whose weight share is above that, such as 4/7 of the port in use case 2, does
not reach its share with single-beat stores to scattered lines. Stores that
fill lines, or that walk through consecutive lines, are limited by neither
bound, and lose one cycle at each new line.

Protocol models
===============

Two Murphi models check the protocols. They are run by ``make model`` outside
the regular test targets.

=======================  =========================================  ============  ========  =======
Model                    Scope                                      States        Time      Result
=======================  =========================================  ============  ========  =======
commit and replay        two pairs, messages of commit, rollback,   3,875,890     48 s      passed
                         drain, I/O log and interrupt log
store buffer pipeline    one set of 4 ways, two pairs, two tags,    3,373,807     188 s     passed
                         cycle by cycle, lookahead
=======================  =========================================  ============  ========  =======

Times are wall-clock times of the multi-threaded verifier, measured while
other jobs shared the machine, and vary with its load.

The commit and replay model runs two pairs through short programs (four
instructions with a device read for pair 0, one store for pair 1) with a
budget of two instructions, a close margin of one, a skew of one, up to two
upsets, one refused allocation and one interrupt. Each receiver raises an
error for a message its state does not expect. It checks that no byte of a
failed epoch drains, that every committed store drains exactly once, that each
device read issues once and a replay returns the logged value, that an
interrupt is taken once per committed history and at its logged count, that no
interrupt is lost, that the checkpoints of a fault-free epoch agree, and that
the model never stops short of its end state. It
leaves out data values, coalescing, quotas, shared atomics, device writes, the
fence after three retries and cycle timing.

The store buffer model has the line state, owner, epoch, tag, same-tag and
older-copy masks, pins and a written flag for each way, a gather register per
pair, a held lookahead result for pair 0, the two-stage flush, the drain and
one fwd read. Each step is one clock:
the pipeline stages advance in hardware order and at most one outside event
(a write, a marker, a commit, a mismatch, a drain pick or response, a fwd
lookup or return, a lookahead) occurs. A lookahead runs only in a cycle in
which no presented write needs the lookup, for the other tag in the epoch of
the pair's gather register, and a held result is dropped by every allocation,
free, refusal, commit and discard. It checks the owner and epoch of every open
line, the same-tag masks (each names every live copy and only live copies),
that a held result when taken still names a free way that keeps the set rule
or the pair's own open line, that memory equals the committed image once the buffer is
empty, that every fwd read returns its own bytes and one committed image, and
that the model never stops short of an empty buffer. Pair 0 writes three
times and pair 1 once, and the byte written alternates with each write of a
pair while the line is chosen freely. It leaves out quotas, more than one
read in flight, bank port conflicts other than flush against flush, two
outside events in one cycle, the three cycles of the lookup (a lookup and a
lookahead each take one step), lookahead by pair 1, and a held result taken in
the same cycle as a lookup of another pair. With the drop on allocation left
out, the model stops in the first second at a held way that is no longer free,
and with the drop on free left out, at a same-tag mask that names a freed way.

These rules were settled with the models and are stated above: K10 and Q6
(an interrupt at a close in front), Q3 and Q4 (the interrupt log keyed by count), the fwd overlay covering
the pair's flushes in flight, the written flag of a new line, and a write
offered to the buffer only below the limit. Two rules are kept although the
model found no failure without them, because it allows one outside event per
cycle: commit waits for every flush of a line of its epoch, not only the
flush of the gather register, and discard cancels the pair's flushes in
flight. K1 (a request waits for the previous acceptance) came from an early
version of the store buffer model, which now assumes it.
