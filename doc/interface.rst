=====================================
Tokoroa-SCU Interface Specification
=====================================

.. sectnum::

Design
======

Tokoroa-SCU supervises a traction elevator drive. Two sin/cos encoders are
trimmed and converted to binary angles by two diverse atan2 channels. The
angles are unwrapped into multi-turn positions and speeds and cross-checked.
A windowed watchdog with challenge-response tokens supervises the software,
and the system clock (clk_sys, 333 MHz) and the reference clock (clk_ref,
25 MHz, separate oscillator) measure each other. Any fault de-energizes the
brake and safety-chain drivers at once (stage one). If software does not
complete the recovery sequence within a programmed delay, a system reset is
requested (stage two).

The block has two clock domains. The system domain holds the sample path, the
system register bank and the fast output path. The reference domain holds the
watchdog, the challenge-response unit, the escalation state machine, the
reference register bank and the reset request. Either domain can de-energize
the outputs on its own. Each output pin is the AND of a system register and
the reference enable, so a dead clock in either domain still drops the pins.

The arithmetic of the two atan2 channels is specified in the CORDIC channel
datasheet (doc/atan2_cordic.rst) and the reciprocal-multiply-arctangent
channel datasheet (doc/atan2_rma.rst).

Parameters and Build Options
============================

The top-level parameters of ``tks_scu`` are listed below. Every combination of
the three options at SAMPLE_W = 18, and SAMPLE_W in {10, 16, 18, 24} with every
option present, is a supported build.

============== ========= ======= ==========================================================
Parameter      Range     Default Effect
============== ========= ======= ==========================================================
SAMPLE_W       10 to 24  18      Width W of encoder samples and of the binary angle
HAS_DIVERSE    0, 1      1       1 builds the reciprocal-multiply-arctangent channel B,
                                 0 builds a second CORDIC in its place
HAS_CHAL_RESP  0, 1      1       1 builds the challenge-response unit, 0 makes the kick
                                 a fixed key write
HAS_ENC1       0, 1      1       1 builds the second encoder front end, 0 feeds channel B
                                 from encoder 0 and holds enc1_ready_o low
============== ========= ======= ==========================================================

Channel A is always a CORDIC on encoder 0. Channel B takes encoder 1 when
HAS_ENC1 = 1 and encoder 0 otherwise. With HAS_DIVERSE = 0 and HAS_ENC1 = 0
channel B is absent, because a second CORDIC on the same samples would repeat
channel A exactly. In that build the cross-check is absent and the
disagreement fault cannot occur. Registers of an absent unit read as zero and
ignore written values.

Ports
=====

The ports are listed below. W stands for SAMPLE_W. Samples and angles are two's
complement.

================ ===== ====== ======== ===============================================
Port             Dir   Width  Domain   Function
================ ===== ====== ======== ===============================================
clk_sys_i        in    1               System clock, 333 MHz
rst_sys_ni       in    1      async    System reset, active low
clk_ref_i        in    1               Reference clock, 25 MHz
rst_ref_ni       in    1      async    Reference (power-on) reset, active low
paddr_i          in    12     sys      APB4 address
psel_i           in    1      sys      APB4 select
penable_i        in    1      sys      APB4 enable
pwrite_i         in    1      sys      APB4 write
pwdata_i         in    32     sys      APB4 write data
pstrb_i          in    4      sys      APB4 write strobes
pprot_i          in    3      sys      APB4 protection, ignored
pready_o         out   1      sys      APB4 ready
prdata_o         out   32     sys      APB4 read data
pslverr_o        out   1      sys      APB4 error
enc0_valid_i     in    1      sys      Motor encoder sample valid
enc0_sin_i       in    W      sys      Motor encoder sine
enc0_cos_i       in    W      sys      Motor encoder cosine
enc0_ready_o     out   1      sys      Motor encoder ready
enc1_valid_i     in    1      sys      Governor encoder sample valid
enc1_sin_i       in    W      sys      Governor encoder sine
enc1_cos_i       in    W      sys      Governor encoder cosine
enc1_ready_o     out   1      sys      Governor encoder ready
door_open_i      in    1      async    Car door open contact, 1 = open
brake_en_o       out   2      both     Brake driver outputs, 1 = energized
chain_en_o       out   2      both     Safety-chain driver outputs, 1 = energized
brake_fb_i       in    2      async    Brake driver readback
chain_fb_i       in    2      async    Safety-chain driver readback
nmi_o            out   1      sys      Non-maskable interrupt, level
sys_rst_req_o    out   1      ref      System reset request, active high
================ ===== ====== ======== ===============================================

Clocks and Resets
=================

Reset Behaviour
---------------

rst_sys_ni must stay low for at least 1 ns. Its fall is held by a flop, so that
a pulse is seen also when it meets no clk_sys edge or arrives while clk_sys is
stopped. Counting clk_sys rising edges from that fall, the system domain enters
reset at the second edge. It leaves reset at the first edge, from the fourth
on, that follows an edge at which rst_sys_ni is high. After a pulse that meets
at most one edge the encoder ready outputs are therefore low after the second,
third and fourth edges. A further fall before the last cycle of the reset is
not held, so a further pulse that is low at no edge does not move the exit. A
further fall in the last cycle, the one that ends with the exit edge, is held
and starts a new reset by the same rule, so the domain leaves reset at the exit
edge and enters it again at the next. A rise within about 0.1 ns of the edge
that begins the last cycle can be taken either way, as a rise before that edge
or as a further fall in the last cycle. The system reset is asserted from a
clk_sys flop so that the fault record, which survives a system reset, never
sees an asynchronous change on its inputs. The output registers of the brake
and chain drivers and the NMI flag are the exception. They are cleared
asynchronously by rst_sys_ni itself and load their reset values until the
system domain has left reset. The reference domain enters reset asynchronously
when rst_ref_ni falls and leaves it two clk_ref cycles after it rises.

The effect of each reset alone is listed below.

============ ================================================= ==================================
Reset        Clears                                            Keeps
============ ================================================= ==================================
rst_sys_ni   Sample path, positions and their reference,       System fault record, the request
             system registers, locks and key, output commands, and payload of the bridge,
             NMI, the system half of the bridge (wait state,   the backup reset timer, the
             timeout)                                          system-side meter and the monitor
                                                               copies (section 11.5), the whole
                                                               reference domain
rst_ref_ni   Reference domain, reference registers and lock,   Every other part of the system
             escalation state, system fault record, bridge     domain, including the system
             request and payload, backup reset timer           registers, locks, sample path and
                                                               NMI (section 11.4)
============ ================================================= ==================================

After either reset the outputs are de-energized, because the system output
commands and the reference enable both reset to zero. A rst_sys_ni pulse of at
least the minimum low time (including one that meets no clk_sys edge or arrives
while clk_sys is stopped) drives brake_en_o and chain_en_o low at once, and
they stay low until the next accepted ARM write. No port accepts a transfer
while the logic behind it is in reset. The encoder ready outputs are low while
the system domain is in reset. An APB access to the reference bank is refused
at once with PSLVERR while the reference domain is in reset, and until two
clk_sys cycles after the reference domain has left reset. An APB access while
the system domain is in reset completes at once with PSLVERR and has no effect.

Crossings
---------

Every crossing between the domains passes a two-flop synchronizer or the
bridge. The system fault summary and the system-ready level cross to the
reference domain as levels. The armed level and the stage level cross to the
system domain as levels. The clock meters exchange Gray counters. The only
place where the domains meet without a synchronizer is the AND gate of each
output pin.

A level launched at a clk_sys edge is taken by the first flop of its
synchronizer at the first clk_ref rising edge after that edge. It appears at
the synchronizer output one clk_ref edge later, and the reference logic acts
on it at the edge after that. The crossing paths are constrained to one
clk_sys period (3 ns), so a clk_ref edge less than 3 ns after the launch may
take the level or leave it to the next edge. This window is the only
uncertainty in the arrival of a level. The armed and stage levels reach the
system side in the same way, at the second clk_sys edge after the clk_ref edge
that changes them.

Register Access
===============

APB Protocol
------------

The APB4 port runs on clk_sys. The lower half of the 4 KB space (0x000 to
0x7FF) is the system bank and the upper half (0x800 to 0xFFF) is the reference
bank. Every register is 32 bits wide and word aligned. A write with PSTRB other
than 0xF is refused. PPROT is ignored. An access to an unmapped address is
refused and reads zero. An address with PADDR[1:0] other than zero is
unmapped.

System registers answer with no wait state. PREADY is high in the first cycle
of the access phase, and a write takes effect at the clock edge that ends it.

A refused access completes with PSLVERR high and has no effect, except that a
refused protected write still consumes a pending unlock, and a protected write
made without a pending unlock sets ERR.KEY_ERR whatever else refuses it.
PRDATA is zero in every cycle except one that completes an error-free read, so
a refused read and every write return zero.

Write Keys
----------

Registers marked P in the maps are protected. A write of 0x5AFE_C0DE to KEY
enables exactly one following write to a protected register, in either bank.
Any other value written to KEY withdraws a pending unlock. The next write to a
protected register consumes the unlock, whether or not that write is then
accepted. A protected write without a pending unlock is refused with PSLVERR.
Reads and writes to unprotected registers neither need nor consume the unlock.

Locks
-----

Each bank has a lock register with one bit per register group. A lock bit is
set by writing one and is cleared only by the reset of its bank. A write to a
register of a locked group is refused with PSLVERR. A bank is locked when all
four of its lock bits are set. The reference lock lives in the reference domain,
so it survives a system reset.

Reference Bank Bridge
---------------------

Accesses to the reference bank pass through the bridge. The system half holds
PREADY low until the reference side has performed the access and its
acknowledge has returned. The request is a toggle with a two-bit tag and the
access bundled beside it. The acknowledge echoes the tag with the read data and
the error flag, so every response is matched to its request.

The timing of a bridged access is fixed as follows. The request toggle flips at
the clk_sys rising edge that ends the first cycle of the access phase. The
reference side performs the access at the third clk_ref rising edge after that
flip (two synchronizer flops and one decision cycle). A bridged write takes
effect at that edge, and every decision about it (kick, ARM, RECOVER, lock) is
made with the reference state just before that edge. A bridged read returns
the reference state just before the edge that performs it. The acknowledge
toggle flips at the same edge. PREADY is high, with the response, in the
clk_sys cycle that begins at the edge where the second system synchronizer flop
takes the new acknowledge.

Every access is performed at most once, and a reset of either half never
creates an access. The system half refuses a reference access at once (PSLVERR
in the first access cycle) in these cases:

* the reference domain is in reset, as seen through its reset synchronizer;
* the reference clock is judged out of range or missing (section 10);
* the bridge is not in step, which follows a timeout or a reset of the system
  half while a request was outstanding.

The bridge is in step when the synchronized acknowledge toggle equals the
request toggle. Counting the first access-phase cycle as cycle 0, an access
that has not completed by cycle 255 ends in that cycle with PSLVERR and sets
ERR.TIMEOUT. Its request stays outstanding. If the reference side performs it
later, ERR.LATE is set and LATE_ADDR holds its address. An access that is
waiting when the reference clock is judged bad ends at once with PSLVERR,
without ERR.TIMEOUT, and sets ERR.LATE if the reference side has performed it
or performs it later. An access waiting when the reference domain enters reset ends at once
with PSLVERR and is never performed, so it sets neither flag. An access
abandoned by a system reset is performed at most once and its response is
discarded, without ERR.LATE. Reads of the reference bank have no side effects. A reference access
can therefore never hang the bus.

Bundled System State
--------------------

Every bridged access carries a snapshot of the system bank, taken when the
request toggle flips. The reference side decides ARM and RECOVER on it.

============= =====================================================================
Field         Meaning
============= =====================================================================
record_empty  No cause is latched in the system fault record
bank_locked   All four system lock bits are set
crc_good      The system configuration CRC is good (section 12)
key_ok        The write is to a protected reference register and an unlock was
              pending, which this write consumes
============= =====================================================================

System Register Map
===================

The system bank is listed below. In the access column, RO is read-only (a
write is refused), RW is read-write, WO is write-only (reads return zero), W1C
clears each bit written as one, and P marks a protected register. The group
column names the lock bit that guards the register, and C marks a word covered
by the configuration CRC.

=========== ================= ====== ====== ===== ============= ==============================================
Offset      Name              Access Group  CRC   Reset         Fields
=========== ================= ====== ====== ===== ============= ==============================================
0x000       ID                RO                  0x544B5355    Block identifier
0x004       HWCFG             RO                  build         [4:0] SAMPLE_W, [8] HAS_DIVERSE,
                                                                [9] HAS_CHAL_RESP, [10] HAS_ENC1
0x008       KEY               RW                  0             Write: unlock value. Read: [0] unlock pending
0x00C       LOCK              RW P                0             [0] ENC, [1] MOTION, [2] MON, [3] CRC, set only
0x010       ERR               W1C                 0             [0] KEY_ERR, [1] LATE, [2] TIMEOUT
0x014       LATE_ADDR         RO                  0             [11:0] address of the last late completion
0x018       CMD               RW P                0             [0] BRAKE, [1] CHAIN, 1 = energize
0x01C       SWTRIP            WO                                [0] write one to trip
0x020       CAUSE             W1C                 0 (por)       System cause record, section 11.1
0x024       NMI               W1C                 0             [0] NMI pending
0x028       STATUS            RO                                Section 6.2
0x02C       PIN_STATUS        RO                                [1:0] brake output registers,
                                                                [3:2] chain output registers,
                                                                [5:4] brake readback, [7:6] chain readback
0x030       CRC_REF           RW P   CRC          0             Expected configuration CRC
0x034       CRC_VALUE         RO                  0             CRC of the last completed pass
0x038       CRC_STATUS        RO                  0             [0] GOOD, [1] VALID
0x03C       ZONE_CENTER       RW P                0             Door-zone center, position A units
0x040       MOTION_CMD        WO P                              [0] PRESET_A, [1] PRESET_B, [2] ALIGN
0x044       PRESET_A          RW P                0             Preset value of position A
0x048       PRESET_B          RW P                0             Preset value of position B
0x04C       POS_A             RO                  0             Position A
0x050       POS_B             RO                  0             Position B
0x054       SPEED_A           RO                  0             Speed A, saturated to 32 bits
0x058       SPEED_B           RO                  0             Speed B, saturated to 32 bits
0x05C       XC_DIFF           RO                  0             Last cross-check difference, saturated
0x060       ALIGN_ADJ         RO                  0             Alignment correction
0x064       ANGLE_A           RO                  0             Last valid angle of channel A, sign-extended
0x068       ANGLE_B           RO                  0             Last valid angle of channel B, sign-extended
0x100       ENC_CTRL          RW P   ENC    C     0             [0] ENC0_EN, [1] ENC1_EN
0x120+0x20n ENCn_SIN_OFS      RW P   ENC    C     0             [23:0] sine offset, signed
0x124+0x20n ENCn_COS_OFS      RW P   ENC    C     0             [23:0] cosine offset, signed
0x128+0x20n ENCn_GAIN         RW P   ENC    C     0x80008000    [15:0] sine gain, [31:16] cosine gain
0x12C+0x20n ENCn_AMP_MIN      RW P   ENC    C     0x04000       [17:0] amplitude window minimum
0x130+0x20n ENCn_AMP_MAX      RW P   ENC    C     0x18000       [17:0] amplitude window maximum
0x134+0x20n ENCn_INV_LIMIT    RW P   ENC    C     4             [15:0] consecutive invalid samples allowed
0x138+0x20n ENCn_STALE_LIMIT  RW P   ENC    C     0xFFFFFF      [23:0] stale limit in clk_sys cycles
0x200       SPEED_K           RW P   MOTION C     4             [3:0] speed filter shift k
0x204       OVERSPEED         RW P   MOTION C     0xFFFFFFFF    Overspeed limit on abs(speed A)
0x208       STANDSTILL        RW P   MOTION C     0x10000       Standstill limit on both speeds
0x20C       RATIO             RW P   MOTION C     0x01000000    Channel B ratio, unsigned, 24 fraction bits
0x210       XC_OFFSET         RW P   MOTION C     0             Cross-check offset, signed
0x214       XC_TOL            RW P   MOTION C     0             [15:0] encoder tolerance
0x218       XC_DEBOUNCE       RW P   MOTION C     4             [15:0] disagreements allowed in a row
0x21C       ZONE_HALF         RW P   MOTION C     0             Door-zone half width
0x300       SETTLE            RW P   MON    C     16            [15:0] readback settle time, clk_sys cycles
0x304       REFCLK_INTERVAL   RW P   MON    C     1024          [15:0] meter interval, clk_sys cycles
0x308       REFCLK_MIN        RW P   MON    C     0             [15:0] minimum clk_ref count per interval
0x30C       REFCLK_MAX        RW P   MON    C     0xFFFF        [15:0] maximum clk_ref count per interval
0x310       REFCLK_MISS       RW P   MON    C     32            [7:0] missing-edge limit, clk_sys cycles
0x314       BACKUP_DELAY      RW P   MON    C     0xFFFFFFFF    Backup stage-two delay, clk_sys cycles
0x318       BACKUP_PULSE      RW P   MON    C     16            [15:0] backup reset pulse, clk_sys cycles
=========== ================= ====== ====== ===== ============= ==============================================

In both banks unused bits read as zero and are ignored on write, so the write
rules judge each field alone (0x10000 written to ESC_DELAY is a write of zero
and is refused). With HAS_ENC1 = 0 the encoder 1 registers read as zero and
ignore written values, and ENC_CTRL bit 1 reads as zero. With channel B absent,
PRESET_B, POS_B, SPEED_B, XC_DIFF, ALIGN_ADJ, ANGLE_B, RATIO, XC_OFFSET, XC_TOL
and XC_DEBOUNCE read as zero and ignore written values. Registers of an absent
unit reset to zero instead of the listed value, so the CRC covers them as zero.
Key and lock rules apply to them unchanged.

Write Rules
-----------

The following rules refine the map.

* LOCK sets each bit written as one. Bits written as zero are unchanged. A
  LOCK write that sets no new bit has no effect and does not restart the CRC
  pass. The same holds for REF_LOCK.
* SWTRIP with bit 0 set presents the software-trip condition for one cycle,
  the cycle after the write takes effect. MOTION_CMD strobes reach the motion
  unit in the same way. The result of a MOTION_CMD is visible in POS_A, POS_B,
  ALIGN_ADJ and STATUS within eight clk_sys cycles after the write takes
  effect, so software waits that long before reading it back.
* A W1C write to CAUSE has no effect on a bit whose condition is present in
  that cycle, or on any bit while the synchronized armed level is high.
* MOTION_CMD with PRESET_A or PRESET_B set is refused while the synchronized
  armed level is high. ALIGN is refused unless channel B is present, both
  positions are referenced and the standstill condition holds, and also when
  XC_DIFF reads a saturated value (0x7FFFFFFF or 0x80000000) or
  ALIGN_ADJ + XC_DIFF would overflow the signed 32-bit range, because the next
  difference would then not be zero. A refused
  MOTION_CMD write has no effect at all. PRESET_B is ignored when channel B is
  absent.
* ZONE_CENTER is refused while the synchronized door contact is open.
* ZONE_CENTER and ALIGN_ADJ are runtime registers. They are outside the locks
  and the CRC. Each is stored with its complement, and a mismatch between a
  value and its complement presents the runtime-check condition.

Status Register
---------------

STATUS reports the system view of the block.

==== ================ ===========================================================
Bit  Name             Meaning
==== ================ ===========================================================
0    ARMED            Synchronized armed level
1    STAGE            Synchronized stage level (stage one or later)
2    SYS_READY        System-ready level sent to the reference domain
3    REF_RESET        The reference domain is in reset
4    REFCLK_OK        No reference clock range or missing-edge condition
5    BANK_LOCKED      All four system lock bits are set
6    CRC_GOOD         Configuration CRC good
7    REF_A            Position A referenced
8    REF_B            Position B referenced
9    DOOR_OPEN        Synchronized door contact
10   STANDSTILL       Standstill condition
11   BRIDGE_IN_STEP   Bridge in step
==== ================ ===========================================================

The system-ready level is high when the system domain is out of reset, the bank
is locked, the CRC is good, position A is referenced and, where channel B is
present, position B is referenced.

Reference Register Map
======================

The reference bank is listed below, with the columns of the system map.

=========== ================= ====== ====== ===== ============= ==============================================
Offset      Name              Access Group  CRC   Reset         Fields
=========== ================= ====== ====== ===== ============= ==============================================
0x800       REF_ID            RO                  0x544B5352    Reference bank identifier
0x804       REF_LOCK          RW P                0             [0] WDG, [1] MON, [2] CHAL, [3] CRC, set only
0x808       PRESCALE          RW P   WDG    C     0             [7:0] tick prescaler
0x80C       WDG_OPEN          RW P   WDG    C     0             [20:0] window open tick
0x810       WDG_CLOSE         RW P   WDG    C     16            [20:0] window close tick
0x814       ESC_DELAY         RW P   WDG    C     1             [15:0] stage-two delay in ticks
0x818       RST_PULSE         RW P   WDG    C     1             [7:0] reset pulse in ticks
0x81C       SYSCLK_INTERVAL   RW P   MON    C     64            [15:0] meter interval, clk_ref cycles
0x820       SYSCLK_MIN        RW P   MON    C     0             [19:0] minimum clk_sys count per interval
0x824       SYSCLK_MAX        RW P   MON    C     0xFFFFF       [19:0] maximum clk_sys count per interval
0x828       CHAL_SEED         RW P   CHAL   C     1             Challenge LFSR seed, never zero
0x82C       REF_CRC_REF       RW P   CRC          0             Expected reference configuration CRC
0x830       REF_CRC_VALUE     RO                  0             CRC of the last completed pass
0x834       REF_CRC_STATUS    RO                  0             [0] GOOD, [1] VALID
0x840       KICK              WO                                Watchdog token
0x844       ARM               WO P                              Write 0x41524D21 to arm
0x848       RECOVER           WO                                Recovery key sequence
0x84C       REF_CAUSE         W1C                 0             Reference cause record, section 11.1
0x850       ESC_STATUS        RO                  0             [2:0] state, [3] reference enable,
                                                                [4] reset request, [5] system ready,
                                                                [6] system fault, [7] watchdog running
0x854       WDG_COUNT         RO                  0             [20:0] tick count of the current window
0x858       CHALLENGE         RO                  0             Challenge of the current window
0x85C       SEQUENCE          RO                  0             Sequence number of the current window
0x860       SNAPSHOT          RO                  0             Status snapshot of the current window
0x864       ESC_TIMER         RO                  0             Ticks elapsed since stage-one entry
=========== ================= ====== ====== ===== ============= ==============================================

The reference bank refuses these writes with PSLVERR in addition to the key and
lock rules:

* WDG_CLOSE below 16 or above 2^20, and any write after which WDG_OPEN would
  exceed WDG_CLOSE;
* ESC_DELAY or RST_PULSE of zero;
* CHAL_SEED of zero.

With HAS_CHAL_RESP = 0, CHAL_SEED, CHALLENGE, SEQUENCE and SNAPSHOT read as
zero and CHAL_SEED ignores written values. The escalation state encoding is
SAFE = 0, ARMED = 1, STAGE1 = 2, STAGE2 = 3 and HALTED = 4.

Sample Path
===========

Encoder Front End
-----------------

Each front end accepts a sample when valid and ready are both high. Ready is
high from the first clk_sys edge after the system domain has left reset, so
one sample per cycle is always accepted, on both encoders at once. While its encoder is disabled
(ENC_CTRL) a front end accepts and discards samples and presents no condition.

The trim of each component s (sine or cosine) with offset o and gain g is
computed exactly as follows, with floor division:

* d = s - o, with o the sign-extended 24-bit offset field;
* t = floor((d * g + 2^14) / 2^15), with g unsigned and 1.0 = 0x8000;
* t is saturated to the range -2^(W-1) to 2^(W-1) - 1.

The amplitude of a trimmed pair is
A = floor((t_sin^2 + t_cos^2) / 2^(2W - 18)), so a vector of radius 2^(W-1)
gives A = 0x10000. A trimmed sample is valid when it is not (0, 0) and
AMP_MIN <= A <= AMP_MAX. An invalid sample still passes to the channels,
marked invalid, and its angle is never used.

The amplitude condition is present while more than INV_LIMIT consecutive
accepted samples have been invalid. A valid sample restarts the count. The
condition is present from cycle h + 6, where h is the handshake cycle of the
sample that makes the run exceed INV_LIMIT. The stale condition is judged five
cycles behind the ports, like the samples themselves. With h the handshake
cycle of the last valid sample, it is present in cycle c + 5 when
c - h > STALE_LIMIT. Valid samples whose handshakes are STALE_LIMIT + 1 cycles
apart therefore never trip it, and samples STALE_LIMIT + 2 cycles apart always
do. Invalid samples do not restart the stale count, so the unwrap can never
see a longer gap than the stale limit. Both counts restart when the encoder is
enabled. INV_LIMIT and STALE_LIMIT are compared with the running counts in
every cycle, so a new value acts from the cycle after the write takes effect,
also on a run already under way. The front end presents each sample to the
channels five cycles after its handshake.

The stale limit must be shorter than the time for half a turn at the
overspeed limit, because the unwrap cannot tell a step of more than half a turn
from a step the other way.

Channels
--------

Both channels take the trimmed cosine as x and the trimmed sine as y and
produce a signed W-bit binary angle A with A / 2^(W-1) = atan2(y, x) / pi. The
value +1 wraps to -1. An invalid sample, or the pair (0, 0), gives an invalid
result with angle zero. Channel B is padded to the latency of channel A, so
both present results for one sample in the same cycle.

Unwrap and Position
-------------------

Each channel keeps its last valid angle. A valid angle is differenced
circularly with it, giving a signed W-bit step in -2^(W-1) to 2^(W-1) - 1. The
first valid angle after reset gives a step of zero. The step is added to the
32-bit position of the channel, whose LSB is one angle ulp. Invalid results
are skipped.

Each step is judged on its own. If the sum would overflow the signed 32-bit
range, that step is not applied and the overflow condition of the channel is
present until the position is preset. Later steps that fit are applied.

A position is referenced once software has preset it (MOTION_CMD). A preset
loads the PRESET register value, sets the referenced flag and clears the
overflow condition. A preset in the same cycle as a valid angle wins, and the
step of that angle is dropped from the position. The angle still becomes the
last valid angle and its step still enters the speed filter. A position loses
its reference on reset, while the amplitude or stale condition of its encoder
is present, while its encoder is disabled, and while a system clock cause
(SYSCLK_RANGE or SYSCLK_MISS) is latched in the reference record, as seen
through a two-flop synchronizer. The last rule is needed because a stopped
clk_sys also stops the stale count, so the unwrap could otherwise fold a long
movement into less than half a turn. One of these conditions present in cycle t
clears the referenced flag from cycle t + 2. A preset whose strobe reaches the
motion unit in cycle p sets the flag from cycle p + 2, unless one of these
conditions is present in cycle p, in which case it loads the value and leaves
the position unreferenced. Position B follows encoder 1, or encoder 0 when
HAS_ENC1 = 0.

Speed Filter
------------

Each channel filters its step into a speed. The filter state u is a signed
integer of W + 32 bits, reset to zero, and is updated on every valid angle:

u' = u - (u >>> k) + step * 2^16

where >>> is an arithmetic shift (floor) and k is SPEED_K. The speed is
v = u >>> k. It carries 16 fraction bits in units of ulp per valid sample, so
a steady step s settles at v = s * 2^16 exactly. The state keeps k more
fraction bits than the speed, so the filter has no dead band and no bias
between the two directions. SPEED_A and SPEED_B read v saturated to the signed
32-bit range.

The overspeed condition is present while abs(v) of channel A exceeds
OVERSPEED. The standstill condition holds while abs(v) of channel A, and of
channel B where present, is at most STANDSTILL.

Cross-Check
-----------

The cross-check runs in every cycle in which either channel delivers a valid
angle, with both positions after that cycle's updates, and only while both
positions are referenced. It computes the exact integer

diff = pos_a - floor((pos_b * RATIO + 2^23) / 2^24) - XC_OFFSET - ALIGN_ADJ

with RATIO unsigned and the other terms signed. The channels agree when
abs(diff) <= 1 + XC_TOL. A run of more than XC_DEBOUNCE consecutive
disagreements presents the disagreement condition, and an agreement ends the
run. While either position is unreferenced the run count is zero and XC_DIFF
holds. XC_DIFF reads the last diff saturated to the signed 32-bit range.

The angles of a sample accepted in cycle h reach the motion unit in cycle
h + W + 8, after five cycles in the front end and W + 3 in either channel.
They are cross-checked two cycles later, and only if both positions are still
referenced then. With m the cycle in which an angle reaches the motion unit, a
read shows its results from access cycle m + 1 in ANGLE_A and ANGLE_B, m + 2 in
POS_A and POS_B, m + 5 in SPEED_A and SPEED_B, and m + 6 in XC_DIFF.

When an amplitude or stale condition is first present in cycle t, the angles
that reach the motion unit before cycle t are still checked, because the
position loses its reference only from cycle t + 2 (section 8.3). They update
XC_DIFF and the disagreement run, and can raise DISAGREE as late as cycle
t + 5. The angles that reach it in cycle t or later change neither. For an
amplitude condition raised by the sample accepted in cycle h, the last sample
checked is the one accepted in cycle h - W - 3. For a stale condition present
in cycle c + 5 (section 8.1), it is the one accepted in cycle c - W - 4.

An accepted ALIGN command sets ALIGN_ADJ to ALIGN_ADJ + XC_DIFF (32-bit
wrap), using XC_DIFF as it reads in the cycle after the write takes effect,
when the strobe reaches the motion unit, so that the next difference at the
same positions is zero. The saturation and overflow checks of ALIGN use
XC_DIFF and ALIGN_ADJ as they read in the setup cycle of the MOTION_CMD
write, and the other refusal checks use the state of the access cycle. At
standstill the value checked and the value applied differ by at most the
change of two cross-checks. A cross-check in the cycle that
updates ALIGN_ADJ already uses the new value. ALIGN absorbs rope creep at each
stop.

In the default build the motor encoder (channel A) and the governor encoder
(channel B) are compared through the roping and sheave ratio. With HAS_ENC1 = 0
both channels see every sample of encoder 0. Two faithful channels with
RATIO = 1.0 and zero offsets then never differ by more than one ulp, provided
PRESET_A equals PRESET_B, both positions were preset on a sample for which the
two angles are equal, and the step of each channel stays within
+-(2^(W-1) - 2) ulp. A step closer to half a turn can unwrap in opposite
directions on the two channels, which is why the stale limit must keep every
step well below half a turn.

Door Zone
---------

door_open_i passes a two-flop synchronizer on clk_sys. A level taken by its
first flop at clk_sys edge k is the synchronized door contact (STATUS.DOOR_OPEN
and the door-zone condition) from the cycle that begins at edge k + 1.

The door-zone condition is present while the synchronized door contact is open
and position A is unreferenced or abs(pos_a - ZONE_CENTER) > ZONE_HALF,
computed without overflow. ZONE_CENTER is a runtime register that software
moves to the target landing while the doors are closed. ZONE_HALF is locked
and CRC covered.

Watchdog and Challenge-Response
===============================

Windowed Watchdog
-----------------

The watchdog is idle until the WDG lock bit is set. The reference edge that
sets it starts the first window, and only the change of that bit from 0 to 1
does so. The challenge, sequence number and token of the first window are
registered one edge later, which is before any kick can arrive through the
bridge. While the watchdog is idle a KICK write is refused with no fault.

Reference cycles are counted in rising clk_ref edges. Let a window start at
edge e0. A kick performed at edge e0 + n, with n >= 1, is judged with the tick
count c = floor((n - 1) / (PRESCALE + 1)). It is early when c < WDG_OPEN and in
the window when WDG_OPEN <= c <= WDG_CLOSE. WDG_COUNT reads the count that a
kick performed at the next edge would see. If no kick has been accepted, the
late timeout takes effect at edge e0 + (WDG_CLOSE + 1) * (PRESCALE + 1) + 1.
The prescaler restarts at every window start, so these edges are exact.

The outcome of each KICK write is listed below.

================================ ================================ ============== ==============
Case                             Fault                            New window     Response
================================ ================================ ============== ==============
Valid token, in the window       None                             Yes (accepted) OKAY
Valid token, early               Watchdog early                   Yes            PSLVERR
Invalid token, early             Watchdog early and token fault   Yes            PSLVERR
Invalid token, in the window     Token fault                      No             PSLVERR
Any kick at the late edge        Watchdog late, and token fault   Yes (late)     PSLVERR
                                 if the token is invalid
No kick until the late edge      Watchdog late                    Yes (late)     none
================================ ================================ ============== ==============

A kick during escalation is judged in the same way and never cancels
escalation.

Challenge-Response
------------------

Each window carries a 32-bit challenge from a Galois LFSR with
next(L) = (L >> 1) xor (0x80200003 if L[0] else 0), a maximal-length sequence.
The LFSR state L resets to 1. A CHAL_SEED write loads L with the seed. At each
window start L advances to next(L), and the new state becomes the challenge of
the window. A seed write at the same edge as a window start loads L with the
seed, and the challenge is next of the old state.

The sequence number counts window starts since the reference reset, modulo
2^32, so the first window has sequence number 1 and the window after
0xFFFFFFFF has sequence number 0. The token uses the 32-bit value as it
stands. Whether a window is the first since the reference reset is kept in a
flag of its own, so the window with sequence number 0 after the wrap is an
ordinary window with a token and a previous token. The snapshot is the status word below,
captured with the values it has just before the window-start edge.

======= ============================================
Bits    Content
======= ============================================
15:0    Reference cause record
18:16   Escalation state
19      Synchronized system fault summary
20      Synchronized system-ready level
31:21   Zero
======= ============================================

The expected token of a window is zlib CRC-32 over twelve bytes: the
challenge, the sequence number and the snapshot, each four bytes
little-endian, in that order. In Python it is
zlib.crc32(struct.pack("<III", challenge, sequence, snapshot)). It is computed
when the window starts. The unit also keeps the token of the previous window
and whether that window ended with an accepted kick.

A KICK write is classified in the reference cycle in which it is performed:

* valid when it equals the expected token of the current window;
* repeated when it equals the previous window's token and that window ended
  with an accepted kick;
* out of order when it equals the previous window's token and that window did
  not end with an accepted kick;
* wrong otherwise.

Repeated, out-of-order and wrong tokens are token faults wherever they fall.
Before the second window there is no previous token, so every token other than
the valid one is wrong. With HAS_CHAL_RESP = 0 the only valid kick is the fixed
value 0x4B49434B and every other value is wrong.

Clock Monitor
=============

Each domain keeps a free-running 8-bit Gray counter that advances once per
cycle of its own clock. The other domain samples it through two-flop
synchronizers and decodes the difference between successive samples.

The system side judges the reference clock. Over each interval of
REFCLK_INTERVAL clk_sys cycles it counts the reference counter's advance. The
range condition is present from the end of an interval whose count lies below
REFCLK_MIN or above REFCLK_MAX until the end of the next interval whose count
lies inside. With c the last cycle in which the synchronized reference count
changed, the missing-edge condition is present from cycle c + REFCLK_MISS + 2
up to and including the cycle of the next change. Two changes n clk_sys cycles
apart (about 13.3 at the nominal clocks) therefore trip it only when
n > REFCLK_MISS + 1. REFCLK_MISS must lie between 15, to avoid a false trip at
the slow edge of the reference tolerance, and 40, to keep a stopped reference
clock within the latency limit.

The reference side judges the system clock. Over each interval of
SYSCLK_INTERVAL clk_ref cycles it counts the system counter's advance, with
range condition against SYSCLK_MIN and SYSCLK_MAX as above. It also samples the
system counter on both clk_ref edges. The missing-edge condition is present
while two consecutive samples, half a reference cycle apart, are equal.

The system counter and the system-side meter are reset only by the reference
reset, so a system reset alone is never judged as a stopped clk_sys. After
its reset the system-side meter starts its missing-edge count at the first
advance of the reference counter, so a reference reset records no
REFCLK_MISS. A reference clock that is already dead at that point keeps the
reference domain in reset, so the bridge refuses every access and ARM is
impossible. Each interval count saturates at 2^20 - 1.

Fault Handling and Escalation
=============================

Causes
------

Every cause is a sticky bit in the record of its domain. It is set in every
cycle in which its condition is present. The system causes are listed below.

==== ================= ============================================================
Bit  Name              Condition
==== ================= ============================================================
0    ENC0_AMP          Encoder 0 amplitude
1    ENC1_AMP          Encoder 1 amplitude
2    ENC0_STALE        Encoder 0 stale
3    ENC1_STALE        Encoder 1 stale
4    DISAGREE          Channel disagreement past the debounce count
5    OVERSPEED         Overspeed of channel A
6    DOOR_ZONE         Door open outside the zone, or position A unreferenced
7    OVERFLOW          Position A or B overflow
8    READBACK          Driver readback mismatch
9    REFCLK_RANGE      Reference clock out of range
10   REFCLK_MISS       Reference clock missing edge
11   CRC               System configuration CRC mismatch while the bank is locked
12   SW_TRIP           Software trip
13   RUNTIME           Runtime register and its complement differ
==== ================= ============================================================

The reference causes are listed below.

==== ================= ============================================================
Bit  Name              Condition
==== ================= ============================================================
0    WDG_EARLY         Kick before the window opens
1    WDG_LATE          No accepted kick by the late edge
2    TOKEN_WRONG       Wrong token
3    TOKEN_REPEAT      Repeated token
4    TOKEN_ORDER       Out-of-order token
5    SYSCLK_RANGE      System clock out of range
6    SYSCLK_MISS       System clock missing edge
7    NOT_READY         System-ready level low while ARMED
8    CRC               Reference configuration CRC mismatch while the bank is locked
==== ================= ============================================================

A cause bit is cleared by a write of one to its record. The write has no
effect on a bit whose condition is present in that cycle, or while the
escalation is ARMED as seen in that domain (the synchronized armed level in the
system domain, the state itself in the reference domain). A cause latched in
ARMED therefore always reaches the reference side and forces STAGE1 before
software can clear it. The system record is reset only by the reference
(power-on) reset, so it survives a system reset.

Escalation
----------

The escalation state machine runs in the reference domain. It leaves reset in
SAFE, and the reference enable is high only in ARMED. Its transitions are
listed below.

====== ================================================================ ======
From   Event                                                            To
====== ================================================================ ======
SAFE   Accepted ARM write                                               ARMED
ARMED  Any cause condition or latched cause in either record, the       STAGE1
       synchronized system fault summary, or the system-ready level low
STAGE1 Accepted recovery                                                SAFE
STAGE1 ESC_DELAY ticks of the escalation prescaler since entry          STAGE2
STAGE2 RST_PULSE ticks with the reset request high                      HALTED
HALTED Accepted recovery                                                SAFE
====== ================================================================ ======

An ARM write (0x41524D21 to ARM, protected) is accepted in SAFE when its bundle
reports record_empty, bank_locked, crc_good and key_ok, the synchronized
system-ready level is high, the synchronized system fault summary is low, the
reference bank is locked, the reference CRC is good and no reference cause is
latched or present. Otherwise it is refused with PSLVERR.

Causes in SAFE are recorded but do not escalate. The reference enable register
takes the live reference causes in its next-state logic, so a reference cause
drops the pins at the reference edge at which it is decided, together with the
entry to STAGE1.

NOT_READY is recorded only in ARMED, at an edge where the synchronized
system-ready level is low. When the rise of the fault summary and the fall of
the ready level are taken at the same clk_ref edge, STAGE1 is entered two edges
later with NOT_READY recorded. When the summary is taken one edge earlier,
STAGE1 is entered without NOT_READY, and the fall of the ready level finds the
state in STAGE1 and is not recorded. A ready level that falls first records
NOT_READY with the entry. An amplitude or stale condition first present in
cycle t, with no other system cause latched, raises the fault summary at the
clk_sys edge that ends cycle t and drops the system-ready level two edges
later. Both are taken at one clk_ref edge unless a clk_ref edge takes the
summary and not yet the ready level (section 4.2).

The escalation prescaler divides clk_ref by PRESCALE + 1 and restarts at the
entry edge of STAGE1, where the reference enable falls. STAGE2 is entered
exactly ESC_DELAY * (PRESCALE + 1) reference cycles after the entry edge, and
sys_rst_req_o is high from that edge for exactly RST_PULSE * (PRESCALE + 1)
reference cycles, after which the state is HALTED. ESC_TIMER reads the ticks
since the entry edge. It counts through STAGE1, STAGE2 and HALTED, saturates
at 2^32 - 1 and holds in SAFE and ARMED until the next entry. A tick at the
edge that performs a recovery is still counted. A system reset during STAGE1
leaves the timer running.

Recovery
--------

Recovery is a two-write sequence to RECOVER: 0x52454331 and then 0x52454332,
with no other reference-bank write between them. The first write is always
accepted. The second is accepted only in STAGE1 or HALTED, with both records
clear (the bundle's record_empty and the reference record), and returns the
state to SAFE. A refused second write, or any other value, completes with
PSLVERR and restarts the sequence. The records are judged as they stand just
before the performing edge, so a cause whose condition first appears at that
edge is recorded after the return to SAFE and blocks the next ARM. A recovery
at the same edge as the stage-two tick is refused, and the state becomes
STAGE2.

Outputs
-------

The system output register of each pin is CMD AND the system-ready level AND
no system cause latched or present AND the synchronized armed level. The two
outputs of each driver have their own registers. A system cause therefore
drops the pins within the system budget, and the register reloads only after
the cause is cleared, which needs a recovery. A system reset alone while ARMED
leaves the bank unlocked, so the system-ready level keeps the pins low until
the reference side has entered STAGE1.

The readback check compares each synchronized readback input with its output
register delayed by the two cycles of the readback synchronizer and ANDed with
the synchronized armed level. For one cycle after the armed level changes
either value is accepted, because the reference enable drops the pin at any
clk_sys phase. A mismatch lasting more than SETTLE consecutive clk_sys cycles
presents the readback condition, one cycle later, so SETTLE = 0 accepts a
driver that follows its input within the synchronizer delay. A system reset
never records a readback cause.

nmi_o rises when the synchronized stage level rises, which follows entry to
stage one from either domain, at the third clk_sys edge after the entry edge.
It stays high until a write of one to NMI or a system reset, and a reference
reset leaves it as it is. The stage level and its edge detector are reset only
by the reference reset, so a system reset during stage one clears nmi_o for
good once the rise has raised it. The edge detector holds from the fall of
rst_sys_ni to the first clk_sys edge after the system domain has left reset. A
rise of the stage level that had not raised nmi_o when rst_sys_ni fell (an
entry while clk_sys was stopped, for example), or that comes in that time,
raises nmi_o at that edge. A fall of the armed level in that time raises no
NMI.

The reference reset clears the synchronized levels at once. If the system side
still sees the armed level high at that moment, nmi_o rises at the next clk_sys
edge. ARMED is left only for STAGE1, so this reports an entry that the reset
may have cut off before its stage level crossed, as well as the drop of the
outputs by the reset itself. A reference reset after the armed level has
fallen raises no NMI.

Loss of the Reference Clock
---------------------------

If clk_ref stops, the escalation state machine and its reset request stop with
it. The system side therefore keeps a backup timer, reset only by the reference
reset. The timer starts in the first cycle s in which the reference clock range
or missing-edge condition is present while the synchronized armed or stage
level is high, and takes copies of BACKUP_DELAY and BACKUP_PULSE. sys_rst_req_o
is then high from cycle s + BACKUP_DELAY + 1 for exactly BACKUP_PULSE cycles,
once per loss. While the reference clock condition is present the reference
reset request is ignored at the pin, because a stopped clk_ref could hold it
high for good. If the condition clears before the pulse, the timer is cancelled
and the reference request path is restored. After the pulse, the timer starts
again only once the condition has cleared and returned.

The system-side meter and the backup timer read their own copies of
REFCLK_INTERVAL, REFCLK_MIN, REFCLK_MAX, REFCLK_MISS, BACKUP_DELAY and
BACKUP_PULSE. The copies are reset only by the reference reset, to the listed
reset values, and follow the registers one clk_sys cycle later. They hold
from the first cycle of a system reset until the MON bit of LOCK is next seen
set after it. A system reset returns the registers to their reset values,
and a missing-edge condition that dropped for a few cycles would cancel the
backup timer and restart it with the default BACKUP_DELAY. Holding the copies
keeps a system reset from changing what the meter judges, or when the backup
pulse comes and how long it is. After a system reset, new monitor limits
written by software take effect when the MON bit is set, while the registers
read back as written. A system reset that is already asserted when the
reference reset is released starts no hold, because the copies and the
registers then hold the same reset values.

Configuration CRC
=================

Each bank computes a zlib CRC-32 over its covered words, four bytes each,
little-endian, in ascending address order, and compares each completed pass
with its reference register. Software computes the reference as
zlib.crc32(b"".join(struct.pack("<I", w) for w in words)) over the words as
they read back.

The system bank covers 30 words: ENC_CTRL, ENC0_SIN_OFS to ENC0_STALE_LIMIT,
ENC1_SIN_OFS to ENC1_STALE_LIMIT, SPEED_K to ZONE_HALF and SETTLE to
BACKUP_PULSE. It folds four words per cycle, so a pass takes eight cycles, and
a new pass starts as soon as one ends, from the reset onwards. The
reference bank covers nine words, PRESCALE to CHAL_SEED, and computes its whole
CRC in one reference cycle.

Any write to a covered word, to the CRC reference or to the lock register
restarts the pass, and only a pass started after the last such write sets
CRC_STATUS.VALID and is compared. GOOD is high while the last valid pass
matched the reference. While the bank is locked, a valid pass that does not
match presents the CRC condition.

Latency
=======

Trip latency is counted in clk_sys cycles from an event seen at the ports to
the first clk_sys rising edge after which the pins are low. The event is the
handshake that accepts the tripping sample, the clk_sys edge that ends the
first access-phase cycle of a tripping APB write, a pin change, the last edge of a stopped clock, or a
configuration register upset injected by the testbench. The limit is 48 cycles
at W = 24 and nominal clocks. The budgets are listed below.

=================================================== ========================
Path                                                Budget
=================================================== ========================
Sample to pins                                      45
Tripping APB write to a system register             4
Tripping KICK write                                 3 reference cycles plus 3
Watchdog late edge to pins                          1 reference cycle
door_open_i and readback pins (with SETTLE = 0)     6 (readback 4 plus SETTLE)
System clock stopped, judged by the reference side  about 33
Reference clock stopped, judged by the system side  REFCLK_MISS + 8
System configuration upset                          about 19
Reference configuration upset                       3 reference cycles
=================================================== ========================

Requests That Meet
==================

The outcome wherever two requests meet on one register or resource is listed
below.

============================================ ==========================================================
Requests in the same cycle                   Outcome
============================================ ==========================================================
W1C of a cause and its condition             The cause stays set
W1C of a cause while ARMED                   The cause stays set
RECOVER and the stage-two tick               STAGE2, and the RECOVER write is refused
ARM and a new cause in either domain         ARM is refused, and the cause is recorded
Kick and the late edge                       Late, and the kick is refused
Seed write and window start                  L takes the seed, the challenge is next of the old L
Preset and a valid angle of that channel     The preset wins and the step is dropped
ALIGN and a cross-check                      ALIGN uses XC_DIFF of the cycle after the write
Write to a covered word and a CRC pass end   The pass is discarded and restarts
CMD write and a system cause                 The pins stay low
Protected write after KEY, any outcome       The unlock is consumed
Fault summary and ready fall at one edge     STAGE1, with NOT_READY recorded
Reference reset and a stage entry in flight  NMI at the next clk_sys edge
System reset during a bridged access         The access is performed at most once and its
                                             response is discarded, the bridge refuses until in step
============================================ ==========================================================

Test Access
===========

Configuration upsets are injected by the testbench by depositing a value into
these registers, which hold the covered words in CRC order:

* ``u_regfile.cfg_q``: 30 words of the system bank;
* ``u_ref_regs.cfg_q``: 9 words of the reference bank;
* ``u_regfile.zone_center_q`` and ``u_regfile.zone_center_inv_q``;
* ``u_motion.align_adj_q`` and ``u_motion.align_adj_inv_q``.

The sequence number of the challenge-response unit is held in
``g_chal_resp.u_chal_resp.sequence_q``. A value deposited there two or more
reference cycles after a window start takes effect at the next window start,
and the token of the current window is left as it was computed.

Lockstep Checker
================

``tks_lockstep`` is a dual-core lockstep checker with rollback for the safety
microcontroller of the drive ASIC. It is a block of its own and shares only the
house primitives (assertion macros, synchronizers, reset synchronizer, RAM
wrapper) with the supervisor described above.

Two identical cores run the same program. The lead core talks to the system
buses through the checker. The trail core runs SKEW cycles behind and receives
exactly the inputs of the lead core, delayed by SKEW cycles. Its outputs never
leave the checker. In every cycle the outputs of the trail core are compared
with the lead core's outputs of SKEW cycles earlier.

A difference is taken as a fault in one of the cores. The checker then rolls
both cores back to a checkpoint, which is the architectural state after the
last instruction whose retirement compared equal. The checkpoint is kept in a
shadow state memory inside the checker, protected by SECDED. Both cores are
flushed, their state is restored from the checkpoint and they restart, again
SKEW cycles apart. A transient fault is corrected without software. A fault
that returns too soon after a rollback is taken as permanent, and the checker
then holds both cores and raises ``fatal_o``.

A rollback is only sound if nothing that the faulty instructions did has left
the core pair. Writes are therefore held in the checker until both cores agree
on the write and on the retirement of the instruction that made it. Reads with
possible side effects (outside the programmed memory windows) are held until
both cores agree on them. Reads inside the memory windows and instruction
fetches go out at once, because repeating them is harmless.

The block has one clock (``clk_i``, 333 MHz, the cores' clock) and one
asynchronous active-low reset (``rst_ni``). The registers are reached over
APB4 on the same clock.

Lockstep Parameters
-------------------

The parameters of ``tks_lockstep`` are listed below. The shipped builds are
the default and the two corner builds SKEW-NSTATE-QUEUE_DEPTH 1-32-4 and
4-64-12, with the other parameters at their defaults.

=============== ============== ======= ===================================================
Parameter       Range          Default Effect
=============== ============== ======= ===================================================
SKEW            1 to 4         2       Cycles by which the trail core runs behind the lead
NSTATE          32 or 64       64      Architectural state entries per core
QUEUE_DEPTH     4 to 16        12      Entries of the queue of writes and device reads
MAX_BEATS       1 to 8         4       Retire beats per instruction at most
MEM_WINDOWS     1 to 8         4       Programmable memory windows
MAX_OUTSTANDING 1 to 8         4       Requests per system bus that may await a response
IRQ_W           1 to 32        16      Interrupt lines delivered to the cores
AUX_IN_W        1 to 32        8       Other core inputs, delayed like interrupts
AUX_OUT_W       1 to 32        8       Other core outputs, compared every cycle
STATE_RESET     NSTATE x 32    zeros   Reset value of each state entry, entry i in bits
                bits                   [32i+31:32i], equal to the cores' reset state
=============== ============== ======= ===================================================

Addresses and data are 32 bits. ``I`` below stands for $clog2(NSTATE).

Lockstep Ports
--------------

Every port is synchronous to ``clk_i`` except ``rst_ni``. The ports of one core
are listed once with the prefix ``lead_``. The trail core has the same ports
with the prefix ``trail_``.

=============================== ========= ========== ====================================================
Port                            Direction Width      Function
=============================== ========= ========== ====================================================
clk_i                           in        1          Clock
rst_ni                          in        1          Asynchronous reset, active low
paddr_i                         in        12         APB4 address
psel_i, penable_i, pwrite_i     in        1          APB4 control
pwdata_i                        in        32         APB4 write data
pstrb_i                         in        4          APB4 write strobes
pprot_i                         in        3          APB4 protection, ignored
pready_o, pslverr_o             out       1          APB4 ready and error
prdata_o                        out       32         APB4 read data
boot_addr_i                     in        32         Restart address after reset, held static
lead_fetch_req_valid_i          in        1          Fetch request valid
lead_fetch_req_ready_o          out       1          Fetch request ready
lead_fetch_req_addr_i           in        32         Fetch address
lead_fetch_rsp_valid_o          out       1          Fetch response valid
lead_fetch_rsp_data_o           out       32         Fetched word
lead_fetch_rsp_error_o          out       1          Fetch error
lead_data_req_valid_i           in        1          Data request valid
lead_data_req_ready_o           out       1          Data request ready
lead_data_req_addr_i            in        32         Data address
lead_data_req_write_i           in        1          1 for a write
lead_data_req_be_i              in        4          Byte enables
lead_data_req_wdata_i           in        32         Write data
lead_data_rsp_valid_o           out       1          Data response valid
lead_data_rsp_rdata_o           out       32         Read data, zero for a write
lead_data_rsp_error_o           out       1          Data error
lead_retire_valid_i             in        1          Retire beat valid
lead_retire_we_i                in        1          The beat writes a state entry
lead_retire_index_i             in        I          State entry written
lead_retire_data_i              in        32         Value written
lead_retire_last_i              in        1          Last beat of the instruction
lead_retire_next_pc_i           in        32         Next PC, on the last beat
lead_retire_access_i            in        1          The instruction made a data request, on the last beat
lead_aux_out_i                  in        AUX_OUT_W  Other core outputs, compared every cycle
lead_irq_o                      out       IRQ_W      Interrupt lines (trail copy delayed by SKEW)
lead_aux_in_o                   out       AUX_IN_W   Other core inputs (trail copy delayed by SKEW)
lead_flush_o                    out       1          Flush
lead_restore_valid_o            out       1          Restore the state entry below
lead_restore_index_o            out       I          State entry restored
lead_restore_data_o             out       32         Value restored
lead_restart_o                  out       1          Restart, one cycle
lead_restart_pc_o               out       32         Restart PC
sys_fetch_req_valid_o           out       1          System fetch request valid
sys_fetch_req_ready_i           in        1          System fetch request ready
sys_fetch_req_addr_o            out       32         System fetch address
sys_fetch_rsp_valid_i           in        1          System fetch response valid
sys_fetch_rsp_data_i            in        32         System fetch data
sys_fetch_rsp_error_i           in        1          System fetch error
sys_data_req_valid_o            out       1          System data request valid
sys_data_req_ready_i            in        1          System data request ready
sys_data_req_addr_o             out       32         System data address
sys_data_req_write_o            out       1          1 for a write
sys_data_req_be_o               out       4          Byte enables
sys_data_req_wdata_o            out       32         Write data
sys_data_rsp_valid_i            in        1          System data response valid
sys_data_rsp_rdata_i            in        32         System read data
sys_data_rsp_error_i            in        1          System data error
irq_i                           in        IRQ_W      System interrupts
aux_i                           in        AUX_IN_W   Other core inputs
irq_o                           out       1          Checker interrupt, level, meant to be wired into irq_i
fatal_o                         out       1          Fatal fault, level, held until reset
=============================== ========= ========== ====================================================

The lead core receives ``irq_i`` and ``aux_i`` unchanged. The trail core
receives every input of the lead core (request readies, responses, interrupts,
aux inputs and restart) SKEW cycles later. Flush, restore and the restart PC
reach both cores in the same cycle.

Buses
~~~~~

Both core buses and both system buses follow one protocol. A request is held
with a stable payload while valid is high and ready is low, and it is taken in
a cycle in which both are high. Responses return one per request, in request
order, without backpressure, at the earliest one cycle after the request was
taken. A system bus must perform requests in the order it accepts them, so a
read accepted after a write to the same word returns the written value.

A request that the checker presents to a system bus stays until it is
accepted, even across a flush. The checker then holds the request itself and
drops its response. The fetch port passes the lead core's request through, so
a lead core that changes a waiting fetch request (which the contract below
forbids) changes it on the system bus too. Fetches have no side effects, and
the comparison flags such a core.

The fetch port keeps a copy of every fetch it presents that the system does
not take in that cycle. When the core's request goes away while the system
still waits (a hold or a flush), the copy is presented from the next cycle
until it is taken, and its response is dropped. The data port presents a
request from its own registers, and a request it has presented stays until it
is accepted, also when its stored value fails the parity check afterwards and
also in the FATAL step. Only the first presentation is gated by the check. A
copy of the payload taken at the first presentation keeps the request on the
bus unchanged when the stored value fails its check later, and the checker
rolls back or stops as the protection table states. The fetch port keeps the
same kind of spare copy of its held request.

Each port counts the requests the system has taken and not yet answered. A
response that arrives on a system bus while its count is zero (a system that
was not reset with the checker, or a faulty interconnect) is a stray response.
It is dropped, reaches neither core and leaves the count at zero.
CAUSE.FETCH_STRAY or CAUSE.DATA_STRAY is set and ``irq_o`` is raised, and the
checker keeps running. A stray response that arrives while other requests are
outstanding cannot be told from their answers.

Core Contract
~~~~~~~~~~~~~

The checker works with any core that meets the rules below. They are
requirements on the integrated core.

#. The core is deterministic. Two cores that start from the same architectural
   state and receive the same inputs in every cycle produce the same outputs in
   every cycle.
#. Every payload field of a valid request or retire beat has a defined value
   (zero where the request or beat does not use it). Payloads are compared
   whole while their valid is high, and an unused field left to an unreset
   register would raise false flags.
#. The retire stream reports every architectural state change in program
   order, at most one beat per cycle and at most MAX_BEATS beats per
   instruction. A beat writes at most one state entry. The last beat of an
   instruction carries the next PC and the access flag, which is set when the
   instruction made a data request. An instruction makes at most one data
   request, data requests are made in program order, and there are no atomic
   operations.
#. An instruction whose data request has been answered retires within two
   cycles of the answer, even while a younger request waits for ready. An
   instruction that made a data request retires only after its response.
#. Flush, high for one cycle, cancels every instruction in flight and every
   request not yet accepted, discards the responses still owed to the core,
   and returns every piece of microarchitectural state that can change the
   core's outputs (predictors, buffers, caches) to its reset value. The core
   then presents no request and no retire beat until it is restarted.
#. While restore valid is high the core writes the given state entry. At
   restart the core begins fetching at the restart PC. After reset the core
   holds the STATE_RESET values and waits for a restart in the same way.
#. Interrupts and aux inputs are level signals, sampled by the core only
   through its inputs. Aux outputs are a function of the core's own state.
#. Instruction fetches reach only memory without read side effects.
   Self-modifying code must make a device read (or any read that waits for the
   queue) between writing code and fetching it, because fetches do not wait
   for queued writes.

Lockstep Operation
------------------

The checker's behaviour between the ports is described below, from the
comparison to the rollback and the protection of its own path.

Comparison
~~~~~~~~~~

The outputs of a core form four groups. In every cycle the valid bit of each
group is compared, and its payload is compared while the lead's delayed valid
or the trail's valid is high. The aux group has no valid and is compared in
every cycle. Payload bits are numbered as listed below, and this numbering is
used by INJECT and the self-test.

======= ========= ===============================================================
Group   Code      Payload bits
======= ========= ===============================================================
FETCH   0         [31:0] address
DATA    1         [31:0] address, [63:32] write data, [67:64] byte enables, [68] write
RETIRE  2         [31:0] data, [63:32] next PC, [69:64] index (zero-extended),
                  [70] we, [71] last, [72] access
AUX     3         [AUX_OUT_W-1:0] aux outputs
======= ========= ===============================================================

Comparison is active in the RUN step only. A difference in an output that the
lead core presents in cycle t is flagged in cycle t + SKEW + 1, one cycle
after the trail core presents its copy, within the budget of SKEW + 2. Every
compare result takes effect in the cycle after the trail core presents the
output. From the cycle a flag is raised, no compare result counts as equal, so
a beat that compares equal in the same cycle as a difference in another group
is not counted.

The agreement check of the two comparators of a group runs in every cycle out
of reset, not only in RUN. The compared retire beat is passed to the data port
and the checkpoint through a register with parity. A parity error there drops
the beat and rolls back like any parity error (MISMATCH_GROUP zero).

Each group has two comparators, built as separate instances so that synthesis
cannot merge them. The second compares inverted data. Outside the self-test
both must agree in every cycle, and a disagreement is fatal (COMPARE).

A data request counts as compared equal in the cycle its trail copy is taken
(valid and ready high) and compares equal with no flag raised. A retire beat
counts as compared equal when its comparison is equal with no flag raised. The
instruction count (COUNT_INSTR) and the checkpoint advance on every last beat
that compared equal.

Data Port Ordering
~~~~~~~~~~~~~~~~~~

The data port applies these rules. The rules were model-checked before the
data port was built (see the protocol models below).

#. A data request of the lead core is taken into a two-entry request stage
   whose ready is registered, so one request per cycle is taken without a
   combinational path from the system bus to the core's ready. The stage
   classifies the word address. An address inside an enabled memory window is
   memory, every other address is device. At reset no window is enabled, so
   every access is a device access until windows are programmed.
#. A memory read is issued to the system at once, unless an older write to the
   same word is still queued, in which case it waits until that write has been
   issued (accepted by the system bus). It may pass older queued writes to
   other words, and it never passes an older queued device read.
#. Writes (to any address) and device reads enter the queue in program order
   and leave it in order.
#. A write is committed when its request has compared equal and the last
   retire beat of its instruction has compared equal, both before any flag is
   raised. The n-th data request in program order belongs to the n-th
   instruction whose last beat has the access flag set. The instruction
   enters the checkpoint at the same point. A committed write is never
   executed again. Committed writes are issued in queue order.
#. A device read is released when its request has compared equal, every older
   queue entry has been issued, and no flag is raised.
#. The core receives responses in request order, at most one per cycle. A
   write is answered in the cycle after it enters the queue (posted), unless
   an older read is still owed, in which case its answer waits its turn. Read
   data that arrives while answers are owed ahead of it waits in a read
   response buffer of MAX_OUTSTANDING entries, which is bypassed when it is
   empty. A system error on a released write cannot reach its instruction any
   more, so the address is recorded in BUS_ERR_ADDR, CAUSE.BUS_ERROR is set
   and ``irq_o`` is raised. A system error on a read is passed to the core
   with the response.
#. From the cycle a flag is raised, nothing more is committed and no device
   read is released. At the flush, entries that are not committed and the
   contents of the request stage are dropped, and the link between requests
   and retire beats starts again from zero. Committed writes are still issued
   during the drain, because their instructions are inside the checkpoint.
   Every issued request completes on the system bus, and responses owed to
   the flushed cores are absorbed.
#. A device read that has been released but whose instruction's last beat
   has not yet compared equal cannot be repeated safely. A flag in that span
   is fatal (DEVICE_READ), not a rollback.

Instruction fetches go to the system in the same cycle, with no added latency,
up to MAX_OUTSTANDING outstanding. The limit uses the registered count, so a
response frees its slot in the next cycle. Responses arriving between the flag
and the flush are still delivered to the lead core. A response arriving in the
flush cycle or later is dropped, and after a flush the fetch port waits for
every outstanding fetch response.

Memory reads take one cycle more than on a direct connection (the request
stage). A read whose data arrives while answers are still owed ahead of it
(posted writes or older reads) takes one cycle more for each. A read that
waits because the queue head takes the system bus first takes the cycles it
waits on top.

Nothing leaves the request stage, and nothing is issued to the system data
bus, while flush is high (the FLUSH step, START and FATAL). Committed writes
go out from the first DRAIN cycle. Requests are numbered from the last flush,
and the stage stops taking requests when the requests taken and not yet
matched by a compared last beat reach a limit above anything a core within the
contract can reach.

Data Port Protocol Models
~~~~~~~~~~~~~~~~~~~~~~~~~

The ordering and replay rules of the data port are checked by two Murphi
models with Rumur 2025.02.02. Both run at SKEW = 1 with a queue of two entries.
``make model`` runs them through ``scripts/model.sh``, which fails on any
error, on a cover that is not reached, on a time-out of five minutes per model
and on any line of the verifier's report that it does not recognize. Deadlock
is checked in the stuck mode, and a liveness property requires that from every
reachable state the run can still complete or end fatal.

The message-level model (``formal/lockstep/murphi/ls_message.m``) runs two
cores through a fixed program of seven instructions over two memory words and
one device register whose read returns a counter and increments it. Either
core may suffer one transient fault at any step: any other request payload
(write flag, address, data), a differing retire beat, or a wrong result that
the core keeps and reports. The trail core replays the lead core's steps with
the same inputs, at most two steps behind, and the comparators see each step's
outputs in order. Every access that reaches the system is checked against the
fault-free run at the moment it is made, so the memory and the device see
exactly the fault-free sequence in program order. At the end of the run the
registers of both cores, the checkpoint, both memory words and the device
counter must equal the fault-free values.

The pipeline model (``formal/lockstep/murphi/ls_dport_pipe.m``) follows the data
port cycle by cycle for every program of four requests drawn from reads and
writes of two words and device reads (625 programs). It contains the
two-entry request stage with registered ready, the hazard check, the queue,
compare flags SKEW + 1 cycles after the lead output, commit and release, one
answer per cycle in request order with posted writes and a read-response
buffer of MAX_OUTSTANDING = 2 entries, a system bus with free ready and
response delay, and the flush, drain, restore and restart steps. One mismatch
may be flagged in any cycle of RUN. A read returns the identity of the last
write to its word, which is checked against the program.

The checked properties are listed in the following table.

================================================ ============= =============
Property                                         ls_message    ls_dport_pipe
================================================ ============= =============
System accesses equal the fault-free sequence    yes           yes
No write issued before its instruction compared  yes           yes
Committed writes issued once, in program order   yes           yes
Device reads never repeated                      yes           yes
Reads return the data of the last older write    yes           yes
Responses in request order, each exactly once    one owed      yes
No response delivered to a flushed core          yes           yes
Read-response buffer never overflows             not modelled  yes
Final state equals the fault-free run            yes           yes
Fatal end only with a released device read       yes           yes
No deadlock, run always completes or ends fatal  yes           yes
================================================ ============= =============

The size of each run on two threads is given below.

============= =========== ============ ===========
Model         States      Rules fired  Time
============= =========== ============ ===========
ls_message    2,511       5,317        below 1 s
ls_dport_pipe 939,325     5,123,450    43 to 51 s
============= =========== ============ ===========

Each model also requires a set of cases to be reached. The message-level model
reaches a memory read held by a queued write, a committed write issued during
the drain, an absorbed read response, a completed run after a rollback and a
fatal DEVICE_READ end. The pipeline model reaches, in addition, read data held
behind a posted answer (R1 owed, W2 posted, R3, with R1 and R3 answered in
consecutive cycles), a memory read passing a queued write to the other word,
a request presented in the flag cycle, and a request held on the system bus
across the flush.

Limits of the Models
^^^^^^^^^^^^^^^^^^^^

The models leave out the following, which the top-level tests must cover.

* One retire beat per instruction. Multi-beat instructions and the staging
  buffer are not modelled.
* No branches, so a fault changes values but never the instruction sequence.
  Faults on valid bits (a spurious or missing request or beat) are not
  modelled.
* In the message-level model each core has one data request outstanding.
  Response order with several owed answers is covered by the pipeline model.
* The pipeline model abstracts the fault to a mismatch flagged in any RUN
  cycle, with the trail core an exact copy of the lead core. A retire beat
  follows its answer after any delay of one cycle or more, which contains
  the two-cycle bound of the core contract. RESTORE takes one cycle.
* SKEW = 1, QUEUE_DEPTH = 2, MAX_OUTSTANDING = 2, one fault per run, so the
  retry policy is not reached.
* Parity and SECDED, bus errors, time-outs, reset and the fetch port are not
  modelled. Writes to device addresses take the same path as memory writes.
* There is no latency or throughput property. The read latency budget is
  measured by the top-level tests.

Rules Fixed by the Models
^^^^^^^^^^^^^^^^^^^^^^^^^

Where the plan was silent, the models fix the rules below, which are part of
this specification.

#. More than one device read can be released before the first retires,
   because a pipelined core may present a second device read before the first
   is answered. The DEVICE_READ span is open from the first release until the
   last beat of the youngest released device read has compared equal. The
   checker keeps the link of the youngest released device read.
#. A device read is released when it is first presented to the system bus,
   not when the bus accepts it. A request held on the bus must still be
   accepted after a flush, so a mismatch while a released device read waits
   for ready is fatal (DEVICE_READ).
#. Every mismatch in the DEVICE_READ span is fatal, including a mismatch on a
   younger instruction's request or beat, because the device read's
   instruction then never enters the checkpoint.
#. Nothing leaves the request stage in the flush cycle, neither to the queue
   nor to the bus. The stage is emptied at the end of that cycle.
#. One request is presented to the system bus at a time. A presented request
   that is not accepted is held until it is. Otherwise the queue head is
   presented before a memory read from the request stage, because every queue
   entry is older than every stage entry.
#. A write is issued only while fewer than MAX_OUTSTANDING requests await a
   response, counting a response in the same cycle as free. A read is issued
   only while the requests awaiting a response and the read data held in the
   read-response buffer are together fewer than MAX_OUTSTANDING, counting a
   response and a buffer delivery in the same cycle as free. The models ran
   with MAX_OUTSTANDING = 2 and the first limit alone. At MAX_OUTSTANDING = 4
   the data port's own testbench overflowed the buffer with it (a read
   answered after 12 cycles, seven posted writes, then ten reads answered in
   one cycle each), so the buffer is part of the read credit.
#. A memory read that must wait (same-word write or any device read queued)
   waits at the head of the request stage and holds back younger requests.
#. A retire compare that commits a write also advances the checkpoint in the
   same cycle, and the committed write may be presented in that cycle.
#. Answers are delivered to the lead core in the flag cycle. From the flush
   cycle on, nothing is delivered. The answer order and the read-response
   buffer are cleared at the flush, and every outstanding response is
   absorbed.
#. A posted write answer carries read data of zero.

Scenarios from the Models
^^^^^^^^^^^^^^^^^^^^^^^^^

No counterexample was found against the rules as finally stated. The first
versions of the pipeline model failed on the two scenarios below, which led to
rules 1 and 2 above. They and a third scenario from the message-level model
end fatal by design and should be replayed by the top-level tests.

#. Two device reads D0 and D1 are presented in consecutive cycles with the
   system ready low, then ready high. D0 is released and accepted, and D1 is
   released in the next cycle before D0 is answered. A mismatch flagged after
   D0's beat has compared equal but before D1's has must end fatal
   (DEVICE_READ), and the device must see each read once.
#. A device read is presented to the system bus while its ready is low, and a
   mismatch is flagged in the next cycle. The end is fatal (DEVICE_READ), and
   the held device read is accepted once.
#. A device read is released and answered, the lead core presents the next
   store before the device read's beat has compared, and a fault is injected
   into that store's request. The end is fatal (DEVICE_READ), not a rollback,
   although the fault was in the store.

Checks of the Models
^^^^^^^^^^^^^^^^^^^^

Each model was run with one rule broken in a copy. The results are listed
below. Two changes give no counterexample, and the reasons are given.

============= ================================================= ====================================================
Model         Rule broken                                       Result
============= ================================================= ====================================================
ls_message    Commit on the request compare alone               Write issued twice after a rollback, access differs
                                                                from the fault-free run
ls_message    Device read released past an older queued write   Device read reaches the system before STORE MEM1
ls_message    Rollback instead of fatal DEVICE_READ             Device read repeated after the drain
ls_message    Link not restarted at the flush                   Deadlock, a write is never committed
ls_message    No same-word hazard check                         Stale read, wrong write data reaches memory
ls_dport_pipe Commit on the request compare alone               Write issued before its instruction compared
ls_dport_pipe Device read released in the flag cycle            Fatal without a device read released before the
                                                                flag
ls_dport_pipe Posted answer passes an owed read                 Response out of request order
ls_dport_pipe No same-word hazard check                         Read returns stale data
ls_dport_pipe Link not restarted at the flush                   Committed write not found in the queue
ls_dport_pipe Request stage kept across the flush               A request from before the flag is answered after
                                                                the restart, read data out of order
ls_dport_pipe Stage accepts in the flag cycle and is kept       Read data out of order, the flag-cycle request
                                                                reaches the restarted run
ls_dport_pipe Stage accepts in the flag cycle only              No counterexample, the flush empties the stage and
                                                                nothing leaves it in the flush cycle (rule 4)
ls_dport_pipe Read-response buffer never bypassed               No counterexample, the bypass saves one cycle and
                                                                the model has no latency property
============= ================================================= ====================================================

Rollback
~~~~~~~~

Retire beats that compared equal are held per instruction in a staging buffer
of MAX_BEATS entries. Only when the last beat of the instruction has compared
equal are its state writes passed to the shadow state, one per cycle in
program order, and the checkpoint PC becomes that instruction's next PC. A
flush discards the beats of an instruction whose last beat has not compared
equal, so a checkpoint never holds part of an instruction. The shadow state
holds NSTATE words of 32 data and 7 SECDED check bits. After reset it holds
the STATE_RESET values and the checkpoint PC is ``boot_addr_i``.

The recovery sequence runs through the steps below, which STATUS.STEP shows.

======= ========= =================================================== ==================================
Code    Step      What happens                                        Leaves when
======= ========= =================================================== ==================================
0       START     After reset, the shadow state is loaded with        Loaded, to RESTART
                  STATE_RESET, one entry per cycle
1       RUN       The cores run and are compared                      A flag, to FLUSH or FATAL
2       FLUSH     Both cores flushed in one cycle, skew lines         After one cycle, to DRAIN
                  cleared, uncommitted entries dropped
3       DRAIN     Committed writes issued and answered, outstanding   All done, to RESTORE, or after
                  fetches and reads answered and dropped, held        BUS_TIMEOUT cycles, fatal TIMEOUT
                  requests accepted, complete instructions written
                  to the shadow state
4       RESTORE   NSTATE entries read, corrected and written to       All written, to RESTART, or a
                  both cores, one per cycle                           double error, fatal CHECKPOINT
5       RESTART   The lead core restarts at the checkpoint PC and     The trail core restarted, to RUN
                  the trail core SKEW cycles later
6       FATAL     Both cores held in flush, nothing issued            Reset only
======= ========= =================================================== ==================================

A flag is raised by a compare difference or by a parity error on the
checker's own path that rolls back (section on protection below). From the
flag until the trail core restarts, the request readies of both cores are
low, as in reset, so no request made in the flag cycle or later enters the
checker.

A rollback takes at most NSTATE + MAX_BEATS + SKEW + 16 cycles from the
later of the flag and the last outstanding system response to the lead
core's restart. With nothing outstanding and no staged beat, the flag in cycle
F is followed by FLUSH in F + 1, DRAIN in F + 2 and RESTORE from F + 3, and
the lead core restarts in F + NSTATE + 5. RESTART lasts SKEW + 1 cycles, with
the lead restart in the first and the trail restart in the last, and RUN
follows. The request readies stay low until the trail restart cycle, that
cycle included. After reset, START lasts NSTATE + 1 cycles.

DRAIN ends in the first of its cycles (the first included) in which the fetch
port, the data port and the checkpoint are idle. If none of the first
BUS_TIMEOUT DRAIN cycles is idle, the checker goes FATAL (TIMEOUT), so
STATUS.STEP shows DRAIN for exactly BUS_TIMEOUT cycles. A BUS_TIMEOUT of zero
acts as one.

Restore reads return two cycles after they are issued. A word with a double
error is not written to the cores. The checkpoint PC is checked when it is
taken for a restart, at the end of START and of RESTORE. The shadow state is
not scrubbed, so a corrected error stays and is counted again at the next
restore unless the entry was written meanwhile. Only beats that write a state
entry are staged. CHECKPOINT_PC changes in the cycle the last beat compares
equal, a few cycles before that instruction's writes reach the shadow state,
and a restore always follows the last of them. A compared beat that finds the
staging full with an incomplete instruction (a core breaking the MAX_BEATS
rule) is fatal (CHECKPOINT).

Each rollback is counted in COUNT_ROLLBACK and sets CAUSE.ROLLBACK. The retry
policy counts consecutive rollbacks. At each flag in RUN, the count is first
cleared if at least RETRY.WINDOW instructions compared equal since the last
restart. If the count then equals RETRY.LIMIT, the fault is taken as
permanent (fatal PERMANENT). Otherwise the count is incremented and the
rollback proceeds. The instructions since the last restart are counted up to
65,535 and cleared when RESTART is entered. The count is compared as at least
RETRY.LIMIT, so a count above a lowered limit is also permanent. With a limit of L, the (L + 1)-th flag in a row within the
window is therefore fatal after exactly L rollbacks. With CTRL.ROLLBACK_EN
clear, every flag is fatal (MISMATCH), unless the retry count already stands
at the limit (a limit of zero, for example), when PERMANENT is recorded as the
lower code.

Fatal Causes
~~~~~~~~~~~~

In the FATAL step both cores are held in flush, nothing is issued on either
system bus (a request already presented stays until accepted), ``fatal_o`` is
high, ``irq_o`` is high and CAUSE.FATAL_CAUSE holds the cause. Only a reset
leaves it. When several causes arise in one cycle, the lowest code is
recorded. Fatal causes are taken in every step but FATAL, and FATAL is shown
from the next cycle. A fatal cause in the first RESTART cycle at SKEW = 1 lets
the trail restart reach the trail core in the first FATAL cycle, together with
flush. Flush stays high in FATAL, so the core is flushed again in the next
cycle whichever of the two it takes first, and its outputs never leave the
checker.

====== ============ ==============================================================
Code   Cause        Condition
====== ============ ==============================================================
1      COMPARE      The two comparators of a group disagree outside a self-test cycle
2      SELFTEST     A forced difference was not flagged during the self-test
3      QUEUE        Parity error in a committed queue entry
4      DEVICE_READ  A flag while a released device read awaits its last beat's compare
5      CHECKPOINT   Double error in a restore read or in the checkpoint PC, or a
                    parity error in the index of a staged beat
6      PERMANENT    Retry limit reached
7      TIMEOUT      DRAIN lasted more than BUS_TIMEOUT cycles
8      MISMATCH     A flag with rollback disabled
====== ============ ==============================================================

Protection of the Checker's Own Path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The comparators tap the core ports, so an upset between that tap and the
system bus or the cores would otherwise go unseen. Every register on those
paths carries parity, or SECDED where it feeds the shadow state, and is
checked where the value leaves. A value that fails its check is never issued,
committed or delivered. The outcome of a single upset is listed below.

======================= ==================================================================
Store                   Outcome of a single-bit upset
======================= ==================================================================
Request stage           Parity error when the request leaves the stage, rollback
Queue, not committed    Parity error (every occupied entry is checked in every cycle),
                        rollback
Queue, committed        Fatal QUEUE, because the instruction is inside the checkpoint
Read response buffer    Parity error before delivery, rollback
Held fetch (DRAIN)      CAUSE.PARITY is set, the held request is still presented until
                        accepted and its response dropped, no further rollback
Staging, data           Carried into the shadow state as a code word, corrected and
                        counted at the next restore read
Staging, index          Fatal CHECKPOINT when the beat is written to the shadow state
Shadow state            Corrected and counted in COUNT_CORRECTED at the restore read,
                        a double error is fatal CHECKPOINT
Checkpoint PC           Corrected and counted when read for the restart, a double error
                        is fatal CHECKPOINT
======================= ==================================================================

A parity error that rolls back sets CAUSE.PARITY and raises the flag in the
next cycle if that cycle is still RUN. A parity error seen in the flag cycle
or in any other step sets CAUSE.PARITY and starts no rollback. Each failing
store reports one error, not one per cycle. A write whose last beat compares
equal in the cycle its entry fails the check, or later, is fatal (QUEUE),
because its instruction is already inside the checkpoint.

Every occupied queue entry is checked in every cycle, not only when it is
issued. A check at issue alone would find an upset of an uncommitted write
only after its commit, when its instruction is inside the checkpoint and the
error can only be fatal. The staged data travels as a code word into the
shadow state for the same reason, so a single upset there is corrected at the
restore instead of ending the run. The held fetch exists only during DRAIN, so
an upset in it cannot start a rollback of its own, and a fetch has no side
effect.

The SECDED code word is {overall parity, check[5:0], data[31:0]}. Data bit j
has the j-th six-bit column of weight two or more in increasing order (3, 5,
6, 7, 9, ...), each check bit has a unit column, and the overall parity covers
the other 38 bits.

Self-Test and Fault Injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write of SELFTEST.START starts the self-test, which runs while the cores run.
In each test cycle one comparator of one group sees a one-bit difference
forced into one compared bit, with its valid forced, while the other
comparator of that group checks the real outputs alone. The forced comparator
must flag the difference. The test walks the valid bit and every payload bit
of both comparators of every group, one bit per RUN cycle, which takes
2 x (33 + 70 + 74 + AUX_OUT_W) RUN cycles, and pauses outside RUN. A bit that
is not flagged is fatal (SELFTEST), SELFTEST.STATE reads FAIL and the walk
stops. Forced differences never raise a flag. At the end SELFTEST.STATE reads
PASS. The walk takes the groups in code order, comparator a before the
inverting comparator b, and the payload bits from bit 0 up with the valid bit
last. The forced comparator compares the trail value, with its valid set,
against the same value with the tested bit flipped. A START in PASS or FAIL
restarts the walk.

A write to INJECT with ARM set arms a one-shot fault. It flips payload bit BIT
of group GROUP of core CORE at the checker input, at that core's next valid
beat of the group presented while armed: for the fetch and data groups during
the whole request (from its first valid cycle until it is taken), for the
retire group during one beat and for the aux group during one cycle. The flip
is applied before the value reaches the request stage, the queue, the system
buses and the comparators, so a flip of the lead core's output is seen as a
real fault would be, and the rollback must contain it. INJECT.ARM reads 1
until the flip has been applied, and while a request flip is under way.

A flip starts only at the first valid cycle of a request (never in the middle
of a waiting request) and only on a beat presented in a cycle whose previous
cycle had no flag. A beat presented in the flag cycle itself can still take
it, while beats from the cycle after the flag until the first RUN cycle never
do, and the selection stays armed through the rollback. A write of INJECT
with ARM clear stores CORE, GROUP and BIT for read-back and cancels an armed
flip that has not started. A request flip under way is kept until the request
is taken, and a new INJECT written meanwhile waits for that.

Lockstep Registers
------------------

The register file is reached over APB4 with zero wait states. A write with
PSTRB other than 0xF, a write to a read-only register, a write to a locked
field and an access to an unmapped address complete with PSLVERR and change
nothing. An address with bits [1:0] not zero is unmapped, and so is an access
phase without a setup phase before it. Reserved bits read as zero and writes
to them are ignored. PREADY is low in reset and high from the first clock
edge after reset. Reads have no side effects. The map is listed below (L
marks fields locked by LOCK).

====== ================ ====== ============ ===================================================
Offset Register         Access Reset        Fields
====== ================ ====== ============ ===================================================
0x000  ID               RO     0x544B4C53   Block identifier
0x004  HWCFG0           RO     build        [7:0] SKEW, [15:8] NSTATE, [23:16] QUEUE_DEPTH,
                                            [31:24] MAX_BEATS
0x008  HWCFG1           RO     build        [7:0] MEM_WINDOWS, [15:8] MAX_OUTSTANDING,
                                            [23:16] IRQ_W, [31:24] AUX_IN_W
0x00C  HWCFG2           RO     build        [7:0] AUX_OUT_W
0x010  CTRL             RW L   0x00000001   [0] ROLLBACK_EN, [14:8] IRQ_EN for CAUSE[6:0]
0x014  LOCK             RW     0            [0] LOCK, set only. A write while set is an error
0x018  STATUS           RO     0            [2:0] STEP, [5:4] SELFTEST state, [8] LOCK,
                                            [9] INJECT armed
0x01C  CAUSE            W1C    0            [3:0] MISMATCH per group, [4] ROLLBACK,
                                            [5] CORRECTED, [6] PARITY, [7] BUS_ERROR,
                                            [9] FETCH_STRAY, [10] DATA_STRAY, W1C.
                                            [8] FATAL, [15:12] FATAL_CAUSE, read-only
0x020  RETRY            RW L   0x01000003   [7:0] LIMIT, [31:16] WINDOW
0x024  BUS_TIMEOUT      RW L   0x00001000   [23:0] drain time-out in cycles
0x028  SELFTEST         RW     0            [0] START, reads 0. [2:1] STATE
0x02C  INJECT           RW     0            [0] ARM, [1] CORE (0 lead, 1 trail), [3:2] GROUP,
                                            [14:8] BIT
0x030  CHECKPOINT_PC    RO     boot         Checkpoint PC
0x034  MISMATCH_PC      RO     0            Checkpoint PC at the last flag
0x038  MISMATCH_GROUP   RO     0            [3:0] groups that differed at the last flag
0x03C  BUS_ERR_ADDR     RO     0            Address of the last released write with an error
0x040  COUNT_ROLLBACK   RO     0            Rollbacks, saturating
0x044  COUNT_MISMATCH   RO     0            Flag cycles raised by a compare difference, so
                                            differences in several groups in one cycle
                                            count once, saturating
0x048  COUNT_CORRECTED  RO     0            Corrected single errors, saturating
0x04C  COUNT_INSTR      RO     0            Instructions whose last beat compared equal,
                                            wrapping
0x100  MEM_BASE[n]      RW L   0            [0] ENABLE, [31:2] base word address, n at 8n
0x104  MEM_MASK[n]      RW L   0            [31:2] word address bits compared, n at 8n
====== ================ ====== ============ ===================================================

A word address A lies in window n when MEM_BASE[n].ENABLE is set and
(A xor BASE) and MASK is zero in bits [31:2]. Bit 1 of MEM_BASE and bits
[1:0] of MEM_MASK read as zero. Windows beyond MEM_WINDOWS are unmapped.

``irq_o`` is high while ``fatal_o`` is high, while CAUSE.BUS_ERROR,
CAUSE.FETCH_STRAY or CAUSE.DATA_STRAY is set, or while a bit of CAUSE[6:0] is
set whose CTRL.IRQ_EN bit is set. A write of
INJECT whose BIT lies beyond the payload of its group, or a write of GROUP 3
with BIT at or above AUX_OUT_W, completes with PSLVERR and arms nothing.
SELFTEST.STATE codes are 0 IDLE, 1 RUNNING, 2 PASS and 3 FAIL. MISMATCH_GROUP
is zero for a flag raised by a parity error. MISMATCH_PC and MISMATCH_GROUP
are captured at every flag in RUN, also at a flag that ends FATAL.
COUNT_CORRECTED can advance by two in one cycle (the last restored word and
the checkpoint PC), and CAUSE.CORRECTED then sees one event. After a double
error in the checkpoint PC, CHECKPOINT_PC reads the uncorrected data bits.

Lockstep Reset
--------------

``rst_ni`` resets every control register of the checker. While it is low no
port accepts a transfer: the core request readies, the system request valids
and ``pready_o`` are low, and flush is high to both cores. After it rises the
checker is in START, flush stays high, the shadow state is loaded with
STATE_RESET, and then the lead core restarts at ``boot_addr_i`` and the trail
core SKEW cycles later. The cores must be reset with the checker. A reset in
mid-traffic drops everything queued, including committed writes, and a
request presented on a system bus is withdrawn. The system buses must be reset
with the checker, because a response owed at the reset is not expected after
it. A response that still arrives is a stray response (see Buses above). The reset is asserted asynchronously and must be released synchronously
to ``clk_i``.

Requests Meeting on One Resource
--------------------------------

The outcome where two requests meet on one address or resource is listed
below.

============================================== ==========================================================
Requests                                       Outcome
============================================== ==========================================================
Memory read and a queued write to its word     The read waits until the write is issued, then reads
                                               the written value
Memory read and a queued write to another word The order is free, the read may go first
Memory read and an older queued device read    The read waits until the device read is issued
Commit and a flag in one cycle                 The flag wins, nothing is committed
Device read release and a flag in one cycle    The flag wins, the read is not released
Compare of a device read's last beat and a     The flag wins, fatal DEVICE_READ
flag in one cycle
Differences in two groups, one cycle           One rollback, every differing group recorded
Parity error and a compare flag, one cycle     One rollback, CAUSE.PARITY and the groups recorded
A fatal cause and a flag in one cycle          FATAL
W1C of a CAUSE bit and its event, one cycle    The bit stays set
SELFTEST.START while the self-test runs        Ignored, no error
Register write during the self-test            Takes effect, the test goes on
Real difference during the self-test           Flag and rollback by the unforced comparator, the
                                               test pauses and resumes after the restart
INJECT while armed                             The new selection replaces the armed one
INJECT and a rollback                          INJECT stays armed through the rollback and flips the
                                               first matching valid beat after the restart, or the
                                               beat under way when the flag was raised if it was
                                               already applied
Reset and anything                             Reset wins
============================================== ==========================================================

Lockstep Budgets
----------------

The figures below are targets of the block. Each is measured by a top-level
test under ``make test``.

==================================== =================================================================
Item                                 Target
==================================== =================================================================
Clock                                333 MHz (3.0 ns) on ASAP7 at every corner
Fetch latency added                  0 cycles
Memory read latency added            1 cycle, plus one for each posted answer owed ahead
Throughput                           One fetch and one data request per cycle. Back-to-back writes
                                     with no stall at SKEW = 4 and QUEUE_DEPTH = 12, when the system
                                     accepts one request per cycle
Detection                            A differing output flagged at most SKEW + 2 cycles after the
                                     lead core presented it
Rollback                             At most NSTATE + MAX_BEATS + SKEW + 16 cycles from the later of
                                     the flag and the last outstanding system response to the lead
                                     core's restart
==================================== =================================================================

Lockstep Test Access
--------------------

Upsets are injected by the testbench by depositing a value into the storage
below, with the occupancy signals telling which entries hold a value. A
single flipped bit of an occupied entry is detected as stated in the
protection table.

=================================== ============================== =====================================
Storage                             Occupancy                      Entry
=================================== ============================== =====================================
``u_dport.stage_q[i]``, 2 entries   ``u_dport.stage_valid``        Request with parity
``u_dport.queue_q[i]``              ``u_dport.queue_valid``,       Request with parity
                                    ``u_dport.queue_committed``
``u_dport.rbuf_q[i]``               ``u_dport.rbuf_valid``         Read response with parity
``u_fetch.held_q``                  ``u_fetch.held_valid``         Fetch request with parity
``u_checkpoint.staging_q[i]``       ``u_checkpoint.staging_valid`` Beat, data as a code word, index
                                                                   with parity
``u_checkpoint.u_shadow.mem_q[i]``  every entry                    State entry i as a 39-bit code word
``u_checkpoint.checkpoint_pc_q``    always                         Checkpoint PC as a 39-bit code word
=================================== ============================== =====================================

Each comparator holds its per-bit difference vector in ``diff``, bit b for
payload bit b and the valid bit above the payload, in the instances
``u_compare.u_fetch_a``, ``u_compare.u_fetch_b``, ``u_compare.u_data_a``,
``u_compare.u_data_b``, ``u_compare.u_retire_a``, ``u_compare.u_retire_b``,
``u_compare.u_aux_a`` and ``u_compare.u_aux_b``. Forcing a bit of ``diff`` to
zero models a comparator bit stuck at equal.

FOC Current Controller
======================

``tks_foc`` is the field-oriented current controller of a traction inverter,
with a dead-time-safe three-phase PWM. It is a block of its own and shares only
the house primitives of rtl/common with the supervisor and the lockstep checker.

Once per update the block takes one set of ADC samples (three phase currents
and the DC-link voltage) together with the rotor's electrical angle and speed.
It transforms the currents into the rotor frame (Clarke, then Park), runs a PI
controller on each of the d and q axes with decoupling feed-forward and
conditional integration, limits the voltage vector to what the DC link can
deliver, rotates it back with the angle advanced for the control delay
(inverse Park) and turns it into three compare values by space-vector
modulation with min-max injection, normalized by the measured DC-link voltage.
The PWM unit loads the compare values at the next update point of a
center-aligned carrier, and a dead-band unit per leg drives the high and low
gate of its leg.

The block also protects the inverter. Over-current, a phase-current sum that
is not zero, a DC-link voltage outside its window, a missing ADC sample, an
invalid rotor position and a software request trip it into a programmed safe
state (all switches off, or an active short circuit through the low or the
high sides). The hardware trip input cuts all six gates without any clock
edge. Every transition of a leg, also into and out of a safe state, keeps both
of its switches off for at least the dead time.

The block has one clock (``clk_i``, 333 MHz) and one asynchronous active-low
reset (``rst_ni``). The ADC, position and register interfaces are synchronous
to ``clk_i``. The hardware trip input ``trip_ni`` is asynchronous.

FOC Parameters
--------------

The block has one parameter. The shipped builds are ADC_W = 12 (the default),
10 and 16.

========= ========= ======= ===========================================================
Parameter Range     Default Effect
========= ========= ======= ===========================================================
ADC_W     10 to 16  12      Width of the phase current samples (signed) and of the
                            DC-link sample (unsigned)
========= ========= ======= ===========================================================

FOC Ports
---------

Every port is synchronous to ``clk_i`` except ``rst_ni`` and ``trip_ni``.

=============== ===== ====== ============================================================
Port            Dir   Width  Function
=============== ===== ====== ============================================================
clk_i           in    1      Clock, 333 MHz
rst_ni          in    1      Asynchronous reset, active low, released synchronously
paddr_i         in    12     APB4 address
psel_i          in    1      APB4 select
penable_i       in    1      APB4 enable
pwrite_i        in    1      APB4 write
pwdata_i        in    32     APB4 write data
pstrb_i         in    4      APB4 write strobes
pprot_i         in    3      APB4 protection, ignored
pready_o        out   1      APB4 ready
prdata_o        out   32     APB4 read data
pslverr_o       out   1      APB4 error
adc_trig_o      out   1      Conversion start, one-cycle pulse
adc_valid_i     in    1      Sample set valid, one cycle, no backpressure
adc_ia_i        in    ADC_W  Phase current a, two's complement
adc_ib_i        in    ADC_W  Phase current b, two's complement
adc_ic_i        in    ADC_W  Phase current c, two's complement (unused in two-phase mode)
adc_vdc_i       in    ADC_W  DC-link voltage, unsigned
pos_theta_i     in    16     Electrical angle, 2^16 per turn, level
pos_omega_i     in    16     Electrical speed, two's complement, level
pos_valid_i     in    1      Position valid, level
pwm_high_o      out   3      High-side gate of legs a, b, c (bit 0 is leg a), 1 = on
pwm_low_o       out   3      Low-side gate of legs a, b, c, 1 = on
trip_ni         in    1      Hardware trip, asynchronous, active low
irq_o           out   1      Interrupt, level
state_o         out   2      Run state: 0 STOPPED, 1 RUNNING, 2 TRIPPED
=============== ===== ====== ============================================================

The position inputs are sampled in the cycle in which ``adc_valid_i`` is high.
The ADC must answer each ``adc_trig_o`` pulse with exactly one sample set,
whose samples were converted after the pulse.

FOC Number Formats
------------------

Two rules are used throughout the update. R(x, s) rounds an integer x to s
fewer fraction bits, half up, as floor((x + 2^(s-1)) / 2^s), with R(x, 0) = x.
It is also defined for negative x, and a negated result is written -R(x, s).
Sat_n(x) saturates x to the signed n-bit range -2^(n-1) to 2^(n-1) - 1. Every
product below is exact before it is rounded. The quantities and their scaling
are listed below. "Per unit" (pu) means a fraction of the full scale of the
ADC that measures the quantity.

=================== ============= =================================================================
Quantity            Format        Scaling
=================== ============= =================================================================
Phase current       ADC_W signed  1 pu = 2^(ADC_W-1) LSB
DC-link voltage     ADC_W         1 pu = 2^ADC_W LSB, voltage commands share this scale
Datapath value      24 signed     1 pu = 2^20, from the Clarke transform to the compare values
Register value      18 signed     1 pu = 2^14 (ID_MEAS, IQ_MEAS, VD_CMD, VQ_CMD), R(x, 6) saturated
Integrator          40 signed     1 pu = 2^36
Angle at the port   16            2^16 per electrical turn, wraps
Advanced angle      20            2^20 per electrical turn, wraps
Speed               16 signed     2^-32 turn per clk_i cycle (angle units per 2^16 cycles)
Current reference   16 signed     1 pu = 2^14 (IREF)
Voltage reference   16 signed     1 pu = 2^14 (VREF)
KP_D, KP_Q          16            V/A in pu, 1.0 = 2^12
KI_D, KI_Q          16            Integral gain per update, 1.0 = 2^16
LD, LQ, PSI         16            omega x LD / 2^24 is the reactance in pu, omega x PSI / 2^24 the
                                  back EMF in pu
ADVANCE             16            Angle advance in updates, 1.0 = 2^12 (reset value 1.5)
MOD_LIMIT           16            Limit of the voltage vector as a fraction of the DC link,
                                  1.0 = 2^16 (reset value 37837, about 1/sqrt(3))
PERIOD, compare     16            clk_i cycles
DEADTIME, MIN_PULSE 12            clk_i cycles
=================== ============= =================================================================

The speed of 1 at the port is 333 MHz / 2^32, about 0.078 Hz electrical, so
the range is about +/-2.5 kHz. It does not depend on PERIOD or DOUBLE.

FOC Run States and Update Points
--------------------------------

The carrier counts up from 0 to PERIOD and back down. The cycle with count 0
(valley) belongs to the up half and the cycle with count PERIOD (peak) to the
down half, so each half is PERIOD cycles long and a carrier period lasts
2 x PERIOD cycles. The first cycle after reset is a valley.

The update points are the valleys and, while DOUBLE is in effect, also the
peaks. Every change that happens at an update point u is made at the clock edge
that starts cycle u, from the values held in cycle u - 1, so cycle u already
runs with the new values and a register write used at u must complete in cycle
u - 2 or earlier. The changes made at an update point are:

* the active compare set is replaced by the pending set (FOC Pending and Active
  Sets);
* at a valley, the carrier's PERIOD and DOUBLE are replaced, by those of the
  loaded set if the block is RUNNING in cycle u - 1, and by the PERIOD register
  and CTRL.DOUBLE if it is STOPPED or TRIPPED in cycle u - 1 (a RUNNING valley
  that loads no set keeps them). A set is loaded also at a valley at which the
  block stops because CTRL.ENABLE is clear, and its compare values are then
  discarded with the active set;
* the carrier's trigger delay is replaced by that of the loaded set at every
  update point that loads one, and by the TRIG_DELAY register at a valley
  while STOPPED or TRIPPED;
* the effective mode (STATUS.MODE) is taken from CTRL.MODE;
* a RUNNING block with CTRL.ENABLE = 0 becomes STOPPED, and at a valley a
  STOPPED block with CTRL.ENABLE = 1 becomes RUNNING.

A trip cause makes the block TRIPPED in the cycle after the cause (FOC
Protection), and a successful clear makes it STOPPED in the cycle after the
write. On a trip CTRL.ENABLE is cleared. The run state is shown on
``state_o`` and in STATUS.

The ADC is triggered only from RUNNING. With d the carrier's trigger delay in
effect from an update point u, ``adc_trig_o`` is high in cycle u + d + 1 if
the block is RUNNING in cycle u + d, so a trigger can still show in the first
cycle after the block has left RUNNING. Such a trigger starts no conversion,
so nothing is pending when the next run starts. The registers keep TRIG_DELAY
below PERIOD, and an update copies both in one cycle, so the delay in effect
is always below the carrier's PERIOD and every update point has exactly one
trigger, in one of the cycles u + 1 to u + PERIOD. CMP_TRIG_DELAY shows the
delay in effect.

A TRIG_DELAY written while RUNNING takes effect at the update point that loads
the first set copied after the write (FOC Update Sequence), and PERIOD and
DOUBLE follow the same rule, so no write has to wait for the carrier. The
register checks fix the order of the writes: PERIOD first when both rise, and
TRIG_DELAY first when both fall. A raised delay needs no further care. A delay
lowered by D cycles brings the trigger of the point that loads it D cycles
closer to the trigger before, and a trigger that comes while the conversion
before it is still pending trips SAMPLE_TIMEOUT (FOC Sample Path). While
RUNNING, software therefore lowers TRIG_DELAY in steps no larger than the
interval between update points less the ADC's conversion time, and waits for
CMP_TRIG_DELAY to show each step before it writes the next.

FOC Carrier and Leg References
------------------------------

While RUNNING with an active set, the reference of a leg with compare value C
asks for the high side in cycle t when the carrier is below C on the way up or
at or below C on the way down, and for the low side otherwise:

  ref(t) = HIGH if (up and count(t) < C) or (down and count(t) <= C), else LOW

Each half-period then holds exactly C high cycles, the duty cycle is
C / PERIOD, and C = 0 and C = PERIOD give no pulse of the other side. While
STOPPED, and while RUNNING before the first set has been loaded, every leg
asks for OFF. The reference is registered, so the dead-band unit sees in cycle
t + 1 the request of cycle t. While TRIPPED the dead-band units see the safe
state request instead, from the trip latch in the same cycle.

FOC Dead Time
-------------

Each dead-band unit turns its request (HIGH, LOW or OFF) into its two gate
flops. With q(t) the request seen in cycle t, the gates of cycle t + 1 are set
as follows:

* q(t) = OFF: both gates off.
* q(t) asks for one side and the other side is on in cycle t: both gates off.
* q(t) asks for a side that is on in cycle t: it stays on.
* q(t) asks for a side and both are off in cycle t: that side comes on if q
  was the same in each of the cycles t - DEADTIME to t and both gates were off
  in each of the cycles t - DEADTIME + 1 to t. Otherwise both stay off.

The side that is on therefore turns off in the cycle after the request
changes, and the other side comes on after exactly DEADTIME cycles with both
off. A request that changes back earlier starts the count again, because the
request must be the same over the whole count. The same rule carries out the
safe states, so a change into or out of an active short circuit keeps the dead
time too. Both gates of a leg are never on together. DEADTIME is 1 to 4095.

The gate outputs come from the gate flops through one AND cell per pin that
the hardware trip cuts (FOC Protection). MIN_PULSE must be at least DEADTIME
plus the switch's own minimum on-time, because a reference pulse of C cycles
turns the switch on for C - DEADTIME cycles.

FOC Sample Path
---------------

A conversion is pending from the cycle after a trigger until a sample set
answers it. A set that arrives (``adc_valid_i`` high) in cycle a while RUNNING
is handled as follows:

* no conversion pending: the set is dropped as STRAY;
* a conversion pending and an update in flight: the set answers the conversion
  and is dropped as OVERRUN;
* otherwise the set answers the conversion and starts an update.

A set that arrives while STOPPED or TRIPPED is dropped as STRAY and is not
checked. Leaving RUNNING abandons the pending conversion and the update in
flight (FOC Update Sequence). A set converted before the block left RUNNING
would answer the first trigger of the next run if it arrived after that
trigger, so software lets at least the ADC's conversion time pass between
leaving RUNNING and the valley at which CTRL.ENABLE starts the block again.

Every set that arrives while RUNNING is checked, dropped ones included. The
offsets of cycle a are subtracted first, each trimmed current being
Sat(ADC_W+1)(sample - OFFSET) in ADC LSB. In two-phase mode (CTRL.THREE_PHASE = 0) adc_ic_i is
ignored and the third current is -ia - ib of the trimmed values. The checks
below assert their cause in cycle a + 1, provided the block is still RUNNING
in that cycle.

============== ================================================================
Cause          Condition on the set
============== ================================================================
OVERCURRENT    Any of the three trimmed currents (the reconstructed one in
               two-phase mode) above OC_LIMIT or below -OC_LIMIT
PHASE_SUM      Three-phase mode only, abs(ia + ib + ic) above SUM_LIMIT
               (trimmed currents)
VDC_HIGH       DC-link sample above VDC_MAX
VDC_LOW        DC-link sample below VDC_MIN
POSITION       pos_valid_i low
============== ================================================================

The sample time-out counts from the trigger of the pending conversion and is
never restarted by a later trigger. With a trigger in cycle g, a set in cycles
g + 1 to g + SAMPLE_TIMEOUT answers it, and otherwise SAMPLE_TIMEOUT is
asserted in cycle g + SAMPLE_TIMEOUT + 1. A trigger in a cycle in which a
conversion is still pending asserts SAMPLE_TIMEOUT in the next cycle. A set
and a trigger in the same cycle do not meet, because the set answers the
pending conversion and the trigger starts the next one.

An update is in flight from cycle a + 1 until the cycle before its pending set
is complete (STATUS.BUSY).

FOC Update Sequence
-------------------

An update runs the steps below on a fixed schedule. Its pending set is
complete in cycle a + 93 for a sample set that arrived in cycle a, in every
mode and at every ADC_W, within the budget of 128 cycles.
The update takes a copy of the registers it uses in cycle a + 2, so a write
that completes in cycle a + 1 or earlier is used, and it uses the effective
mode and the integrators of cycle a + 2. The copy covers the gains,
references, MOD_LIMIT, ADVANCE, LD, LQ, PSI, the DUTY registers, MIN_PULSE,
CTRL.DECOUPLE, PERIOD, CTRL.DOUBLE and TRIG_DELAY.

In the steps below ta, tb and tc are the trimmed currents, v is the DC-link
sample, theta and omega the position inputs, and P and D the copied PERIOD and
DOUBLE. Constants with 1/K are computed at elaboration in the package, with K
the gain of the 20 micro-rotations, K = prod over i = 0 to 19 of
sqrt(1 + 2^-2i) (about 1.6467603). Each constant is its real value rounded to
the nearest integer.

=========== =================================== ==========
Constant    Definition                          Value
=========== =================================== ==========
CA          2^24 / (3 K)                        3396005
CB          2^24 / (sqrt(3) K)                  5882052
S3          2^24 x sqrt(3) / 2                  14529495
INVK        2^24 / K                            10188014
A[i]        2^26 x atan(2^-i) / (2 pi)          A[0] = 8388608, A[19] = 20
SEED[k]     2^24 x 64 / (65 + 2k), k = 0 to 31  SEED[0] = 16519105
=========== =================================== ==========

Clarke transform
~~~~~~~~~~~~~~~~

  i_alpha = Sat24(R((2 ta - tb - tc) x CA, ADC_W + 3))

  i_beta = Sat24(R((tb - tc) x CB, ADC_W + 3))

Both carry the factor 1/K, so the rotator needs no gain correction.

Rotator
~~~~~~~

The rotator turns a vector (x, y) of datapath values by an advanced angle phi
(20 bits, counterclockwise). It works on 27-bit values X and Y (1 pu = 2^23)
and a 26-bit residual angle Z (2^26 per turn):

1. X = 8 x, Y = 8 y.
2. The two top bits of phi select a turn by 0, 90, 180 or 270 degrees:
   (X, Y) becomes (X, Y), (-Y, X), (-X, -Y) or (Y, -X).
   Z = 64 x (phi mod 2^18).
3. For i = 0 to 19, with d = +1 when Z >= 0 and -1 otherwise:
   X' = X - d x R(Y, i), Y' = Y + d x R(X, i), Z' = Z - d x A[i].
4. The outputs are Sat24(R(X, 3)) and Sat24(R(Y, 3)).

The vector grows by K. The input vectors of both passes are shorter than 4 pu,
so no value overflows. The rotator is iterative. It takes one vector at a
time, applies the quarter turn and micro-rotation 0 as it takes the vector and
one further micro-rotation per cycle, and returns the result 20 cycles after
the vector. It can take the next vector in the cycle of the last
micro-rotation, so it is ready again 19 cycles after a vector. The next update
cannot start before the current one has left the loop, so the two passes of an
update never meet in it. Leaving RUNNING drops a vector in flight.

Park pass
~~~~~~~~~

  (id, iq) = rotate((i_alpha, i_beta), (-16 x theta) mod 2^20)

Advanced angle, limit and decoupling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With N = P cycles per update when D = 1 and N = 2P otherwise:

  theta_adv = (16 x theta + R(omega x ADVANCE x N, 24)) mod 2^20

  vdc = v x 2^(20 - ADC_W)

  V_max = R(vdc x MOD_LIMIT, 16)

With CTRL.DECOUPLE = 1 the feed-forward terms are

  wld = Sat24(R(omega x LD, 4)), wlq = Sat24(R(omega x LQ, 4)), wpsi = Sat24(R(omega x PSI, 4))

  ff_d = Sat24(-R(wlq x iq, 20)), ff_q = Sat24(R(wld x id, 20) + wpsi)

and with CTRL.DECOUPLE = 0 both are zero.

PI controllers
~~~~~~~~~~~~~~

For each axis x (d with KP_D and KI_D, q with KP_Q and KI_Q), with the
reference ref = 64 x IREF field:

  e = Sat24(ref - i), P = Sat24(R(e x KP, 12)), I' = Sat40(I + e x KI)

  u = Sat24(P + R(I', 16) + ff)

I is the integrator, whose 16 extra fraction bits keep the whole of KI x e,
so an error of one LSB still integrates.

Voltage limit
~~~~~~~~~~~~~

The d axis has priority. Both limits are taken from the unrounded product
A = vdc x MOD_LIMIT (V_max with 16 more fraction bits), because the q limit
changes by V_max / L_q times any error of the d-axis values, which is large
where vd lies close to V_max. With U = 2^16 x u_d:

  vd = V_max and L_q = 0 when U > A, vd = -V_max and L_q = 0 when U < -A

  otherwise vd = u_d and L_q = floor(sqrt((A^2 - (2^16 x vd)^2) / 2^32))

  vq = u_q clamped to -L_q .. L_q

The radicand of L_q is truncated to an integer below 2^40, and its 20-bit
root is computed one bit per cycle. The d axis counts as beyond its limit when
U > A or U < -A, and the q axis when u_q > L_q or u_q < -L_q.

An axis is held when its candidate lies beyond its limit and its error drives
further into the limit (u > limit and e > 0, or u < -limit and e < 0). The
integrator of an axis that is not held takes I', and that of a held axis
keeps I. The integrators are written before the next update can start.

Inverse Park pass and modulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

  (v_alpha, v_beta) = rotate((vd, vq), theta_adv)

  p = R(v_beta x S3, 24), h = R(v_alpha, 1)

  va = v_alpha, vb = p - h, vc = -p - h

  v0 = -R(max(va, vb, vc) + min(va, vb, vc), 1), w_x = v_x + v0

The reciprocal of the DC-link sample uses no divider. With v' = max(v, 1),
n is the number of shifts that bring the leading one of v' to bit ADC_W - 1,
M = v' x 2^(n + 16 - ADC_W) (so 2^15 <= M < 2^16) and k is bits 14 to 10 of
M. Starting from y = SEED[k], two Newton steps give

  t = R(M x y, 15), y = R(y x (2^25 - t), 24)

and then

  q = R(y x INVK, 24), g = R(q x P, 16)

  C_x = floor(P / 2) + R(w_x x g, 27 - n), clamped to 0 .. P

This is P / 2 + (v_x + v0) x P / v_dc with v_dc in pu, the 1/K of the inverse
Park pass folded into g. Last, the minimum pulse is applied. A value C with
0 < C < MIN_PULSE becomes 0 if 2C < MIN_PULSE and MIN_PULSE otherwise, and a
value with 0 < P - C < MIN_PULSE becomes P if 2(P - C) < MIN_PULSE and
P - MIN_PULSE otherwise. Because every half-period obeys this, a pulse that
spans an update point is also either absent or at least MIN_PULSE long. The
three values, P, D and the copied TRIG_DELAY form the pending set.

Modes
~~~~~

The effective mode selects where an update starts. CURRENT runs every step.
VOLTAGE takes u_d = 64 x VD_REF and u_q = 64 x VQ_REF in place of the PI
outputs, applies the voltage limit and leaves the integrators unchanged. DUTY
computes as VOLTAGE and then replaces C_a, C_b and C_c by DUTY_A, DUTY_B and
DUTY_C clamped to 0 .. P, before the minimum pulse. The checks and trips work
in every mode. The integrators are zero in every cycle in which the block is
not RUNNING or the effective mode is not CURRENT, so they are cleared whenever
CURRENT is entered and on a trip. A change of mode with an update in flight
lets that update finish in its old mode.

When the pending set is complete, the registers ID_MEAS, IQ_MEAS (id, iq),
VD_CMD, VQ_CMD (vd, vq, each R(x, 6) saturated to 18 bits), VDC (v) and THETA
(theta_adv) take the values of the update, COUNT_UPDATES counts and
EVENTS.UPDATE is set. An update in flight when the block leaves RUNNING is
abandoned: it completes no set, writes no register and leaves the integrators
cleared.

FOC Pending and Active Sets
---------------------------

A pending set is complete in the cycle in which it first shows in
STATUS.PENDING. At an update point u the pending set that is complete in cycle
u - 1 becomes the active set, unless its PERIOD or DOUBLE differs from the
carrier's and u is a peak, in which case it waits for the next valley. At a
valley the carrier takes the PERIOD and DOUBLE of the set it loads, so compare
values always run against the PERIOD they were computed for. At every update
point that loads a set, the carrier takes the set's trigger delay. A pending
set is replaced by the next complete set if it has not been loaded.

LATE is set at an update point u when an update is in flight in cycle u - 1,
so a set completed in the cycle of an update point waits for the following
point and is counted. The active set is held until the next load and is shown
in CMP_A, CMP_B, CMP_C and CMP_PERIOD. When the block leaves RUNNING the
pending and active sets are discarded.

FOC Protection
--------------

The trip causes are listed below with their bit in TRIP.

=== ============== =========== ===========================================================
Bit Cause          Source      Condition
=== ============== =========== ===========================================================
0   HARDWARE       trip unit   trip_ni low for TRIP_FILTER consecutive cycles after its
                               two-flop synchronizer
1   OVERCURRENT    sense       FOC Sample Path
2   PHASE_SUM      sense       FOC Sample Path
3   VDC_HIGH       sense       FOC Sample Path
4   VDC_LOW        sense       FOC Sample Path
5   SAMPLE_TIMEOUT sense       FOC Sample Path
6   POSITION       sense       FOC Sample Path
7   SOFTWARE       registers   Write of the software trip key to TRIP_CLEAR, asserted
                               in the cycle in which the write completes
=== ============== =========== ===========================================================

A cause asserted in cycle c is latched in TRIP from cycle c + 1, and the block
is TRIPPED from cycle c + 1. TRIP.FIRST holds the lowest-numbered cause among
those asserted in the first cycle, and later causes only add bits. On a trip
CTRL.ENABLE is cleared, the integrators are cleared and the dead-band units
receive the safe-state request from the trip latch. HARDWARE always selects
OFF. Every other cause selects CTRL.SAFE_STATE (OFF, ASC_LOW or ASC_HIGH,
reset value OFF). A latched HARDWARE overrides the safe state of other causes.
In OFF both switches of every leg are off in the cycle after the request. In
ASC_LOW the high sides are off in that cycle and the low sides come on
DEADTIME cycles later, and ASC_HIGH is the mirror image. An over-current set
arriving in cycle a therefore turns every switch off by cycle a + 3 in safe
state OFF.

``trip_ni`` cuts all six gate outputs with no clock edge involved. It sets a
cut flop asynchronously, and that flop drives one AND cell on each gate pin.
The cut is released at a clock edge only when the synchronized ``trip_ni`` is
high in the cycle before and either HARDWARE is not latched or all six gate
flops are off in that cycle. The release also waits for ``trip_ni`` to pass a
reset synchronizer of its own, so that a glitch too short for the
synchronizer still ends at a clock edge. After a rejected glitch the pins
follow the gate flops again from the cycle that starts at the third rising
edge after ``trip_ni`` rises. A short glitch therefore only removes on-time,
and a pulse long enough to latch HARDWARE never lets a gate come back on. With
``trip_ni`` falling in cycle f and staying low, the filter asserts HARDWARE in
cycle f + TRIP_FILTER + 1, so it is latched from cycle f + TRIP_FILTER + 2.
The synchronizer resets to high, so a ``trip_ni`` that is low when ``rst_ni``
is released counts as falling in the first cycle after reset.
HARDWARE and SOFTWARE trip the block in every run state, the sense causes
only while RUNNING.

A write of the clear key to TRIP_CLEAR succeeds only if no cause is asserted
in that cycle and the synchronized ``trip_ni`` is high. It clears TRIP, and a
TRIPPED block becomes STOPPED (all gates off) in the next cycle. Otherwise the
write completes with PSLVERR and changes nothing, so a new cause in the cycle
of a clear wins. From STOPPED, CTRL.ENABLE starts the block at the next
valley. STRAY, OVERRUN and LATE are events, not trips. They set their EVENTS
bit and counter and can raise ``irq_o``. STRAY and OVERRUN are events of cycle
a + 1 of their set, LATE of its update point and UPDATE of the cycle in which
the pending set is complete.

FOC Register Access
-------------------

The registers are 32 bits wide and word aligned on a 12-bit APB4 address.
PREADY is high in every cycle out of reset, so every access completes in its
first access phase cycle, and PPROT is ignored. The following accesses are
refused. A refused access completes with PSLVERR high and changes nothing.

* any access to an unmapped address (including PADDR[1:0] other than zero);
* a write with PSTRB other than 0xF, or to a read-only register;
* a write to a locked register or field while LOCK is set;
* a write to a stopped-only register or field while the block is not STOPPED;
* a field value outside the range given in the map (including a MODE or
  SAFE_STATE of 3);
* a CTRL write with ENABLE = 1 while TRIPPED (a write in the cycle of the
  cause itself is accepted, and ENABLE stays clear);
* a TRIP_CLEAR write of a value other than the two keys, or of the clear key
  while a cause is asserted or ``trip_ni`` is low.

A field of a CTRL write is locked or stopped-only only when the write changes
it. PRDATA is zero in every cycle except one that completes an error-free
read. Reserved bits read zero and ignore written values.

FOC Register Map
----------------

The register map is listed below. L marks a register locked by LOCK, S a
register that can be written only while STOPPED. RW1S bits are set by writing
one, W1C bits are cleared by writing one, and a write of any value clears a WC
register.

====== ============== ==== ===== ==================================================================
Offset Register       Type Flags Fields and reset values
====== ============== ==== ===== ==================================================================
0x000  ID             RO         0x464F_4301
0x004  HWCFG          RO         [4:0] ADC_W
0x008  CTRL           RW         [0] ENABLE, [2:1] MODE (0 CURRENT, 1 VOLTAGE, 2 DUTY),
                                 [3] DOUBLE, [4] THREE_PHASE (S), [5] DECOUPLE,
                                 [7:6] SAFE_STATE (0 OFF, 1 ASC_LOW, 2 ASC_HIGH) (L, S),
                                 [8] IE_TRIP, [12:9] IE_EVENTS (bit order of EVENTS), reset 0
0x00C  LOCK           RW1S       [0] LOCK, cleared only by reset (a write of 0 is accepted)
0x010  STATUS         RO         [1:0] STATE, [3:2] MODE in effect, [4] BUSY, [5] TRIP_N
                                 (synchronized trip_ni), [6] ACTIVE (an active set is loaded),
                                 [7] PENDING
0x014  TRIP           RO         [7:0] CAUSES, [10:8] FIRST (zero while CAUSES is zero)
0x018  TRIP_CLEAR     WO         0x5AFE_C1EA clears, 0xA5A5_0FF0 is the software trip, reads 0
0x01C  EVENTS         W1C        [0] STRAY, [1] OVERRUN, [2] LATE, [3] UPDATE
0x020  PERIOD         RW   L     [15:0] 256 to 65535, at least 2 x MIN_PULSE and above
                                 TRIG_DELAY, reset 16650
0x024  DEADTIME       RW   L S   [11:0] 1 to 4095, reset 100
0x028  MIN_PULSE      RW   L S   [11:0] 0 to 4095, at most PERIOD / 2, reset 200
0x02C  TRIG_DELAY     RW         [15:0] below PERIOD, reset 0 (FOC Run States and Update Points)
0x030  SAMPLE_TIMEOUT RW   L S   [15:0] 1 to 65535, reset 1000
0x034  TRIP_FILTER    RW   L S   [11:0] 1 to 4095, reset 4
0x040  OFFSET_A       RW         [15:0] signed, ADC LSB, reset 0
0x044  OFFSET_B       RW         [15:0] signed, reset 0
0x048  OFFSET_C       RW         [15:0] signed, reset 0
0x050  OC_LIMIT       RW   L S   [15:0] ADC LSB, reset 0xFFFF
0x054  SUM_LIMIT      RW   L S   [15:0] ADC LSB, reset 0xFFFF
0x058  VDC_MIN        RW   L S   [15:0] ADC LSB, reset 0
0x05C  VDC_MAX        RW   L S   [15:0] ADC LSB, reset 0xFFFF
0x060  KP_D           RW         [15:0] reset 0
0x064  KI_D           RW         [15:0] reset 0
0x068  KP_Q           RW         [15:0] reset 0
0x06C  KI_Q           RW         [15:0] reset 0
0x070  IREF           RW         [15:0] ID_REF, [31:16] IQ_REF, signed, reset 0
0x074  VREF           RW         [15:0] VD_REF, [31:16] VQ_REF, signed, reset 0
0x078  DUTY_A         RW         [15:0] compare value, reset 0
0x07C  DUTY_B         RW         [15:0] reset 0
0x080  DUTY_C         RW         [15:0] reset 0
0x084  LD             RW         [15:0] reset 0
0x088  LQ             RW         [15:0] reset 0
0x08C  PSI            RW         [15:0] reset 0
0x090  ADVANCE        RW         [15:0] reset 0x1800
0x094  MOD_LIMIT      RW         [15:0] reset 37837
0x0A0  ID_MEAS        RO         [17:0] id of the last update, sign-extended
0x0A4  IQ_MEAS        RO         [17:0] iq, sign-extended
0x0A8  VD_CMD         RO         [17:0] vd, sign-extended
0x0AC  VQ_CMD         RO         [17:0] vq, sign-extended
0x0B0  VDC            RO         [15:0] DC-link sample of the last update
0x0B4  THETA          RO         [19:0] advanced angle of the last update
0x0B8  CMP_A          RO         [15:0] active compare value of leg a, zero with no active set
0x0BC  CMP_B          RO         [15:0] leg b
0x0C0  CMP_C          RO         [15:0] leg c
0x0C4  CMP_PERIOD     RO         [15:0] PERIOD of the carrier, [16] DOUBLE of the carrier,
                                 reset 16650
0x0C8  CMP_TRIG_DELAY RO         [15:0] trigger delay of the carrier, reset 0
0x0D0  COUNT_UPDATES  WC         Completed updates, saturating, a write clears it
0x0D4  COUNT_LATE     WC         LATE events, saturating, a write clears it
0x0D8  COUNT_DROPPED  WC         STRAY and OVERRUN sets, saturating, a write clears it
====== ============== ==== ===== ==================================================================

``irq_o`` is high while any EVENTS bit is set whose IE_EVENTS bit is set, or
while TRIP.CAUSES is nonzero and IE_TRIP is set. The EVENTS bits, the counters
and the values of the last update change in the cycle after their event, and
the STATUS bits in the cycle of theirs. A counter write in the cycle of its
event clears the counter, and that count is lost. A W1C write to EVENTS in the
cycle of an event that sets the same bit leaves the bit set (the event of a
STRAY or OVERRUN set of cycle a is in cycle a + 1).

FOC Requests That Meet
----------------------

The outcome wherever two requests meet on one resource is listed below.

============================================= =====================================================
Requests                                      Outcome
============================================= =====================================================
Sample set while an update is in flight       Dropped as OVERRUN, checked
Sample set with no conversion pending         Dropped as STRAY, checked while RUNNING
Pending set completed in the cycle of an      Waits for the next update point, LATE
update point
PERIOD, DOUBLE or TRIG_DELAY written in cycle Takes effect at the following valley
u - 1 or u of a STOPPED valley u
PERIOD, DOUBLE or TRIG_DELAY written while    Each takes effect at the update point that loads the
RUNNING                                       first set copied after its write, so a set copied
                                              between two writes carries the first only
Trip cause in the cycle of a TRIP_CLEAR       Trip wins, the clear is refused with PSLVERR
Trip cause in the cycle of an ENABLE write    Trip wins, ENABLE stays clear
trip_ni low during a dead time or an active   All gates off at once, HARDWARE latched, safe state OFF
short circuit
Mode change with an update in flight          The update finishes in its old mode, the new mode
                                              starts with the next update
Trigger while a conversion is pending         SAMPLE_TIMEOUT at once
Register write and the copy of an update      Used when it completes by cycle a + 1 of the update's
                                              sample set
Event and W1C clear of its bit                The event wins
============================================= =====================================================

FOC Reset
---------

``rst_ni`` resets every control register. While it is low all six gate
outputs are off (the gate flops reset asynchronously), ``adc_trig_o`` is low,
no sample set is taken, ``pready_o`` is low and ``state_o`` is STOPPED. After
reset the block is STOPPED with the carrier running from a valley, PERIOD at
its reset value and LOCK clear. A reset in mid-update drops the update, and a
reset during a dead time or an active short circuit turns every gate off at
once. The reset is asserted asynchronously and must be released synchronously
to ``clk_i``. ``pready_o`` rises in the first cycle after reset.

FOC Budgets
-----------

The figures below are the specification's. They are measured by tests at the
top level and reported in the README with the make target that measured them.

====================== ===================================================================
Item                   Budget
====================== ===================================================================
Clock                  333 MHz (3.0 ns) on ASAP7, every corner
Update latency         adc_valid_i to a complete pending set, at most 128 cycles
Update rate            One update per update point with DOUBLE at every PERIOD from 256,
                       whenever the set arrives at least 129 cycles before the next point
Digital trip           Over-current set (adc_valid_i) to every switch off, at most 4
                       cycles in safe state OFF
Hardware trip          Every gate off with the clock stopped, HARDWARE latched within
                       TRIP_FILTER + 3 cycles, no gate on again after a latched pulse
Dead time              Never both on, at least DEADTIME cycles off on every hand-over,
                       exactly DEADTIME for a hand-over that is not cut short
Accuracy               RTL equal to the model, id and iq within 1 LSB of the 18-bit
                       format, compare values in VOLTAGE mode within 2 counts
Size                   Below 40,000 cells at the default build
====================== ===================================================================

The accuracy figures are taken against a double-precision evaluation of the
same formulas without rounding (Clarke, rotation by theta or theta_adv as
reals, modulation with the exact reciprocal), on random operating points with
every trimmed current within the ADC range, the DC link between half and full
scale, any angle, speed, ADVANCE and PERIOD, and MIN_PULSE at 0.

FOC Design Decisions
--------------------

The design departs from the reviewed plan in the points below.

* The rotator works on 27-bit X and Y with 20 micro-rotations. Its angle input
  has the 20 bits of the advanced angle, and its residual angle carries six
  more bits, so that the rounding of the 20 table entries stays well below the
  accuracy budget. Fewer stages than the 24 first planned were enough for both
  accuracy figures and save area.
* The voltage limit takes both axes' limits from the unrounded product
  vdc x MOD_LIMIT (FOC Update Sequence), because a q limit computed from the
  rounded V_max missed the compare accuracy close to the d-axis limit.
* The plan's ID_IQ and VD_VQ registers are split into ID_MEAS, IQ_MEAS,
  VD_CMD and VQ_CMD, because each value has 18 bits.
* The ADC is triggered and its sets are checked only from RUNNING. While
  STOPPED the gates are off, and while TRIPPED a cause is already latched and
  the safe state held, so no conversion is started. A trigger decided in the
  last RUNNING cycle still shows in the cycle after it.
* A leg asks for OFF after the block enters RUNNING until the first set is
  loaded, so the gates never run on a compare set of an earlier run.
* DEADTIME is at least 1, so that every hand-over has a dead time.
* The rotator is iterative, with one micro-rotation per cycle. The plan first
  asked for a pipeline that takes one vector per cycle, but an update sends
  only two vectors, the second after the PI and the limit, so the 20 stages
  stood idle almost all the time and held a third of the block's cells. The
  iterative rotator gives the same results in the same cycles.
* The trigger delay travels with the pending set, as PERIOD and DOUBLE do. A
  delay taken from the register at once could lie beyond the carrier's PERIOD
  while a raised PERIOD waits for its set, and that update point would get no
  trigger. A lowered delay moves one trigger closer to the one before it, and
  the block cannot know the ADC's conversion time, so the size of each step
  is left to software (FOC Run States and Update Points).
* The release of the gate cut waits for a reset synchronizer of its own
  (FOC Protection), so a glitch that the trip_ni synchronizer never sees
  cannot meet the recovery time of the cut flop.
