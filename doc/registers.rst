Registers
=========

The registers are reached through a 32-bit APB4 subordinate port with PREADY
and PSLVERR. Offsets are byte offsets from the base of the port and every
register is 32 bits wide at a word-aligned offset. The software header
``sw/eb_regs.h`` gives the same offsets, field masks and reset values.

Access
------

The port registers every request signal before it is decoded, so a transfer
takes one wait state and completes in its second access cycle. The RAS window
takes two wait states. Read data is taken in the first access cycle, so a
counter or status register returns its value of that cycle. A write takes
effect at the end of the access phase. Byte strobes (PSTRB) are honoured, and bytes whose strobe is
low keep their value. Reserved bits read as zero and ignore writes. PPROT is
not checked.

PSLVERR is asserted, and a write then has no effect at all, in these cases:

* the address is not in the map, is not word aligned, or is at or above 0x1000
* a write to a read-only register
* a write that would change a locked field while LOCK is set
* a pair field at or above the number of pairs (IRQ_ROUTE, ERR_INJECT, RAS_CTRL)
* an access that the RAS unit refuses (see RAS registers)

An address that is not word aligned is refused by the port after one wait
state, also in the RAS window.

A write that leaves every locked field at its current value is accepted after
LOCK is set, so a read-modify-write of PAIR_CTRL can still change the enable
bit. While the reset is asserted PREADY is low and no transfer completes. A
transfer whose setup phase is in the first cycle after the reset is served.

Access types used in the tables:

======  ==============================================================
Type    Meaning
======  ==============================================================
RO      read only, a write gets PSLVERR
RW      read and write
W1P     writing 1 gives a one-cycle pulse, reads as 0
W1S     writing 1 sets the bit until the next reset, writing 0 is ignored
RWC     read and write, cleared by hardware when the operation is done
======  ==============================================================

A field marked L in the lock column is read-only once LOCK is set, and only reset
clears LOCK.

Block registers
---------------

======  ========  =======  ==========  ======  ===========  ====  ==============================
Offset  Register  Bits     Field       Type    Reset        Lock  Description
======  ========  =======  ==========  ======  ===========  ====  ==============================
0x000   ID        31:0     id          RO      0x4542_0100        block identifier
0x004   CONFIG    3:0      pairs       RO      build              number of pairs (4 or 1)
0x004   CONFIG    15:4     sets        RO      build              store buffer sets (256 or 64)
0x004   CONFIG    19:16    ways        RO      4                  store buffer ways
0x008   LOCK      0        lock        W1S     0                  configuration lock
======  ========  =======  ==========  ======  ===========  ====  ==============================

Pair registers
--------------

Pair p has its registers at 0x100 + 0x40 * p. Only the pairs of the build are
mapped, so in the small build 0x140 to 0x1FF get PSLVERR. Offsets in the table
are relative to the pair base.

======  ===============  =======  =============  ======  =========  ====  ============================================
Offset  Register         Bits     Field          Type    Reset      Lock  Description
======  ===============  =======  =============  ======  =========  ====  ============================================
0x00    PAIR_CTRL        0        enable         RW      0                pair enable
0x00    PAIR_CTRL        1        fence_clear    W1P     0                restarts a fenced pair as after reset
0x00    PAIR_CTRL        7:4      domain         RW      p          L     domain of the pair for the firewall
0x04    PAIR_BUDGET      23:0     budget         RW      1024             epoch instruction budget
0x08    PAIR_WEIGHT      7:0      weight         RW      1          L     drain weight, a quantum of 4 beats per unit
0x0C    PAIR_CREDITS     5:0      credits        RW      8          L     manager reads outstanding
0x10    PAIR_LINE_LIMIT  10:0     line_limit     RW      128        L     line limit in the shared pool
0x14    PAIR_BORROW      10:0     borrow_limit   RW      0          L     lines borrowed from idle reservations
0x14    PAIR_BORROW      16       borrow_en      RW      0          L     borrowing enable
0x18    PAIR_HEADROOM    7:0      headroom       RW      24               watermark headroom in lines
0x1C    PAIR_TIMEOUT     15:0     timeout        RW      4096             compare stall timeout in cycles
0x20    PAIR_STATUS      0        enabled        RO      0                enabled
0x20    PAIR_STATUS      1        fenced         RO      0                fenced
0x20    PAIR_STATUS      2        halted         RO      0                cores halted
0x20    PAIR_STATUS      3        restoring      RO      0                checkpoint restore in progress
0x20    PAIR_STATUS      7:4      epoch          RO      0                current epoch number
0x20    PAIR_STATUS      9:8      retries        RO      0                failed replays of the current epoch
0x20    PAIR_STATUS      26:16    lines          RO      0                store buffer lines held
0x24    PAIR_COMMITS     31:0     commits        RO      0                committed epochs, wraps
0x28    PAIR_ROLLBACKS   31:0     rollbacks      RO      0                rollbacks, wraps
0x2C    PAIR_DRAINED_LO  31:0     drained_lo     RO      0                bytes written on the manager port
0x30    PAIR_DRAINED_HI  31:0     drained_hi     RO      0                high word latched by the last LO read
======  ===============  =======  =============  ======  =========  ====  ============================================

The line limit resets to the number of lines divided by twice the number of
pairs, which is 128 in both builds. Line counts are 11 bits wide in the large
build and 9 bits wide in the small build, so in the small build bits 10:9 of
PAIR_LINE_LIMIT and PAIR_BORROW and bits 26:25 of PAIR_STATUS read as zero and
ignore writes. A weight of 0 is served as a weight of 1.
Credits above 32 are accepted, and the 32 read trackers of the manager port
then bound the pair instead.

The drained byte count is 64 bits wide. A read of PAIR_DRAINED_LO returns the
low word and latches the high word of the same value, which a later read of
PAIR_DRAINED_HI returns. Software reads LO first. Every byte written with its
strobe set on the manager port counts once, for lines and device writes alike.

The commit, rollback and drained byte counters count from reset. A
fence_clear restarts the pair's epochs but leaves its counters as they are.
Enable and domain take the values written with fence_clear.

Firewall registers
------------------

Region r has its registers at 0x400 + 0x10 * r, for r from 0 to 15. Every
field is locked. An address belongs to a region when the region is enabled and
its 4 KB page number (address bits 39:12) lies between base and limit, both
inclusive. The lowest-numbered region that holds the address decides, and the
access is allowed when the allow bit of the owning pair's domain is set. An
address in no enabled region is refused.

======  =========  =======  ======  ====  =====  ====  =====================================
Offset  Register   Bits     Field   Type  Reset  Lock  Description
======  =========  =======  ======  ====  =====  ====  =====================================
0x0     FW_BASE    27:0     base    RW    0      L     first page, address bits 39:12
0x4     FW_LIMIT   27:0     limit   RW    0      L     last page, address bits 39:12
0x8     FW_ALLOW   15:0     allow   RW    0      L     one bit per domain
0xC     FW_ATTR    0        en      RW    0      L     region enable
0xC     FW_ATTR    1        device  RW    0      L     device region
0xC     FW_ATTR    2        shared  RW    0      L     shared region for atomics
======  =========  =======  ======  ====  =====  ====  =====================================

Interrupt routing
-----------------

Input i has its routing register IRQ_ROUTE at 0x800 + 4 * i, for i from 0 to
63. Routing is not locked.

======  ==========  =====  ======  ====  =====  ====  ==================================
Offset  Register    Bits   Field   Type  Reset  Lock  Description
======  ==========  =====  ======  ====  =====  ====  ==================================
0x0     IRQ_ROUTE   0      en      RW    0            input enable
0x0     IRQ_ROUTE   9:8    pair    RW    0            pair that takes the interrupt
======  ==========  =====  ======  ====  =====  ====  ==================================

Error injection
---------------

ERR_INJECT at 0xA00 arms a one-shot fault. The flip goes into the next write
into the target array of the chosen pair and core after the arming write, and
the arm bit clears when it has happened. The store buffer and its two tag RAMs
serve every pair and core and ignore both fields. A tag word has 34 bits, so for
targets 8 and 9 bit_pos is taken modulo 34, and a double flip wraps from bit 33
to bit 0. Target values 10 to 15 arm
nothing. A write while armed replaces the pending
injection. A forced mismatch is raised by the compare unit of the chosen pair
once per arming. The error that follows is recorded by the RAS unit like any
other. A single flip in a tag is recorded at most once, as a corrected store buffer
error whose address is the first byte of the line, when the tag is written
back after its first read (interface specification, Tag errors). A double
flip in a tag is recorded at every read of its set until the line is removed.

======  ==========  =====  ==========  ====  =====  ====  ===========================================
Offset  Register    Bits   Field       Type  Reset  Lock  Description
======  ==========  =====  ==========  ====  =====  ====  ===========================================
0xA00   ERR_INJECT  0      arm         RWC   0            injection armed
0xA00   ERR_INJECT  7:4    target      RW    0            target array, see below
0xA00   ERR_INJECT  9:8    pair        RW    0            target pair
0xA00   ERR_INJECT  12     core        RW    0            0 main core, 1 checker
0xA00   ERR_INJECT  13     double_bit  RW    0            flip two bits instead of one
0xA00   ERR_INJECT  22:16  bit_pos     RW    0            position of the first flipped bit
======  ==========  =====  ==========  ====  =====  ====  ===========================================

=====  ===============================
Value  Target
=====  ===============================
0      none
1      store buffer
2      checkpoint store
3      compare skew FIFO
4      read replication FIFO
5      I/O log
6      forced compare mismatch
7      interrupt log
8      store buffer tag RAM of the write lookup
9      store buffer tag RAM of fwd
=====  ===============================

RAS window
----------

Offsets 0xC00 to 0xFFF are passed to the RAS unit with the low 10 address
bits and the byte strobes. The access takes two wait states, and its read data
and PSLVERR come from the RAS unit. A read takes its value in the second access
cycle, and a write takes effect at the end of that cycle, the cycle before
PREADY. Its registers are
listed under RAS registers.
