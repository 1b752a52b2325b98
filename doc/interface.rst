.. ============================================================================
.. interface.rst : ports, registers and behaviour at the ports
.. ============================================================================

###############################
Murnavo-PCU Interface Datasheet
###############################

.. sectnum::

Murnavo-PCU controls droop response, frequency and voltage of a compute tile
of up to 16 cores on one shared rail. Everything seen at its ports and
registers is specified here, fully enough to build a reference model from.

Parameters
==========

The top level ``mvp_pcu`` has the four parameters below in release 1.1. The
fifth, ``EXCHANGE_EN``, belongs to budget exchange and is listed ahead of its
RTL.

==================== ======= ===================================================
Parameter            Default Meaning
==================== ======= ===================================================
``NUM_CORES``        16      Number of cores, 2 to 16
``CURRENT_LIMIT_EN`` 1       Package current, peak-current compare and current
                             throttle present
``RESIDENCY_EN``     1       Limit-residency counters present
``CORE_RAIL_EN``     1       Per-core rails: one integrated regulator per core
                             behind the shared rail
``EXCHANGE_EN``      1       Budget exchange between compute tiles, not in
                             release 1.1
==================== ======= ===================================================

Budget exchange (section *Budget Exchange*) is specified here ahead of its
RTL. Release 1.1 has no ``EXCHANGE_EN`` parameter and none of the ``exch_*``
ports, ID.EXCHANGE_EN reads zero, and the exchange offsets 0x400 to 0x45C and
the exchange bits of COMMIT, STATUS, IRQ_EN and COUNTER_CLEAR are not
implemented, so an access to those offsets is an access to an unmapped address.

Ports
=====

Every port is synchronous to ``clk_i``. Inputs are sampled at the rising edge,
and every output is driven from a register unless the table says otherwise.
Per-core ports are packed arrays indexed by core, ``[NUM_CORES-1:0]``, and the
width column gives the width of one element times N, the core count.

==================== ===== ========= ===========================================
Port                 Dir   Width     Description
==================== ===== ========= ===========================================
``clk_i``            in    1         Clock, 575 MHz
``rst_ni``           in    1         Reset, active low, asserted asynchronously
                                     and released synchronously to ``clk_i``
``apb_psel_i``       in    1         APB4 select
``apb_penable_i``    in    1         APB4 enable
``apb_pwrite_i``     in    1         APB4 write
``apb_paddr_i``      in    12        APB4 byte address
``apb_pwdata_i``     in    32        APB4 write data
``apb_pstrb_i``      in    4         APB4 write strobes
``apb_pprot_i``      in    3         APB4 protection, ignored
``apb_prdata_o``     out   32        APB4 read data
``apb_pready_o``     out   1         APB4 ready
``apb_pslverr_o``    out   1         APB4 error
``droop_code_i``     in    63 x N    Droop sensor thermometer code, every cycle
``temp_code_i``      in    8 x N     Thermal sensor code
``temp_valid_i``     in    1 x N     Thermal code valid strobe
``snap_req_o``       out   1 x N     Activity snapshot request
``snap_valid_i``     in    1 x N     Snapshot beat valid
``snap_ready_o``     out   1 x N     Snapshot beat ready
``snap_count_i``     in    16 x N    Snapshot beat, one event count
``snap_last_i``      in    1 x N     Snapshot beat is the last of its snapshot
``stretch_o``        out   1 x N     Clock-stretch request
``throttle_o``       out   3 x N     Issue-throttle level
``ratio_o``          out   6 x N     Frequency ratio code to the clock generator
``ratio_req_o``      out   1 x N     Ratio request
``ratio_ack_i``      in    1 x N     Ratio acknowledge
``rail_vcode_o``     out   8         Rail voltage code to the regulator
``rail_req_o``       out   1         Rail request
``rail_ack_i``       in    1         Rail acknowledge
``core_vcode_o``     out   8 x N     Core regulator code, 5 mV steps
``core_vreq_o``      out   1 x N     Core regulator request
``core_vack_i``      in    1 x N     Core regulator acknowledge
``irq_o``            out   1         Interrupt, active high, level
``shutdown_req_o``   out   1         Shutdown request, held until reset
``exch_in_i``        in    32        Exchange message from upstream
``exch_in_valid_i``  in    1         Exchange message valid
``exch_in_ready_o``  out   1         Exchange message taken
``exch_out_o``       out   32        Exchange message to downstream
``exch_out_valid_o`` out   1         Exchange message valid
``exch_out_ready_i`` in    1         Exchange message taken downstream
==================== ===== ========= ===========================================

The core regulator ports exist in every build. Each core's ``core_vreq_o``,
``core_vcode_o`` and ``core_vack_i`` form a four-phase handshake with the
rules of the rail's (see *Handshakes*). Without ``CORE_RAIL_EN`` the two
outputs are held at zero and ``core_vack_i`` is ignored. With it,
``core_vreq_o`` is low and ``core_vcode_o`` holds the boot core code (120)
while ``rst_ni`` is low.

The number formats at the ports and in the registers are these.

================ ========================================================
Quantity         Format
================ ========================================================
Frequency ratio  6-bit unsigned, f = ratio x 100 MHz
Voltage code     8-bit unsigned, V = code x 5 mV
Throttle level   3-bit, level n removes n of every 8 issue slots
Droop code       6-bit ones count of the corrected sensor code, calibrated
Temperature      8-bit, 1 degree C per step, code = T + 40 degrees C
Filtered temp    8.4 unsigned, same offset
Activity sum     33-bit unsigned
Power, current   20-bit unsigned, 8 fraction bits (W, A)
Energy           64-bit unsigned, one power step for one interval
================ ========================================================

Reset
=====

``rst_ni`` resets every control register of the block. It must be held low
across at least one rising edge of ``clk_i``. ``rst_ni`` may fall at any time.
It must rise synchronously to ``clk_i``, from a reset synchronizer outside the
block clocked by ``clk_i``. While it is asserted,
``apb_pready_o``, ``snap_ready_o``, ``snap_req_o``, ``ratio_req_o``,
``rail_req_o``, ``core_vreq_o``, ``exch_in_ready_o``, ``exch_out_valid_o``,
``irq_o`` and ``shutdown_req_o`` are low, ``exch_out_o`` is zero,
``stretch_o`` and ``throttle_o`` are zero, ``ratio_o`` holds the boot ratio
(8), ``rail_vcode_o`` holds the boot code (120, or 128 with
``CORE_RAIL_EN``) and ``core_vcode_o`` holds the boot core code (120 with
``CORE_RAIL_EN``, zero without). No
port accepts a transfer while the block is in reset. The first APB access
after reset completes normally, including one whose setup cycle is cycle 0
(see *Timebase*). An access held in its access phase through reset takes
cycle 0 as its setup cycle, so a write completes in cycle 1 and a read in
cycle 2.

Reset does not reach the regulator, the core regulators, the clock generators
or the cores. The
sequencer therefore resynchronizes with them after reset (see *Resynchronization after reset*),
and the telemetry input realigns the snapshot framing (see *Snapshots*).

A regulator, core regulator or clock generator that is reset on its own is
seen by the block only through its acknowledge. A request that it loses stays up, times out and
raises its fault as any missing acknowledge does, and a later acknowledge of
that request is still taken. The frequency and voltage invariant rests on the
acknowledged state, so while it is in reset a regulator must hold the rail at
or above its last acknowledged code, a core regulator its output between the
lower and the higher of its last acknowledged and its last requested code,
and a clock generator its clock at or below its last acknowledged ratio. Each
holds its acknowledge low while in reset. Software can restore a lost handshake only by a reset of the block.

Timebase
========

An interval is 575 cycles. Cycle 0 of interval 0 is the cycle that ends with
the first rising edge of ``clk_i`` at which ``rst_ni`` is high. A control
period is ``PERIOD.PERIOD_M1 + 1`` intervals. The
period index advances at each interval start and wraps to zero at the interval
start that follows an index equal to or above ``PERIOD_M1``, using the
value of ``PERIOD_M1`` in the last cycle of the ending interval. A control-period
boundary is cycle 0 of an interval whose period index is zero, so cycle 0 of
interval 0 is a boundary.

APB Access
==========

Timing
------

A write completes in its first access cycle (``apb_pready_o`` high with
``apb_penable_i``). The register changes at the end of that cycle. A read
completes in its second access cycle. The read data is the register value in
the first access cycle, so a counter read returns the value before any
increment of that cycle.

Errors
------

The access completes with ``apb_pslverr_o`` high, and nothing changes, in
these cases:

* any access to an unmapped address, including per-core blocks of cores at or
  above ``NUM_CORES`` and reserved offsets (read data is zero),
* a write to a read-only register,
* a write with ``apb_pstrb_i`` other than ``4'hF``,
* a write to a register that the lock blocks (see *Lock*),
* a write to a shadow register of a group whose commit is pending (see *Shadow Groups*),
* a write that would leave budget exchange enabled in software DVFS mode,
  that changes EXCH_CFG.MASTER, TILE_ID or UNIT_SHIFT while EXCH_CFG.EN is
  set, or that sets UNIT_SHIFT above 10 (see *Budget Exchange*).

An address whose two low bits are not zero is unmapped. A write to a
register or field of a feature removed by a build option is accepted without
error and ignored, and it reads zero. This rule takes precedence over the
read-only, lock and pending rules above, but a write with a partial strobe is
refused everywhere. Reserved bits read zero and ignore writes. A
write-one-to-clear register ignores zero bits.

Build options
-------------

The build options remove these registers and fields.

==================== ==========================================================
Option at zero       Removed registers and fields
==================== ==========================================================
``CURRENT_LIMIT_EN`` PEAK_CURRENT and CURRENT_HYST of the limit group (shadow
                     and active), STATUS.CURRENT, IRQ_EN.CURRENT,
                     CAP_STATUS.CURRENT_THROTTLE, THROTTLE_CFG.CURRENT_LEVEL,
                     RES_CURRENT, and PKG_CURRENT when ``CORE_RAIL_EN`` is
                     also zero
``RESIDENCY_EN``     RES_DROOP, RES_CURRENT, RES_THERMAL, RES_CAP
``CORE_RAIL_EN``     VREG_TIMEOUT, VREG_FAULT, HEADROOM of VF_CFG (shadow and
                     active), STATUS.CORE_FAULT, IRQ_EN.CORE_FAULT,
                     VREG_STATUS, CURRENT
``EXCHANGE_EN``      Every register at offsets 0x400 to 0x45C,
                     COMMIT.EXCH_TILE, COMMIT.EXCH_MASTER, STATUS.EXCH,
                     IRQ_EN.EXCH, COUNTER_CLEAR.EXCHANGE
==================== ==========================================================

PKG_CURRENT stays with per-core rails, because the package power is then
formed from the per-core currents.

Lock
----

Writing one to ``CTRL.LOCK`` sets the lock, which holds until reset. While it
is set, every write to ``CTRL``, ``COMMIT`` and every register of access type
RW (including the shadow registers and VREG_TIMEOUT) returns PSLVERR. Writes
to the W1C registers (STATUS, SENSOR_FLAGS, VREG_FAULT and EXCH_FAULT) and to
``COUNTER_CLEAR`` are still accepted.

Interrupt
---------

``irq_o`` is a registered OR of the STATUS bits whose IRQ_EN bit is set. It
is high in cycle t+1 exactly when some STATUS bit and its IRQ_EN bit are both
set in cycle t, so it rises one cycle after the bit reads set and falls one
cycle after the W1C write or the IRQ_EN write takes effect.

Collisions
----------

Where software and hardware meet on one register the outcome is fixed.

========================================== ===================================
Case                                       Outcome
========================================== ===================================
Hardware set and W1C of one status bit     The bit is set
in one cycle
Hardware set and W1C of one VREG_FAULT     The bit is set
bit in one cycle
W1C of a VREG_FAULT bit in the cycle of a  The bit reads clear from the next
late core regulator acknowledge and a new  cycle, unless the sequencer sets it
target                                     again in the same cycle
Commit write in the cycle of a boundary    The group is adopted at the next
                                           boundary
Counter increment and counter read         Read returns the value before the
in one cycle                               increment
Counter increment and ``COUNTER_CLEAR``    The counter becomes 1
in one cycle
Read of ``ENERGY_LO``                      ``ENERGY_HI`` reads the high half
                                           captured by that read
Commit write while the group is pending    No effect, the write completes
                                           without error
Commit write of the weights or limits in   No effect, the write completes
the boundary cycle that adopts that        without error
group's pending commit
Exchange commit write in the cycle of the  The group is adopted at the next
RESYNC that adopts its group               RESYNC (see *Budget Exchange*)
========================================== ===================================

Register Map
============

All registers are 32 bits wide at word-aligned byte offsets. The access types
are RO (read-only), RW, W1C (write one to clear), W1S (write one to set, reads
pending state) and WO (write-only pulse, reads zero).

Global registers
----------------

The global registers are listed below.

====== ================= ==== ===========================================
Offset Name              Type Description
====== ================= ==== ===========================================
0x000  ID                RO   Identification and build options
0x004  CTRL              RW   Lock and mode
0x008  COMMIT            W1S  Shadow group commit and pending
0x00C  PERIOD            RW   Control period length
0x010  STATUS            W1C  Sticky status
0x014  IRQ_EN            RW   Interrupt enables, one per STATUS bit
0x018  COUNTER_CLEAR     WO   Counter clear pulses
0x01C  TIME              RO   Period index and interval count
0x020  DVFS_TIMEOUT      RW   Regulator and clock-generator timeouts
0x024  RAIL_STATUS       RO   Rail handshake state
0x028  THROTTLE_CFG      RW   Minimum dwell and current throttle level
0x02C  TELEM_CFG         RW   Snapshot timeouts and temperature filter
0x030  THERMAL_CFG       RW   Hot and critical trip levels
0x034  LEAK_L0           RW   Leakage at the reference point
0x038  LEAK_COEF         RW   Leakage exponent coefficients
0x03C  LEAK_REF          RW   Leakage reference temperature and voltage
0x040  WINDOW_CFG        RW   Window time constants and power scale
0x044  VREG_TIMEOUT      RW   Core regulator timeout
0x048  VREG_FAULT        W1C  Core regulator faults, one bit per core
0x080  PKG_POWER         RO   Package power of the last interval
0x084  PKG_CURRENT       RO   Package current of the last interval
0x088  SHORT_AVG         RO   Short-window average power
0x08C  LONG_AVG          RO   Long-window average power
0x090  ENERGY_LO         RO   Energy counter, low half (captures high)
0x094  ENERGY_HI         RO   Energy counter, captured high half
0x098  BUDGET            RO   Package budget of the last control period
0x09C  GRANTED_SUM       RO   Granted cost sum of the last allocation
0x0A0  MIN_FEASIBLE      RO   Minimum feasible budget
0x0A4  CAP_STATUS        RO   Cap throttle and limiting loop
0x0A8  MAX_TEMP          RO   Maximum filtered temperature
0x0AC  INTERVAL_STATUS   RO   Interval-path completion cycle
0x100  LIMIT_SHADOW[12]  RW   Limit group, shadow
0x140  LIMIT_ACTIVE[12]  RO   Limit group, active
0x200  VF_SHADOW[16]     RW   V/F table, shadow, four codes per word
0x240  VF_CFG_SHADOW     RW   Guard band, voltage cap, minimum ratio,
                              headroom, shadow
0x280  VF_ACTIVE[16]     RO   V/F table, active
0x2C0  VF_CFG_ACTIVE     RO   Guard band, voltage cap, minimum ratio,
                              headroom, active
0x300  WEIGHT_SHADOW[24] RW   Event weights, shadow
0x380  WEIGHT_ACTIVE[24] RO   Event weights, active
0x400  EXCH_*            --   Budget exchange (see *Budget Exchange*)
0x800  CORE[c]           --   Per-core block at 0x800 + 0x80 x c
====== ================= ==== ===========================================

Per-core registers
------------------

Each core has a block of registers at ``0x800 + 0x80 x c`` for c below
``NUM_CORES``.

====== ================ ==== ===========================================
Offset Name             Type Description
====== ================ ==== ===========================================
0x00   DROOP_CFG        RW   Trip levels, hysteresis, throttle, enables
0x04   DROOP_CAL        RW   Calibration offset, window, release time
0x08   CORE_REQ         RW   Software ratio request, floor, weight
0x10   SENSOR_STATUS    RO   Calibrated code, windowed minimum, trips
0x14   SENSOR_FLAGS     W1C  All-ones and all-zeros sticky flags
0x18   DVFS_STATUS      RO   Ratio handshake state
0x1C   THROTTLE_STATUS  RO   Applied level, cause, stretch
0x20   DROOP_COUNT1     RO   Level-one trip count
0x24   DROOP_COUNT2     RO   Level-two trip count
0x28   RES_DROOP        RO   Cycles with droop as the cause
0x2C   RES_CURRENT      RO   Cycles with current as the cause
0x30   RES_THERMAL      RO   Cycles with thermal as the cause
0x34   RES_CAP          RO   Cycles with cap as the cause
0x38   TEMP_STATUS      RO   Filtered temperature and trips
0x3C   SNAP_STATUS      RO   Snapshot stale flag and count
0x40   ACT_SUM_LO       RO   Activity sum, bits 31 to 0
0x44   ACT_SUM_HI       RO   Activity sum, bit 32
0x48   DYN_POWER        RO   Dynamic power of the last interval
0x4C   LEAK_POWER       RO   Leakage power of the last interval
0x50   ALLOC_STATUS     RO   Allocated ratio of the last control period
0x54   VREG_STATUS      RO   Core regulator handshake state
0x58   CURRENT          RO   Current of the last interval
====== ================ ==== ===========================================

Offsets 0x0C and 0x5C to 0x7C of each block are unmapped.

Field definitions
-----------------

Fields not listed are reserved. Reset values are in hexadecimal unless
written otherwise.

=================== ======= ======================= ===== ====================
Register            Bits    Field                   Reset Meaning
=================== ======= ======================= ===== ====================
ID                  31:16   MAGIC                   4D56  Constant
ID                  15:12   VERSION                 2     Release, 2 for 1.1
ID                  11      EXCHANGE_EN             par   Build option
ID                  10      CORE_RAIL_EN            par   Build option
ID                  9       RESIDENCY_EN            par   Build option
ID                  8       CURRENT_LIMIT_EN        par   Build option
ID                  4:0     NUM_CORES               par   Core count
CTRL                0       LOCK                    0     Set only
CTRL                1       AUTO_MODE               0     Targets from the
                                                          allocator
COMMIT              0       VF                      0     Commit V/F group
COMMIT              1       WEIGHTS                 0     Commit weights
COMMIT              2       LIMITS                  0     Commit limit group
COMMIT              3       EXCH_TILE               0     Commit exchange tile
                                                          group
COMMIT              4       EXCH_MASTER             0     Commit exchange
                                                          master group
PERIOD              7:0     PERIOD_M1               07    Intervals per period
                                                          minus one
STATUS, IRQ_EN      0       VF_TABLE_ERR            0     Commit refused
STATUS, IRQ_EN      1       REG_FAULT               0     Regulator timeout
STATUS, IRQ_EN      2       CLK_FAULT               0     Clock timeout
STATUS, IRQ_EN      3       DROOP                   0     A level tripped
STATUS, IRQ_EN      4       SENSOR                  0     All-ones or all-zeros
STATUS, IRQ_EN      5       HOT                     0     Hot trip
STATUS, IRQ_EN      6       CRITICAL                0     Critical trip
STATUS, IRQ_EN      7       STALE                   0     Snapshot stale
STATUS, IRQ_EN      8       FLOOR_CONFLICT          0     Floors yielded
STATUS, IRQ_EN      9       CURRENT                 0     Peak-current throttle
STATUS, IRQ_EN      10      CAP                     0     Cap throttle rose
STATUS, IRQ_EN      11      CORE_FAULT              0     Core regulator
                                                          timeout
STATUS, IRQ_EN      12      EXCH                    0     Exchange fault
COUNTER_CLEAR       0       DROOP_COUNTS            0     Clear DROOP_COUNT1/2
COUNTER_CLEAR       1       RESIDENCY               0     Clear RES_*
COUNTER_CLEAR       2       EXCHANGE                0     Clear EXCH_ROTATIONS
                                                          and EXCH_RESYNCS
TIME                7:0     PERIOD_INDEX            0     Interval in period
TIME                31:16   INTERVAL_COUNT          0     Intervals since
                                                          reset, wrapping
DVFS_TIMEOUT        15:0    REG_TIMEOUT             2000  Cycles, 0 disables
DVFS_TIMEOUT        31:16   CLK_TIMEOUT             0400  Cycles, 0 disables
RAIL_STATUS         7:0     ACK_CODE                par   Acknowledged code
RAIL_STATUS         15:8    REQ_CODE                par   Code on the port
RAIL_STATUS         23:16   TARGET_CODE             par   Rail target
RAIL_STATUS         24      PENDING                 0     Request outstanding
RAIL_STATUS         25      BOOT_DONE               0     Resynchronized
RAIL_STATUS         26      ADOPTING                0     Table adoption
THROTTLE_CFG        7:0     DWELL                   10    Minimum dwell, cycles
THROTTLE_CFG        10:8    CURRENT_LEVEL           4     Current throttle level
TELEM_CFG           5:0     FIRST_BEAT_TIMEOUT      30    Cycles, at most 63
TELEM_CFG           13:8    STALL_LIMIT             08    Total stall cycles
                                                          per snapshot
TELEM_CFG           18:16   TEMP_FILTER_SHIFT       2     Filter 2^-n
THERMAL_CFG         7:0     HOT                     8C    Code (100 C)
THERMAL_CFG         15:8    CRITICAL                9B    Code (115 C)
THERMAL_CFG         18:16   HOT_THROTTLE            4     Level on a hot trip
THERMAL_CFG         27:24   HOT_HYST                2     Hot release
                                                          hysteresis, degrees
LEAK_L0             19:0    L0                      00200 Power format
LEAK_COEF           15:0    COEF_T                  0000  Signed, 16 fraction
                                                          bits per degree
LEAK_COEF           31:16   COEF_V                  0000  Signed, 16 fraction
                                                          bits per code
LEAK_REF            7:0     T0                      41    Temperature code
LEAK_REF            15:8    V0                      B4    Voltage code
WINDOW_CFG          4:0     SHORT_SHIFT             08    2^n intervals
WINDOW_CFG          12:8    LONG_SHIFT              0E    2^n intervals
WINDOW_CFG          31:16   POWER_SCALE             0100  Estimator scale
VREG_TIMEOUT        15:0    TIMEOUT                 2000  Cycles, 0 disables
VREG_FAULT          c       FAULT[c]                0     Core c timed out,
                                                          c below NUM_CORES
PKG_POWER           19:0    POWER                   00000 Power format
PKG_CURRENT         19:0    CURRENT                 00000 Current format
SHORT_AVG, LONG_AVG 19:0    AVERAGE                 00000 Power format
ENERGY_LO/HI        31:0    ENERGY                  0     Energy counter
BUDGET              19:0    BUDGET                  00000 Power format
GRANTED_SUM         19:0    SUM                     00000 Power format
MIN_FEASIBLE        19:0    MF                      00000 Power format
CAP_STATUS          2:0     CAP_LEVEL               0     Cap throttle level
CAP_STATUS          5:4     LIMITING_LOOP           0     0 none, 1 short,
                                                          2 long, 3 thermal
CAP_STATUS          8       CURRENT_THROTTLE        0     Peak-current active
MAX_TEMP            11:0    TEMP                    0     Filtered, 8.4
INTERVAL_STATUS     9:0     BUSY_END                0     Cycle package results
                                                          were final
VF_SHADOW/ACTIVE[i] 8k+7:8k CODE[4i+k]              par   Code of ratio 4i+k,
                                                          reset 100 + 2 x r
VF_CFG_*            7:0     GUARD                   04    Guard band, codes
VF_CFG_*            15:8    VMAX                    F0    Maximum rail code
VF_CFG_*            21:16   RATIO_MIN               08    Minimum ratio
VF_CFG_*            31:24   HEADROOM                par   Core regulator
                                                          dropout, codes
WEIGHT_*[e]         11:0    WEIGHT                  001   Weight of event e
=================== ======= ======================= ===== ====================

The three codes of RAIL_STATUS reset to 78 (the boot code 120), or to 80 with
``CORE_RAIL_EN`` (the boot rail code 128). HEADROOM resets to 08 with
``CORE_RAIL_EN``.

VREG_FAULT bit c is set when a core regulator request of core c times out,
and it reads set from the cycle after VREG_STATUS.TIMED_OUT of that core,
as does STATUS.CORE_FAULT. STATUS.CORE_FAULT is the summary and the interrupt
source. The VREG_FAULT bit is what holds the core (see *DVFS Sequencing*), and
writing one to it releases the core. Clearing STATUS.CORE_FAULT releases
nothing.

The limit group words, at offsets 0x00 to 0x2C of LIMIT_SHADOW and
LIMIT_ACTIVE, are these.

====== ================ ====== ======== =========================================
Offset Name             Bits   Reset    Meaning
====== ================ ====== ======== =========================================
0x00   SHORT_LIMIT      19:0   0C800    Short-window power limit (200 W)
0x04   LONG_LIMIT       19:0   0AF00    Long-window power limit (175 W)
0x08   THERMAL_LIMIT    7:0    87       Temperature limit code (95 C)
0x0C   PEAK_CURRENT     19:0   19000    Peak current limit (400 A)
0x10   CURRENT_HYST     19:0   00A00    Current throttle hysteresis (10 A)
0x14   BUDGET_MAX       19:0   19000    Maximum package budget (400 W)
0x18   SHORT_GAIN       31:0   1F000000 KP 8.8 in 31:16, KI 0.16 in 15:0
0x1C   LONG_GAIN        31:0   1F000000 As SHORT_GAIN
0x20   THERMAL_GAIN     31:0   40008000 As SHORT_GAIN
0x24   SHORT_MARGIN     19:0   00100    Setpoint below the short limit
0x28   LONG_MARGIN      19:0   00100    Setpoint below the long limit
0x2C   THERMAL_MARGIN   7:0    02       Setpoint below the thermal limit
====== ================ ====== ======== =========================================

The per-core fields are these.

================= ====== ============== ===== ================================
Register          Bits   Field          Reset Meaning
================= ====== ============== ===== ================================
DROOP_CFG         5:0    LEVEL1         00    Level-one trip level
DROOP_CFG         13:8   LEVEL2         00    Level-two trip level
DROOP_CFG         21:16  HYST           00    Hysteresis, codes
DROOP_CFG         26:24  THROTTLE       0     Level-two throttle level
DROOP_CFG         30     L1_EN          0     Level one enabled
DROOP_CFG         31     L2_EN          0     Level two enabled
DROOP_CAL         5:0    OFFSET         00    Calibration offset, signed
DROOP_CAL         10:8   WINDOW         0     Minimum window, 2^n intervals
DROOP_CAL         23:16  RELEASE        00    Release time, cycles
CORE_REQ          5:0    RATIO          08    Software request
CORE_REQ          13:8   FLOOR          08    Allocator floor ratio
CORE_REQ          23:16  WEIGHT         01    Allocator priority weight
SENSOR_STATUS     5:0    CODE           00    Calibrated code
SENSOR_STATUS     13:8   WINMIN         3F    Windowed minimum
SENSOR_STATUS     16     L1_TRIP        0     Level one tripped
SENSOR_STATUS     17     L2_TRIP        0     Level two tripped
SENSOR_FLAGS      0      ALL_ONES       0     All-ones code seen
SENSOR_FLAGS      1      ALL_ZEROS      0     All-zeros code seen
DVFS_STATUS       5:0    ACK_RATIO      08    Acknowledged ratio
DVFS_STATUS       13:8   REQ_RATIO      08    Ratio on the port
DVFS_STATUS       21:16  TARGET         08    Clamped target
DVFS_STATUS       24     PENDING        0     Request outstanding
DVFS_STATUS       25     TIMED_OUT      0     Outstanding past its timeout
THROTTLE_STATUS   2:0    LEVEL          0     Level on ``throttle_o``
THROTTLE_STATUS   6:4    CAUSE          0     0 none, 1 droop, 2 current,
                                                3 thermal, 4 cap
THROTTLE_STATUS   8      STRETCH        0     Value on ``stretch_o``
DROOP_COUNT1/2    31:0   COUNT          0     Trip onsets, saturating
RES_*             31:0   CYCLES         0     Cause cycles, saturating
TEMP_STATUS       11:0   TEMP           0     Filtered temperature, 8.4
TEMP_STATUS       16     HOT            0     Hot trip active
TEMP_STATUS       17     CRITICAL       0     Critical trip seen
TEMP_STATUS       31:24  INVALID_COUNT  0     Invalid codes, saturating
SNAP_STATUS       0      STALE          0     Last interval stale
SNAP_STATUS       15:8   STALE_COUNT    0     Stale intervals, saturating
ACT_SUM_LO/HI     32:0   ACT_SUM        0     Activity sum
DYN_POWER         19:0   POWER          0     Dynamic power
LEAK_POWER        19:0   POWER          0     Leakage power
ALLOC_STATUS      5:0    RATIO          0     Allocated ratio
VREG_STATUS       7:0    ACK_CODE       78    Acknowledged core code
VREG_STATUS       15:8   REQ_CODE       78    Code on ``core_vcode_o``
VREG_STATUS       23:16  TARGET_CODE    78    Core code target
VREG_STATUS       24     PENDING        0     Request outstanding
VREG_STATUS       25     TIMED_OUT      0     Outstanding past its timeout
CURRENT           19:0   CURRENT        0     Current of the last interval
================= ====== ============== ===== ================================

VREG_STATUS shows the core regulator handshake of its core as DVFS_STATUS
shows the clock handshake. TARGET_CODE is ``CODE[target] + GUARD`` of the
core's clamped target and is defined from BOOT_DONE on.

Shadow Groups
=============

The V/F group (VF_SHADOW and VF_CFG_SHADOW, HEADROOM included), the weights
and the limit group are shadowed. Software writes a group's shadow registers
and then writes one to its COMMIT bit. The bit then reads one (pending). The group is copied to
its active registers at the first control-period boundary after the cycle of
the commit write. In the boundary cycle itself the active registers and the
COMMIT bit still read the old state, and both change for reads whose first
access cycle follows the boundary. The
weights and the limit group are copied at that boundary. The V/F group is
copied by the sequencer, at the first such boundary at which its adoption can
start, after the rail is made safe for both tables (see *Table adoption*).

While a group's commit is pending, writes to its shadow registers return
PSLVERR and leave them unchanged. A shadow group therefore cannot change
between its check and its adoption.

A VF commit is checked when it is written. The table must be non-decreasing
(entry r+1 at or above entry r for every r),
``CODE[RATIO_MIN] + GUARD + HEADROOM`` must not exceed ``VMAX``, and VMAX
must not exceed the reset VMAX (240), which is the highest rail code the
block ever requests. Ratio 0 must also fit both the active and the shadow
group under the lower VMAX, with the larger HEADROOM of the two, because an
adoption applies both groups at once:
``max(ACTIVE.CODE[0] + ACTIVE.GUARD, SHADOW.CODE[0] + SHADOW.GUARD) +
max(ACTIVE.HEADROOM, SHADOW.HEADROOM)`` must not exceed
``min(ACTIVE.VMAX, SHADOW.VMAX)``. Sums do not wrap.

With ``CORE_RAIL_EN`` two more checks apply. HEADROOM must not exceed VMAX,
and ``VMAX - HEADROOM`` must not exceed 232, the reset VMAX less the reset
HEADROOM. After a reset the resynchronization sets every core code to 232
while the ratios are still those set before the reset, so a group that allows
a higher core code is refused. For example, a group with VMAX 240 and
HEADROOM 2 is refused whatever its table. HEADROOM reads zero without
``CORE_RAIL_EN``, and the checks are then those of release 1.0.

A failing group is refused: COMMIT.VF stays zero, STATUS.VF_TABLE_ERR is set,
and the write completes without PSLVERR.

Droop Path
==========

Sensor code and bubble correction
---------------------------------

``droop_code_i`` is a thermometer code with ones from bit 0 upward. Each bit is
corrected by a three-input majority of itself and its two neighbours. Below
bit 0 the neighbour is taken as one, and above bit 62 as zero. The count
``n`` is the number of ones in the corrected code. The calibrated code is
``n + OFFSET``, with OFFSET signed, saturated to 0 and 63.

Trip and release points
-----------------------

For each level ``L`` (LEVEL1 or LEVEL2) the trip position is
``p = L - OFFSET - 1`` and the release position is ``q = p + HYST``, both
saturated at 62 from above. A sample trips the level when ``p >= 0`` and
corrected bit ``p`` is zero. A sample is at the release point when ``q < 0``
or corrected bit ``q`` is one. For a clean code this means a trip when the
unsaturated calibrated code ``n + OFFSET`` is below ``L``, and a release point
when it is at least ``L + HYST``. Note that with saturation an all-ones code
never trips, and a level whose position is 62 or above trips on every other
code. An all-zeros code trips every enabled level whose trip position is zero
or more.

A write to DROOP_CFG or DROOP_CAL applies to samples presented from the second
cycle after the write's access cycle. This holds for every field that acts on
the trip path, the enables, RELEASE and THROTTLE included.

Trip state and release time
---------------------------

Each level has a trip state. For a sample that trips an enabled level, the
state is set. For any other sample the state stays set until the level has
seen ``RELEASE + 1`` consecutive samples at the release point, and it clears
with the last of them. A sample that is not at the release point restarts the
count, and so does a sample that trips, even when its release bit is one
(a double bubble can do that). Clearing the level's enable clears its state for the next sample.

Outputs and latency
-------------------

A sample presented at ``droop_code_i`` in cycle n drives the outputs in cycle
n+3. ``stretch_o`` is one when either level's state is set after that sample.
The droop throttle request is THROTTLE when level two's state is set and zero
otherwise. The latency is fixed and does not depend on sequencer state, APB
traffic, register writes or the other sources.

Throttle arbitration
--------------------

Each core's throttle has four sources: droop (above), current (package-wide,
``CURRENT_LIMIT_EN`` only), thermal (per core) and cap (package-wide). The
target is the highest level requested. A target above the applied level is
applied in the next cycle. A target below it is applied once the present
level has been on ``throttle_o`` for at least ``DWELL + 1`` cycles, and it
goes straight to the target.

DWELL, CURRENT_LEVEL and HOT_THROTTLE reach the arbiters in the cycle after
the access cycle of the write that sets them. After a write whose access
cycle is A, cycle A+1 is the first that the arbiters decide with the new
values, so ``throttle_o`` and CAUSE can first follow them in cycle A+2. The
cycles that the present level has been on ``throttle_o`` are counted
independently of DWELL, and a new DWELL therefore also applies to the level
already applied. For example, a level that has been on ``throttle_o`` since
cycle A-1 or earlier, with a lower target held back by DWELL = 16, falls in
cycle A+2 after a write of DWELL = 1.

THROTTLE_STATUS.CAUSE names the first source, in the order droop, current,
thermal, cap, that is active. Droop is active while either level's state is
set, and another source while its request is non-zero. The cause is zero when
no source is active. CAUSE and LEVEL are the values for the outputs of the
same cycle, so a source becomes the cause one cycle after its request reaches
the arbiter, when its level can first be on ``throttle_o``. Droop is the cause
from cycle n+3 for a sample presented in cycle n, with ``stretch_o``, a
thermal request from cycle t+3 for a code presented in cycle t, and the
current throttle from cycle 562 of the interval that turns it on.

Counters and flags
------------------

DROOP_COUNT1 and DROOP_COUNT2 count the samples at which a level's state
becomes set. RES_DROOP, RES_CURRENT, RES_THERMAL and RES_CAP are the
residency counters. A residency counter counts a cycle in which its source is
the CAUSE at the end of that cycle, so a read whose first access cycle is t
returns the cycles before t. Every counter saturates at 2^32 - 1, and
COUNTER_CLEAR clears them across all cores. STATUS.DROOP is set when a level
of any core becomes set. The clear reaches the counters in
the cycle after the write's access cycle, and a counter that counts in that
cycle reads 1 afterwards. For a sample presented in cycle n, DROOP_COUNT1,
DROOP_COUNT2 and STATUS.DROOP change in cycle n+3, with the outputs.

A raw code of all ones sets SENSOR_FLAGS.ALL_ONES, a raw code of all zeros sets
SENSOR_FLAGS.ALL_ZEROS, and either sets STATUS.SENSOR. For a sample presented
in cycle n the bits read set from cycle n+2.

Software side path
-------------------

SENSOR_STATUS.CODE in cycle t holds the calibrated code of the sample
presented in cycle t-3. The offset is added two cycles after the sample, with
the OFFSET value of that cycle, so a DROOP_CAL write applies to CODE from the
sample presented in the cycle before the write's access cycle. The trip path
is not affected by this, and follows the rule under *Trip and release
points*.

SENSOR_STATUS.WINMIN holds the minimum of the values CODE shows during the
cycles of the last complete window. A window is ``2^WINDOW`` intervals and
starts at an interval whose INTERVAL_COUNT is a multiple of ``2^WINDOW``. It
runs from cycle 0 of its first interval to cycle 574 of its last, and WINMIN
shows its minimum from cycle 1 of the interval that starts the next window.
WINDOW is read at every interval start, so a change ends the running window
at the next aligned start. The values CODE shows in the first three cycles
after reset are left out. Until the first window completes WINMIN reads 63.
L1_TRIP and L2_TRIP in cycle t show the levels' states after the sample
presented in cycle t-2, one cycle ahead of ``stretch_o``.

DVFS Sequencing
===============

Legality
--------

The active V/F group gives a code ``CODE[r]`` for every ratio r. A ratio r is
legal at rail code v when ``CODE[r] + GUARD <= v``. A core's frequency is the
higher of its acknowledged and requested ratio, and the rail voltage is the
lower of the acknowledged code and any requested code. At every cycle after
RAIL_STATUS.BOOT_DONE is set, every core's frequency is legal at the rail
voltage.

Targets
-------

In software mode the targets come from CORE_REQ.RATIO. In automatic mode they
are the last target set the allocator published. Until the first one, the set
holds the boot ratio (8) for every core, which is clamped like any other
target. DVFS_STATUS.TARGET and RAIL_STATUS.TARGET_CODE are
defined from BOOT_DONE on. Every target is clamped to
at least RATIO_MIN and at most RMAX, the highest ratio that is legal at VMAX.
New targets are taken at once, including in the middle of a transition.

Handshakes
----------

Every request to the regulator and to each clock generator is a four-phase
handshake. The request rises with its code, holds the code until the
acknowledge rises, and then falls. No new request is issued until the
acknowledge has fallen. A request is never withdrawn except by reset. The
acknowledged state is updated when the acknowledge rises. RAIL_STATUS.ACK_CODE
and DVFS_STATUS.ACK_RATIO take the requested code in the cycle after the first
cycle in which the acknowledge is high with its request high, also during the
resynchronization after reset. RAIL_STATUS.PENDING and DVFS_STATUS.PENDING
read the request output, so they clear in that same cycle.

Rules
-----

The sequencer applies three rules at every cycle, to every handshake that is
idle.

1. A core whose target is below its acknowledged ratio is requested at its
   target at once.
2. The rail target is the largest ``CODE[target] + GUARD`` over all cores. The
   rail is requested at its target when the target is above the acknowledged
   code. It is requested at a lower target only when every core's
   acknowledged and requested ratios are legal at that code and no clock
   handshake is past its timeout.
3. A core whose target is above its acknowledged ratio is requested at its
   target only when the target is legal at the acknowledged rail code, no
   rail request at a lower code is outstanding, and the rail is not lowered in
   the same cycle.

Timeouts and faults
-------------------

A rail request not acknowledged within REG_TIMEOUT cycles of its rise sets
STATUS.REG_FAULT once. The timeout is reached when the request has been up
without an acknowledge for REG_TIMEOUT consecutive cycles, and an acknowledge
seen in the last of them is in time. For a request that rises in cycle r the
timeout is reached in cycle ``r + REG_TIMEOUT - 1``, and STATUS.REG_FAULT reads
set from two cycles after the cycle in which the timeout is reached. Timeouts also apply to the handshakes of
the resynchronization after reset. While REG_FAULT is set, no rail request and no ratio
increase is issued, and decreases are still requested. The outstanding request
stays up, and a late acknowledge updates the acknowledged code. Software
clears the fault by writing one to STATUS.REG_FAULT.

A ratio request not acknowledged within CLK_TIMEOUT cycles sets
STATUS.CLK_FAULT and the core's DVFS_STATUS.TIMED_OUT. The clock timeouts of
all cores are counted on one shared tick of P cycles. P is 1 for CLK_TIMEOUT
below 128, and otherwise the power of two for which
``64 x P <= CLK_TIMEOUT < 128 x P``. TIMED_OUT reads set from cycle r + L
for a request that rises in cycle r and has been up without an acknowledge
for L consecutive cycles, where
``CLK_TIMEOUT <= L <= CLK_TIMEOUT + 2P - 2``, so it is exact below 128. The
bound holds for a request during which CLK_TIMEOUT is not written.
STATUS.CLK_FAULT reads set from the cycle after TIMED_OUT. TIMED_OUT
reads clear from the cycle in which ACK_RATIO takes the acknowledged ratio. While any core is TIMED_OUT, the rail is
not lowered.

Both timeouts are read in every cycle, so a write to DVFS_TIMEOUT applies from
the cycle after its access cycle, also to a request that is already waiting,
and the time already waited counts against the new value. A rail request
whose wait has reached the new REG_TIMEOUT times out in the cycle after the
access cycle, as if its REG_TIMEOUT cycles had ended there, unless the
acknowledge is seen in that cycle. A write that raises REG_TIMEOUT extends the
wait to the new value. Writing 0 stops the timeout of a waiting request, and
a later nonzero write counts every cycle it has waited.

A ratio request numbers the ticks from its rise. The first tick at or after
the rise is tick 0, and each later tick adds one. The request times out at
the first tick whose number has reached K, the number of whole ticks in
``CLK_TIMEOUT - 1`` cycles rounded up, with P and K taken from CLK_TIMEOUT as
it is at that tick. A write that raises CLK_TIMEOUT and keeps P therefore
extends the wait of a request that has not timed out. For a write that keeps
P at 1, a request whose wait has reached the new CLK_TIMEOUT times out in the
cycle after the access cycle, as a rail request does. For a write that keeps
a larger P, a request that has waited the new CLK_TIMEOUT by the access cycle
times out at the first or the second tick after the access cycle. For a
write that keeps P and comes before the request has timed out or waited the
new CLK_TIMEOUT, the bound on L above holds for the new value. A write that
changes P keeps the number reached, so a raise from below 128 to 128 or more
can end the wait at the next tick, and the later ticks come every P cycles of
the new value, the first of them in one of the first P cycles in which the
new value applies. The same holds for the first tick after a time at 0. Ticks
stop while CLK_TIMEOUT is 0, and the number reached is kept, so a ratio
request does not count the time it waits with the timeout disabled.

A handshake is outstanding while its request or its acknowledge is high.

The sequencer finds RMAX, the adoption cap and the highest ratios legal at
the acknowledged rail code and at the rail target by searching the active
table, seven cycles per search, one search at a time. It decides only on
values found for the present table and codes. Decisions pause for 11 cycles
after ADOPTING rises and after it falls, and up to 6 cycles longer after it
rises when a search is in progress. No pause follows BOOT_DONE. A ratio
increase waits for the search at a newly acknowledged rail code, and a rail
decrease for the search at its code. A new target reaches the ratio rules two
cycles after CORE_REQ first reads it and the rail target four cycles after.
The rail is
lowered only to a code that also covers every core's present target.

Table adoption
--------------

A committed V/F group is adopted at the first control-period boundary at which
BOOT_DONE is set and every handshake is quiet. A handshake is quiet in a cycle
when its request is low in that cycle and its acknowledge was low in the cycle
before. The adoption rules take each acknowledge one cycle late in this way to
keep the acknowledge ports off the timing path of every other rule. A
handshake whose acknowledge falls in a boundary cycle therefore holds the
adoption to the next boundary. For each core, let
``need(r)`` be the larger of the old and the new ``CODE[r] + GUARD``, and let
the cap be the highest ratio at or below the core's acknowledged ratio whose
need is at most the lower of the two VMAX values. While
RAIL_STATUS.ADOPTING is set, each core is lowered to its cap where needed, no
ratio rises, the rail is raised under the old table to the largest need of
the cores' caps, and the rail is never lowered. When every core is at or
below its cap, every handshake is quiet and the acknowledged rail covers every
need, the new group becomes active, COMMIT.VF clears and ADOPTING clears.
While ADOPTING is set, DVFS_STATUS.TARGET shows the capped target and
RAIL_STATUS.TARGET_CODE the adoption need, and a regulator fault stalls the
adoption. The commit check guarantees that ratio 0 fits both groups, so the
rail never passes either VMAX. The normal rules then apply with the new group.

Resynchronization after reset
-----------------------------

After reset the sequencer knows neither the rail code nor the ratios, so it
first makes the rail safe for any ratio and only then moves the ratios. It
waits until every acknowledge is low and then completes three steps, each as
two full handshakes of which only the second acknowledge is trusted, because
the first may belong to a request made before the reset.

#. The rail is requested at the reset VMAX (240). No accepted V/F group has a
   higher VMAX, so every ratio the block can have set before the reset is
   legal there.
#. Every core is requested at the boot ratio (8). The second handshakes of all
   cores must complete before the next step.
#. The rail is requested at the boot code (120).

BOOT_DONE is then set, the acknowledged state is the boot state, and targets
are taken.

Per-core rails
--------------

With ``CORE_RAIL_EN = 1`` every core has its own integrated regulator fed
from the shared rail, so the sequencer drives three levels: the shared rail,
each core's regulator and each core's ratio. The subsections above describe
the shared rail alone and hold unchanged with ``CORE_RAIL_EN = 0``. With the
option, the subsections below replace them where they differ. The core
regulator handshake uses these ports.

================ ===== ======= ===============================================
Port             Dir   Width   Description
================ ===== ======= ===============================================
``core_vcode_o`` out   8 x N   Core regulator code, 5 mV steps
``core_vreq_o``  out   1 x N   Core regulator request
``core_vack_i``  in    1 x N   Core regulator acknowledge
================ ===== ======= ===============================================

Each core regulator handshake follows the rules of *Handshakes* exactly. While
``rst_ni`` is low, ``core_vreq_o`` is low, ``core_vcode_o`` holds the boot
core code (120) and ``rail_vcode_o`` holds the boot rail code (128). Without
the option the three ports are held at zero and ``core_vack_i`` is ignored.

VREG_STATUS shows each core regulator as DVFS_STATUS shows the clock
generator. Its fields are listed below.

=========== ===================================================================
Field       Meaning
=========== ===================================================================
ACK_CODE    Acknowledged core code. It takes the requested code in the cycle
            after the first cycle with the acknowledge and the request both
            high, also during the resynchronization.
REQ_CODE    ``core_vcode_o``
TARGET_CODE Core code target, ``CODE[g] + GUARD`` for the core's goal g (see
            *Timing with per-core rails*), defined from BOOT_DONE on
PENDING     ``core_vreq_o``
TIMED_OUT   The request has timed out (see *Core regulator faults*)
=========== ===================================================================

Per-core legality
-----------------

HEADROOM is the regulator dropout margin, in codes, of the active V/F group.
Every target is clamped to at least RATIO_MIN and at most RMAX, which with
per-core rails is the highest ratio r with ``CODE[r] + GUARD <= VMAX -
HEADROOM``. The core code target is ``CODE[g] + GUARD`` for the core's goal
g, and the rail target is the largest core code target plus HEADROOM, capped
at VMAX.

For each core k, let f be the higher of the acknowledged and the requested
ratio, v the lower of ACK_CODE and any requested core code, u the higher of
the two, and R the lower of the acknowledged rail code and any requested rail
code. At every cycle after BOOT_DONE is set, both of these hold for every
core:

#. ``CODE[f] + GUARD <= v``
#. ``u + HEADROOM <= R``

Per-core rules
--------------

The sequencer applies six rules at every cycle, to every handshake that is
idle. A core is frozen while its VREG_FAULT bit is set, and also in the first
cycle in which its VREG_STATUS.TIMED_OUT reads set.

#. A core whose goal is below its acknowledged ratio is requested at its goal
   at once, as in rule 1 of *Rules*.
#. A core code above the core code target is requested at the target when the
   core's acknowledged and requested ratios are both at or below its goal, the
   core is not frozen and its clock request is not TIMED_OUT.
#. A core code below the core code target is requested at the target when
   the target plus HEADROOM is at or below the acknowledged rail code, no rail
   request at a lower code is outstanding, the rail is not lowered in the same
   cycle, REG_FAULT is clear and the core is not frozen.
#. A core whose goal is above its acknowledged ratio is requested at its goal
   when the core code target is at or below ACK_CODE, no core code request at
   a lower code is outstanding, no core code decrease is issued in the same
   cycle, the core is not frozen, REG_FAULT is clear and no adoption is in
   progress.
#. The rail is requested at its target when the target is above the
   acknowledged rail code and REG_FAULT is clear.
#. The rail is requested at a lower target only when every core's u plus
   HEADROOM is at or below the target, REG_FAULT is clear and no adoption is
   in progress.

Going up, the rail therefore rises first, then the core code, then the
ratio. Going down, the ratio falls first, then the core code, then the rail.
For a core that is frozen or whose clock request is TIMED_OUT, the rail
target also covers that core's u plus HEADROOM, so the rail comes down only
as far as that core allows. A clock timeout does not block the rail's
decreases with per-core rails, because rule 6 tests every core's codes.

Core regulator faults
---------------------

A core regulator request not acknowledged within VREG_TIMEOUT cycles sets the
core's VREG_STATUS.TIMED_OUT. The timeout is counted exactly as the clock
timeouts of *Timeouts and faults*, with VREG_TIMEOUT in place of CLK_TIMEOUT
and on a prescaler of its own, so TIMED_OUT reads set from cycle r + L for a
request that rises in cycle r, with ``VREG_TIMEOUT <= L <= VREG_TIMEOUT + 2P -
2``. A write to VREG_TIMEOUT applies as a write to CLK_TIMEOUT does. The core's
VREG_FAULT bit and STATUS.CORE_FAULT read set from the cycle after
TIMED_OUT. TIMED_OUT clears in the cycle in which ACK_CODE takes
the late acknowledge, which belongs to its own request.

The faults act as follows.

- A frozen core issues no core code request and no ratio increase. Its ratio
  decreases are still requested. It stays frozen until software clears its
  VREG_FAULT bit, and the other cores carry on.
- While REG_FAULT is set, no rail request, no core code increase and no ratio
  increase is issued. Core code decreases and ratio decreases are still
  requested.
- A core whose clock request is TIMED_OUT issues no core code decrease until
  the acknowledge arrives.

Adoption with per-core rails
----------------------------

A committed V/F group, HEADROOM included, is adopted at the first
control-period boundary at which BOOT_DONE is set, the rail handshake is
quiet, and every clock and core regulator handshake is quiet or TIMED_OUT,
with quiet as defined in *Table adoption*. From
the start of the adoption to the switch, every test of the rules takes both
groups: a ratio's need is the higher of the old and the new ``CODE[r] +
GUARD``, HEADROOM is the larger of the two, and VMAX the lower. Targets are
clamped to the cap, the highest ratio whose need in both groups is at or
below the lower VMAX less the larger HEADROOM. No ratio rises and the rail is
not lowered. Each core's code target is the need of the lower of its goal
and its f, so each core code moves to the need of its present ratio, and the
rail rises to cover every code target plus the larger HEADROOM.

The groups switch, and COMMIT.VF and ADOPTING clear, once every target code
has been looked up under both groups, the rail handshake is quiet with its
acknowledged code at or above its target, and every core meets all of these
conditions at its worst case:

- its clock handshake is quiet or TIMED_OUT, and its acknowledged and requested
  ratios are at or below its goal,
- its core regulator handshake is quiet or TIMED_OUT, and v is at or above the
  core code target,
- u plus the larger HEADROOM is at or below the acknowledged rail code.

A frozen core is therefore taken with its outstanding request at both ends,
and the rail is raised to cover its u. Because a frozen core's code cannot
move, its goal is limited while ADOPTING is set. Whenever the code target of
a frozen core is above its v, the limit is set one ratio below the ratio
that target was looked up for, and the target is looked up again, until the
target is at or below v or the limit reaches ratio 0. Rule 1 lowers the
core's ratio to the limited goal where its clock handshake is free. Where
ratio 0 still needs more than v, or a TIMED_OUT clock request stays above
the goal, the adoption waits until the fault is cleared and the handshake
completes, and the commit stays pending. The limit is removed when the
groups switch. While ADOPTING is set,
VREG_STATUS.TARGET_CODE shows the need of the lower of the goal and f under
both groups, and RAIL_STATUS.TARGET_CODE the rail target with the larger
HEADROOM.

Resynchronization with per-core rails
-------------------------------------

The sequencer waits until every acknowledge is low, including every
``core_vack_i``, and then completes five steps. Each step is two full
handshakes on every interface it moves, and only the second acknowledge is
trusted.

#. The rail is requested at the reset VMAX (240).
#. Every core code is requested at 232, the reset VMAX less the reset
   HEADROOM. The commit check keeps VMAX less HEADROOM at or below 232 in
   every accepted group, so every ratio the block can have set before the
   reset is legal at 232.
#. Every ratio is requested at the boot ratio (8).
#. Every core code is requested at the boot core code (120).
#. The rail is requested at the boot rail code (128).

Each step ends when every handshake of the step has completed its second
handshake. A core regulator timeout during the resynchronization sets the
fault as at any other time. A frozen core's next core code request of the
resynchronization waits until its VREG_FAULT bit is cleared.

Rail floor
----------

The sequencer reports to the allocator the lowest rail code it can reach
now. It is the largest of these values:

- ``CODE[RATIO_MIN] + GUARD + HEADROOM`` in the active group (without the
  option, ``CODE[RATIO_MIN] + GUARD``),
- u plus the active HEADROOM for every core whose VREG_FAULT bit is set or
  whose clock request is TIMED_OUT (with the option only),
- the acknowledged rail code while REG_FAULT is set.

The floor is registered. It follows REG_FAULT and the acknowledged rail code
one cycle after they change, and the core faults, the core codes and the
active group two cycles after. The held set copies it at each control-period
boundary.

Timing with per-core rails
--------------------------

Here w is the first cycle in which CORE_REQ reads a new target, one cycle
after the access cycle of its write. The target reaches the goal, and the
ratio rules, in cycle w + 2 as without the option. The core code targets are
looked up one core per
cycle, lowest core first, in two stages that share one lookup port per
table. A core's target code is valid in cycle w + 4 + j, where j is the
number of lower-numbered cores whose lookups are also pending, and rules 2 to
4 wait for it. VREG_STATUS.TARGET_CODE reads the new code from that cycle.
The rail target follows two cycles later, in w + 6 + j for the last lookup
involved, and rules 5 and 6 act on it from the cycle after. Every target
code is looked up again when ADOPTING rises and when the group switches, so
rules 2 to 6 pause for up to NUM_CORES + 2 cycles then. The
searches of the table are unchanged at seven cycles each.

The table below gives the cycles for an idle sequencer and one core whose
new target CORE_REQ first reads in cycle w.

======================================== ==========================
Event                                    Cycle
======================================== ==========================
Goal, ratio decrease decided             w + 2
Ratio decrease on ``ratio_req_o``        w + 3
VREG_STATUS.TARGET_CODE                  w + 4
RAIL_STATUS.TARGET_CODE                  w + 6
Rail increase on ``rail_req_o``          w + 8
======================================== ==========================

When a late acknowledge, the access cycle of a write that clears the core's
VREG_FAULT bit and the cycle w of a new target all fall in one cycle, each
takes effect as it would alone. ACK_CODE takes the late code and PENDING and
TIMED_OUT clear in w + 1, and the core is no longer frozen from w + 1. The new
goal invalidates the core code target in w + 2. Only a regulator that lowers
its acknowledge in w + 1 can therefore see a request for the old target,
decided in w + 1. With the acknowledge low from w + 2 or later, the next core
code request is for the new target, decided in w + 4 at the earliest. A
timeout pulse in w sets the VREG_FAULT bit, because a hardware set wins over
the clear.

Interval Path
=============

The interval path runs once per interval. It collects an activity snapshot
from every core, estimates each core's dynamic power and leakage, forms the
package power and current, and updates the window averages, the energy
counter and the peak-current throttle. With ``CORE_RAIL_EN`` it also forms
each core's current and temperature factor. Its fixed points are listed
below, in cycles of the interval.

======= ==================================================================
Cycle   Event
======= ==================================================================
0       Rail code, core codes, ratios and filtered temperatures are sampled
1       ``snap_req_o`` is high on every core
20      The drain starts
520     Drain deadline: every snapshot not complete is stale
560     Package results, averages, energy and the current throttle update
======= ==================================================================

Every interval result uses the acknowledged rail code ``v``
(RAIL_STATUS.ACK_CODE), each core's acknowledged ratio ``r``
(DVFS_STATUS.ACK_RATIO), each core's filtered temperature ``T``
(TEMP_STATUS.TEMP) and, with ``CORE_RAIL_EN``, each core's acknowledged core
code ``v_k`` (VREG_STATUS.ACK_CODE) as they are in cycle 0. An acknowledge
first seen high in cycle 574 of the interval before or earlier therefore
counts for the interval, and one first seen high in cycle 0 or later counts
from the next interval, with no exception around the resynchronization.
LEAK_L0, LEAK_COEF, LEAK_REF and WINDOW_CFG are also used as they are in
cycle 0, and so are the snapshot fields of TELEM_CFG (FIRST_BEAT_TIMEOUT and
STALL_LIMIT), which then hold for the whole interval. A write to TELEM_CFG in
cycle 0 or later therefore changes the snapshot rules from the next interval
on. In the formulas below ``>>`` is a shift that rounds toward minus
infinity, products and sums are exact, ``sat20(x)`` is the smaller of x and
2^20 - 1, and a core's code ``v_k`` stands for the rail code ``v`` in every
build without ``CORE_RAIL_EN``.

Snapshots
---------

In cycle 1 of every interval ``snap_req_o`` is high for one cycle on every
core. A core wrapper latches its 24 event counts in the cycle of the request,
restarts its counters, and answers with 24 beats in event order over
``snap_valid_i`` and ``snap_ready_o``. It marks the 24th beat with
``snap_last_i``. A beat is taken in a cycle in which both ``snap_valid_i`` and
``snap_ready_o`` are high. A wrapper that is still sending a snapshot when a
request comes latches the counts at the request and sends that snapshot after
the last beat of the one in progress. It holds one waiting snapshot at most,
and a further request while one waits latches that snapshot's counts again.
A wrapper holds ``snap_valid_i`` and its beat until the beat is taken, but
the block never relies on it.

A count measures activity per core cycle (events per core cycle over the
interval, scaled to its 575 cycles), so it does not grow with the core's
ratio. The estimator applies the clock through r.

The block keeps a frame count per core: the number of beats taken since the
last beat marked last. A beat presented while no frame is open starts a
frame. The frame stays open, also when that beat is withdrawn, until a beat
marked last is taken. The snapshot of an interval is the first frame that the
core starts
in cycle 1 of that interval or later.

The snapshot is taken into the drain only when its first beat is presented no
later than cycle ``1 + FIRST_BEAT_TIMEOUT``. Otherwise the core is stale for
the interval, and every beat of its answer is taken and discarded, up to and
including the next beat marked last, whenever it comes.

The drain takes one core at a time, in an order that starts with core 0 in
the first interval after reset and with the next core (wrapping at
``NUM_CORES``) in each later interval. It points at the first core of the order
from cycle 20. While it points at a core it does one of these things:

* when the core's snapshot is stale, it moves on in the next cycle,
* when the core's first beat has not yet been presented and its timeout has
  not passed, it waits,
* otherwise ``snap_ready_o`` of that core is high and its beats are taken,
  until the snapshot completes or is abandoned, and it moves on in the next
  cycle.

A stall is a cycle in which the drain points at a core whose snapshot has
started, its snapshot is neither complete nor abandoned, ``snap_ready_o`` is
high and ``snap_valid_i`` is low. A snapshot has started once its first beat
has been presented, whether or not that beat was taken, so a wrapper that
presents its first beat and then withdraws it before the drain reaches it is
abandoned after STALL_LIMIT stall cycles and makes only its own core stale. When the stall cycles of one snapshot
exceed STALL_LIMIT in total, the snapshot is abandoned in that cycle. A beat
marked last that is not the 24th beat of the snapshot abandons it with that
beat, and a 24th beat that is not marked last abandons it too. The drain
takes beats up to cycle 519, so the 24th beat of a snapshot is taken in cycle
519 at the latest. In cycle 520, the drain deadline, the drain stops and every
snapshot that is not complete is abandoned at the end of the cycle. In that
cycle ``snap_ready_o`` still follows the rules below, and a beat taken then is
discarded.

A snapshot is complete when its 24th beat, marked last, is taken. A core whose
snapshot is not complete by the deadline is stale for the interval. An
abandoned snapshot's remaining beats are taken and discarded up to and
including the next beat marked last. From cycle 1 until the drain takes it,
a snapshot that is not stale waits with ``snap_ready_o`` low, for its first
beat and then for the drain, whenever the core's frame count is zero. In every
other case ``snap_ready_o`` is high, so the tail of an earlier frame and beats
that belong to no snapshot, such as those of a wrapper that was reset on its
own, are discarded and keep the frame count right. In cycle 0
``snap_ready_o`` is low on every core, and a beat presented in that
cycle starts a frame that cannot be the snapshot of interval 0.

A stale snapshot that has not started a frame by cycle 1 of the next interval
is given up there, and the first frame started from that cycle on is the
next interval's snapshot. After a reset of the block, a wrapper that had
latched its counts but not yet sent its first beat answers interval 0 with
those counts, so the snapshot of interval 0 can cover time before the reset.

A wrapper reset on its own in mid-snapshot therefore makes its core stale for
at most two intervals, counted from the interval whose snapshot the reset
cuts, or three when its reset also covers cycle 1 of the next interval. A first beat that is late in every interval makes the
core stale in every interval, and its answer is never used for a later
interval, so each snapshot that is used covers exactly one interval.

For each core, SNAP_STATUS.STALE shows whether it was stale in the last
interval and STALE_COUNT counts stale intervals, saturating at 255. Both
change in cycle 520 and read the new value from cycle 521. STATUS.STALE is
set in cycle 520 of any interval in which a core is stale.

Dynamic power
-------------

The activity sum of a core whose snapshot is complete is
``S = sum of COUNT[e] x WEIGHT[e]`` over the 24 events, with the active event
weights. A count of 0xFFFF is an ordinary value. A stale core keeps its last
complete activity sum, which is zero after reset. The dynamic power of every
core is formed from its activity sum each interval:

#. ``Q = v_k x v_k`` and ``QS = min(65535, (POWER_SCALE x (Q >> 4)) >> 8)``,
   where POWER_SCALE (WINDOW_CFG) has 8 fraction bits,
#. ``F = min(4095, (QS x r) >> 6)`` per core,
#. ``k = max(0, L - 16)``, where L is the bit length of S (zero for S = 0),
   and ``S16 = S >> k``,
#. ``P_DYN = sat20(((S16 x F) << k) >> 16)`` in the power format.

Without ``CORE_RAIL_EN``, Q and QS are formed once from the rail code and
shared by every core. With it they are formed per core from the core's own
code, so cores at the same code get the same QS as a shared rail at that
code. The dynamic power of every core is final by cycle 542.

Thermal input
-------------

A thermal code is presented with ``temp_valid_i``. Codes 0x00 and above 0xBE
(150 degrees C) are invalid. They are rejected, leave the filter unchanged,
and increment TEMP_STATUS.INVALID_COUNT, which saturates at 255. An invalid
code presented in cycle t is counted in INVALID_COUNT from cycle t+1. The first
valid code after reset loads the filter with ``T = code x 16``. Each later
valid code updates it to ``T + ((code x 16 - T) >> TEMP_FILTER_SHIFT)``, with the
difference taken as a signed number and TEMP_FILTER_SHIFT as it is in the
cycle in which the code is presented. A code presented in cycle t updates
TEMP_STATUS.TEMP from cycle t+1. The hot and critical trips are evaluated
from the filtered value in the cycle after its update, against THERMAL_CFG as
it is in that cycle, and TEMP_STATUS.HOT and CRITICAL and the thermal
throttle source change from cycle t+2. Trips are evaluated only in the cycle
after a valid code updates T, so a THERMAL_CFG write alone changes no trip.

A core's hot trip is set when the whole degrees of T (``T >> 4``) reach HOT
and cleared when they fall below ``HOT - HOT_HYST``. STATUS.HOT is set when
any core's hot trip sets. A core's critical trip is set when ``T >> 4`` reaches
CRITICAL and then holds until reset. It sets STATUS.CRITICAL and raises
``shutdown_req_o``, which holds until reset. STATUS.HOT, STATUS.CRITICAL and
``shutdown_req_o`` change one cycle after the trip, from cycle t+3 for a code
presented in cycle t.

The thermal throttle source of a core requests HOT_THROTTLE while the core's
hot trip is set, and every core's thermal source requests level 7 once any
core's critical trip is set. MAX_TEMP shows the largest T over the cores in
the same cycle.

Leakage and package current
---------------------------

Each core's leakage is ``L0 x 2^(a(T - T0) + b(v_k - V0))``. The exponent is
formed in fixed point and the evaluator supplies 2 to the power of its
fraction:

#. ``DT = T - T0 x 16`` and ``DV = v_k - V0``, both signed,
#. ``X = (COEF_T x DT + (COEF_V x DV) x 16) >> 4``, signed with 16 fraction
   bits,
#. ``N = X >> 16`` and ``M = X - N x 65536``,
#. ``E = 2^(M / 65536)`` from the evaluator, 17 bits in 1.16 format,
#. ``P_LEAK = sat20((L0 x E x 2^N) >> 16)``.

A large exponent therefore saturates the leakage at 2^20 - 1, and a very
negative one gives zero.

A power P is turned into a current at a code c in one way throughout. For
``c = 0`` the current is 2^20 - 1. Otherwise, with ``e`` the position of the
highest one bit of c and ``m = ((c x 65536) >> e) - 65536``, the evaluator
gives ``R = 1 / (1 + m / 65536)`` (17 bits, 1.16 format), and the current is
``sat20((P x R x 200) >> (16 + e))``.

Without ``CORE_RAIL_EN`` the package power is
``P_PKG = sat20(sum of P_DYN + sum of P_LEAK)`` over the cores, and the
package current I is P_PKG turned into a current at the rail code v. The
current exists only with ``CURRENT_LIMIT_EN``. The package power and current
are final by cycle 558.

With ``CORE_RAIL_EN`` every core draws its own current from the rail, and
the package power is taken at the rail, so it includes the dissipation of
the core regulators. These results are formed in every build with the
option, whatever ``CURRENT_LIMIT_EN`` is:

#. ``P_CORE = sat20(P_DYN + P_LEAK)`` per core,
#. ``I_k`` = P_CORE turned into a current at the core's code v_k, per core,
#. ``I = sat20(sum of I_k)`` over the cores, the package current,
#. ``W = (4096 x v) / 25`` rounded down, the rail voltage in volts with 15
   fraction bits (at most 41,779),
#. ``P_PKG = sat20((I x W) >> 15)``, the package power.

Each core's temperature factor is the leakage at ``V0``,
``THETA = L0 x 2^(a(T - T0))``, formed as P_LEAK with ``COEF_V`` taken as
zero:

#. ``X' = (COEF_T x DT) >> 4``, ``N' = X' >> 16`` and ``M' = X' - N' x 65536``,
#. ``E' = 2^(M' / 65536)`` from the evaluator,
#. ``THETA = sat20((L0 x E' x 2^N') >> 16)`` in the power format.

With ``CORE_RAIL_EN`` the results are final by the cycles below. Each
then holds until the unit rewrites it in the next interval, after cycle 0,
so the held set copies the results of the interval that has ended.

==================== ======================= ====================================
Result               Final by cycle          Read through
==================== ======================= ====================================
P_LEAK, THETA        8 x NUM_CORES + 14      LEAK_POWER, held set
I_k                  550                     CURRENT, held set
I, P_PKG             555                     PKG_CURRENT, PKG_POWER, window
==================== ======================= ====================================

The leakage unit has priority at the evaluator. With ``CORE_RAIL_EN`` it makes
three requests per core and interval, one 1/x and two 2^x, never two in
consecutive cycles and all by cycle ``8 x NUM_CORES + 8``. Without the
option it makes one request of 2^x per core and, with ``CURRENT_LIMIT_EN``,
one of 1/x. The allocator's requests are served in the cycles it leaves
free.

Window monitor
--------------

In cycle 560 of every interval the window monitor takes the package power
and current of the interval. The two averages are kept with 20 more fraction
bits than the power format, start at zero, and are updated as
``A = A + ((P_PKG x 2^20 - A) >> s)``, with the difference taken as a signed
number and ``s`` the smaller of 20 and SHORT_SHIFT or LONG_SHIFT. SHORT_AVG
and LONG_AVG read ``A >> 20``. The energy counter adds P_PKG, wrapping at
2^64, and both halves change in the same cycle. PKG_POWER, PKG_CURRENT, the
averages, ENERGY and INTERVAL_STATUS read the new values from cycle 561.

The peak-current throttle is updated in cycle 560 with the other results. It
turns on when I is above PEAK_CURRENT, turns off when I is below
``PEAK_CURRENT - CURRENT_HYST`` (zero when the hysteresis is larger), and
otherwise keeps its state. The new state holds from cycle 561 of the interval
to cycle 560 of the next. While it is on, the current source of every core's
throttle arbiter requests THROTTLE_CFG.CURRENT_LEVEL, and
CAP_STATUS.CURRENT_THROTTLE is set. A read of CAP_STATUS whose first access
cycle is 560 therefore shows the state before the update, and one whose
first access cycle is 561 shows the new state. STATUS.CURRENT is set when the
throttle turns on and reads set from cycle 561.

INTERVAL_STATUS.BUSY_END is the cycle of the interval in which the package
power and current became final.

Held set
--------

In every control-period boundary cycle the interval results of the interval
that has just ended are copied into a held set: each core's activity sum,
dynamic power, leakage, current, temperature factor, stale flag and ratio,
the package power and current, both averages, and the rail code of that
interval, together with MAX_TEMP and the sequencer's rail floor of the
boundary cycle. The control path reads only the held set. Each core's
current and temperature factor are held as zero without ``CORE_RAIL_EN``.
The per-core registers ACT_SUM_LO, ACT_SUM_HI, DYN_POWER, LEAK_POWER and
CURRENT read the held set, so with ``PERIOD_M1 = 0`` they show the results of
every interval. ACT_SUM_LO, ACT_SUM_HI, DYN_POWER, LEAK_POWER and CURRENT
read the new values from the cycle after the boundary. The boundary in cycle 0
copies the reset
values of the interval results, so these registers read zero until the next
boundary.

Control Path
============

The control path runs once per control period from the held set. In the
cycle after a control-period boundary the allocator starts and computes the
minimum feasible budget. It hands that to the capping controller, which forms
the package budget from the three loops. The allocator then splits the budget
and publishes one target ratio per core, which the sequencer takes at once in
automatic mode. In software mode the targets come from CORE_REQ.RATIO, and the
control path still runs and its registers are still updated.

Allocation
----------

The budget allocator ``mvp_budget_alloc`` runs once per control period. A run
starts in the cycle after a control-period boundary, when the held set has been
copied, and reads only the held set and the values it samples in that cycle.
It first computes the minimum feasible budget and hands it to the capping
controller, which answers with the package budget B. It then searches for the
rail code of the period, splits B across the cores at that code and publishes
one target ratio per core. With ``CORE_RAIL_EN`` the allocator works in
current, as given in *Allocation with per-core rails*. Every quantity below
is an integer. Division is
floor division, ``>>`` and ``>>>`` are floor shifts as in *Dynamic power*, and
sat20(x) = min(x, 2^20 - 1). Sums are exact and are not saturated unless
sat20 is written.

Sampled inputs
~~~~~~~~~~~~~~

A run uses the values below as they are in its first cycle. A later write to
CORE_REQ, WINDOW_CFG or LEAK_COEF, and a V/F group adopted during the run,
take effect in the next run. Until then the sequencer clamps the published
targets to the group it holds, as it clamps every target.

=================================== ==========================================
Symbol                              Source
=================================== ==========================================
S_i, L_i                            Held activity sum and leakage of core i
v_h                                 Held rail code
REQ_i, FLOOR_i, w_i                 CORE_REQ.RATIO, FLOOR and WEIGHT of core i
CODE[r], GUARD, VMAX, RATIO_MIN     Active V/F group
POWER_SCALE                         WINDOW_CFG.POWER_SCALE
b                                   LEAK_COEF.COEF_V, signed
=================================== ==========================================

Costs and limits
~~~~~~~~~~~~~~~~

The cost P(c, r, i) of core i at ratio r and rail code c is the dynamic power
of the estimator (see *Dynamic power*) computed from the held activity sum
S_i, with c in place of the acknowledged rail code and r in place of the
acknowledged ratio. P(c, 0, i) is zero, and P does not decrease when c or r
rises.

The table enters through need(r) = CODE[r] + GUARD (9 bits) and through
cnt(x), the number of ratios r in 0 to 63 with need(r) at or below x. The
active table is non-decreasing, so R(x) = cnt(x) - 1 is the highest ratio
legal at code x, and rho(x) = cnt(x - 1) is the lowest ratio whose need is at
least x (64 when no ratio needs that much). The per-core limits are these.

==================== ==========================================================
Quantity             Definition
==================== ==========================================================
RMAX                 R(VMAX)
c_lo                 need(RATIO_MIN)
q_i                  min(max(REQ_i, RATIO_MIN), RMAX), the clamped request
f_i                  min(max(FLOOR_i, RATIO_MIN), q_i), the clamped floor
==================== ==========================================================

The leakage reserved at code c scales the held leakage sum Lambda = sum_i L_i
with one evaluator call, using the voltage term of the leakage exponent:

#. x = b x (c - v_h), signed with 16 fraction bits,
#. n = x >>> 16 and f = x mod 2^16,
#. E = evaluator 2^x at argument f (17 bits, 1.16),
#. Lr(c) = sat20(floor(Lambda x E x 2^n / 2^16)).

Weight split
~~~~~~~~~~~~

An amount A of at least zero is split over a set K of cores as follows. Let
W_K be the sum of w_i over K. When W_K is zero every share is zero. Otherwise
e = floor(log2 W_K), m = ((W_K << 16) >> e) mod 2^16, R is the evaluator 1/x
at argument m, and the share of core i in K is

   sh(A, i) = floor(A x w_i x (R - 1) / 2^(16 + e)).

The normalization is exact because W_K is below 2^12. The reciprocal is
faithful, so R - 1 is below 2^(16+e) / W_K, and the shares of an amount above
zero sum to less than the amount. Each share falls short of A x w_i / W_K by
less than A / 2^14 + 1 power steps. For example, 16 cores of equal weight
splitting 16 x D get D - 1 each for D below 4096, and D each when one power
step is added to the amount. A budget exactly equal to the cost of a ratio on
every core therefore buys the ratio below it. With equal weights, a budget
with A / 2^14 + 2N power steps to spare buys the ratio itself.

Minimum feasible budget and floors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The minimum feasible budget is every core at the minimum ratio plus the
leakage at that ratio's code:

   MF = sat20(Lr(c_lo) + sum_i P(c_lo, RATIO_MIN, i)).

It is computed before the budget and handed to the capping controller, which
clamps the budget of the same period with it.

The floors are tested once per run, at the code they need, c_f = need(max_i
f_i). They hold when Lr(c_f) + sum_i P(c_f, f_i, i) is at most B. The base
ratio of core i is then base_i = f_i. Otherwise there is a floor conflict,
every base ratio is base_i = RATIO_MIN, and the run sets
STATUS.FLOOR_CONFLICT.

Allocation at a code
~~~~~~~~~~~~~~~~~~~~

An allocation at code c with per-core caps u_i gives every core a ratio r_i
in these steps.

#. Base: beta_i = min(base_i, u_i) and K_i = P(c, beta_i, i).
#. Dynamic budget: A1 = B - Lr(c) - sum_i K_i. The allocation fits when A1 is
   at least zero. An allocation that does not fit continues with A1 = 0.
#. First split: t_i = K_i + sh(A1, i) over all cores.
#. Caps: core i is capped when P(c, u_i, i) <= t_i, and its ratio is r_i = u_i.
   The capped cores free A2, the sum of t_i - P(c, u_i, i) over them.
#. Second split: each core that is not capped adds sh(A2, i) to t_i, the set
   being the cores that are not capped.
#. Fit: each core that is not capped gets r_i, the highest ratio at or below
   u_i with P(c, r_i, i) <= t_i.

Every r_i is at least beta_i, and when the allocation fits, Lr(c) plus the
sum of P(c, r_i, i) is at most B.

Rail code search
~~~~~~~~~~~~~~~~

A trial at code c is the allocation at c with the caps u_i = q_i, so no core
is capped at what c allows. Its answer is yes when the allocation fits and at
least one r_i is at or above rho(c), that is, when the resulting ratios need a
code of at least c. The search is a binary search over the codes c_lo to VMAX,
in which c_lo itself is never tried:

#. lo = c_lo, hi = VMAX.
#. While lo < hi: mid = lo + ((hi - lo + 1) >> 1). If the trial at mid answers
   yes, lo = mid, otherwise hi = mid - 1.
#. The rail code of the period is c* = lo.

A search takes at most eight trials. The rail code c* is then allocated with
the caps u_i = min(q_i, R(c*)), also when that allocation does not fit. The
trial need falls as c rises when b is zero or above, so c* is the highest code
whose trial answers yes.

Final check
~~~~~~~~~~~

The granted sum is G = Lr(c*) + sum_i P(c*, r_i, i). When G is above B, the
excess X = G - B is removed by stepping cores down from core N-1 towards
core 0 while X is above zero. Let a = P(c*, r_j, j) for core j. When a is
below X, r_j becomes 0 and X falls by a. Otherwise r_j becomes the highest
ratio at or below r_j whose cost is at most a - X, X falls by a less the new
cost, and the check ends. G is then B + X.

The check changes nothing when B is at least the unsaturated MF and b is zero
or above. The capping controller never sets B below MF, so the check steps
down only when MF saturates at 2^20 - 1 or when a negative b makes leakage
fall with voltage. G exceeds B only when Lr(c*) alone exceeds B, and every
ratio is then 0.

Results
~~~~~~~

A run publishes the ratios r_i as the allocator's target set. The sequencer
clamps them like any other target (see *Targets*), so a ratio below RATIO_MIN
left by the final check runs at RATIO_MIN. The registers change as the table
below shows.

===================== ========================= ==============================
Register              Value                     Changes
===================== ========================= ==============================
MIN_FEASIBLE          MF                        When MF is handed to the
                                                capping controller
ALLOC_STATUS.RATIO    r_i of core i             When the target set is
                                                published
GRANTED_SUM           sat20(G)                  When the target set is
                                                published
STATUS.FLOOR_CONFLICT Set, with its interrupt   When the target set of a run
                                                with a floor conflict is
                                                published
===================== ========================= ==============================

Allocation with per-core rails
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``CORE_RAIL_EN`` every core runs at its own core code, and the shared
rail sits HEADROOM codes above the highest of them. The allocator then works
in current. Each core is costed at the voltage of its own ratio, the budget is
turned into a current budget at the rail code c under test, and the search
picks the rail code. The steps and their order are those of release 1.0 given
above, with the changes in this section. Without ``CORE_RAIL_EN`` the
allocator is exactly as given above.

A run samples the values below in its first cycle, in addition to REQ_i,
FLOOR_i, w_i, CODE[r], GUARD, VMAX, RATIO_MIN and POWER_SCALE. It reads
neither the held leakage L_i nor the held rail code v_h.

=================================== ==========================================
Symbol                              Source
=================================== ==========================================
S_i                                 Held activity sum of core i
Theta_i                             Held temperature factor of core i (power
                                    format, L0 x 2^(a(T_i - T0)))
c_fl                                Held rail floor
HEADROOM                            Active V/F group
b                                   LEAK_COEF.COEF_V, signed, 16 fraction
                                    bits (H table only)
V0                                  LEAK_REF.V0 (H table only)
=================================== ==========================================

Codes and limits
''''''''''''''''

The table enters through V(r) = CODE[r] + GUARD (9 bits), the core code of
ratio r, and n(r) = V(r) + HEADROOM (10 bits), the rail code it needs. cnt(x)
is the number of ratios r in 0 to 63 with n(r) at or below x, R(x) = cnt(x) -
1 is the highest ratio legal at rail code x, and rho(x) = cnt(x - 1) is the
lowest ratio with n(r) at or above x. The V/F group is one that the commit
check accepts, so n(RATIO_MIN) is at most VMAX.

==================== ==========================================================
Quantity             Definition
==================== ==========================================================
RMAX                 R(VMAX)
c_lo                 max(c_fl, n(RATIO_MIN)), the lowest rail code of the run
q_i                  min(max(REQ_i, RATIO_MIN), RMAX), the clamped request
f_i                  min(max(FLOOR_i, RATIO_MIN), q_i), the clamped floor
==================== ==========================================================

Leakage current table
'''''''''''''''''''''

H(r) is the leakage current per watt of temperature factor at V(r), with 12
fraction bits, so that core i leaks Theta_i x H(r) / 2^12 amperes in the
current format. Each entry r from 0 to 63 is formed from two evaluator calls:

#. x = b x (V(r) - V0), signed with 16 fraction bits,
#. s = x >>> 16 and f = x mod 2^16,
#. E = evaluator 2^x at argument f (17 bits, 1.16),
#. e = floor(log2 V(r)), with e = 0 for V(r) = 0, and m = ((V(r) << 16) >> e)
   mod 2^16,
#. Q = evaluator 1/x at argument m (17 bits, 1.16),
#. H(r) = min(65535, floor(E x Q x 200 x 2^s / 2^(20 + e))), exact for any
   s of either sign.

H need not rise with r. Leakage current falls as the code rises wherever b,
taken as the field value, is below 2^16 / (V(r) x ln 2), which holds at
every code for b = 0.

The table is kept between runs. A run builds it, from the values it sampled
in its first cycle, when no build has completed since reset, or when
``table_changed_i`` was high in some cycle from the start cycle of the last
run whose build completed (that cycle included) to the cycle before the run's
own start cycle. A run abandoned during its build leaves the table to be
built by the next run. At the top level ``table_changed_i`` is high in the
cycle of the sequencer's adoption pulse of a V/F group and in the cycle
after the access cycle of an accepted write to LEAK_COEF or LEAK_REF.

Cost
''''

The cost I(r, i) of core i at ratio r is its current in the current format
(8 fraction bits, amperes). It does not depend on the rail code. With
POWER_SCALE taken as an integer with 8 fraction bits:

#. k_i = max(0, L(S_i) - 16) and S16_i = S_i >> k_i, where L is the bit
   length (zero for zero), as for the estimator,
#. j_i = max(0, L(Theta_i) - 16) and T16_i = Theta_i >> j_i,
#. Gd(r) = min(65535, (POWER_SCALE x V(r) x r) >> 8),
#. Id = floor(S16_i x Gd(r) x 25 x 2^k_i / 2^23), the dynamic current,
#. Il = floor(T16_i x H(r) x 2^j_i / 2^12), the leakage current,
#. I(r, i) = min(2^20 - 1, Id + Il) for r of 1 or more, and I(0, i) = 0.

Id follows the estimator's dynamic power at core code V(r) divided by the
core voltage V(r) x 5 mV, with its own rounding. I(r, i) need not rise with
r, because H need not. A core at ratio 0 is costed at zero, as in release
1.0, and the sequencer runs it at RATIO_MIN.

Current budget
''''''''''''''

At rail code c the package budget B becomes the current budget

   Bc(c) = floor(B x 200 x (Qc - 1) / 2^(16 + e_c)),

where e_c = floor(log2 c) (0 for c = 0), m_c = ((c << 16) >> e_c) mod 2^16
and Qc is the evaluator 1/x at argument m_c. Qc is faithful, so
c x Bc(c) <= 200 x B. A sum of currents J fits the budget at code c when
c x J <= 200 x B, which is the test in watts, exact in integers.

Minimum feasible budget and floors
''''''''''''''''''''''''''''''''''

The minimum feasible budget is every core at RATIO_MIN at the lowest rail
code of the run, rounded up to the power format:

   MF = min(2^20 - 1, ceil(c_lo x sum_i I(RATIO_MIN, i) / 200)).

The floors are tested once per run at c_f = max(c_lo, n(max_i f_i)). They
hold when c_f x sum_i I(f_i, i) <= 200 x B, and base_i = f_i. Otherwise there
is a floor conflict and base_i = RATIO_MIN.

Allocation at a rail code
'''''''''''''''''''''''''

An allocation at rail code c with caps u_i follows the six steps of
*Allocation at a code* with I(r, i) in place of P(c, r, i), and with no
leakage term, since leakage is part of each cost. The dynamic budget of step 2
becomes

   A1 = min(2^20 - 1, max(0, Bc(c) - sum_i K_i)),

and the allocation fits when c x sum_i K_i <= 200 x B. The shares, caps and
freed budget are then as in release 1.0, in current, except that a capped
core can cost less at u_i than at beta_i and so free more than its share.
The freed budget is therefore limited as A1 is:

   A2 = min(2^20 - 1, sum of t_i - I(u_i, i) over the capped cores).

The fit of step 6 is a search over the bits of the ratio:

#. r = 0.
#. For k from 5 down to 0: x = r + 2^k becomes the new r when x <= u_i and
   either x <= beta_i or I(x, i) <= t_i.
#. r_i is the r at the end.

When I(r, i) does not decrease as r rises, r_i is the highest ratio at or
below u_i with I(r_i, i) <= t_i, as in release 1.0. In every case r_i is at
least beta_i and I(r_i, i) <= t_i.

Rail code search
''''''''''''''''

The search runs over ratios, so that every code it tries is one of the
distinct values n(r). A trial at ratio t is the allocation at rail code
c = n(t) with the caps u_i = q_i. With p = rho(n(t)), it answers yes when
the allocation fits and at least one core i has p <= q_i and one of the
following:

#. the core is capped, or p <= beta_i, so that r_i is at least p,
#. I(p, i) <= t_i, where t_i is the core's target at the end of the
   allocation.

When I(r, i) does not decrease as r rises, that is when at least one r_i is
at or above p, as in release 1.0.

#. lo = R(c_lo), hi = RMAX, and lo_0 = lo.
#. While lo < hi: mid = lo + ((hi - lo + 1) >> 1). If the trial at mid
   answers yes, lo = mid, otherwise hi = mid - 1.
#. The rail code of the run is c* = c_lo when lo = lo_0, and n(lo)
   otherwise.

Ratio lo_0 is never tried, and a search takes at most six trials. The rail
code c* is then allocated with the caps u_i = min(q_i, R(c*)).

Final check and granted sum
'''''''''''''''''''''''''''

Let J = sum_i I(r_i, i). When c* x J > 200 x B, the excess in current is
X = J - Bc(c*), and cores are stepped down from core N-1 towards core 0
as in *Final check*, with a = I(r_j, j) and I in place of P. The new r_j of
the core that ends the check is the search of the fit above with u = r_j,
t = a - X and the test x <= beta left out, which is the highest ratio at or
below r_j whose cost is at most a - X when I(r, j) does not decrease as r
rises. Because a core at ratio 0 costs nothing, J then ends at or below
Bc(c*). The check changes nothing, for every b, when the floors hold or B is
at least the unsaturated MF. Every published r_i is then at least base_i. The
granted sum is

   G = min(2^20 - 1, ceil(c* x J / 200)),

with J after the check, and it is never above B.

Results with per-core rails
'''''''''''''''''''''''''''

MIN_FEASIBLE shows MF and GRANTED_SUM shows G, both in the power format, and
ALLOC_STATUS.RATIO and STATUS.FLOOR_CONFLICT are as in release 1.0. The rail
code c* is not a register. The sequencer derives the rail from the published
targets.

Timing
~~~~~~

The allocator is a client of the function evaluator at the lower priority and
makes at most 21 requests per run. Its requests wait while the leakage unit
uses the evaluator, at most 17 cycles in each interval. The latest cycles of a
run are given in the table below for N cores, evaluator waits included. Here
start is the first cycle of the run and budget the cycle in which the capping
controller's answer arrives. The exact cycle of MF, which starts the capping
run, is given in *Capping* (*Timing and reset*).

======================================== =================== =================
Event                                    Latest cycle        At 16 cores
======================================== =================== =================
MF handed to the capping controller      start + 2N + 50     start + 82
Target set published                     budget + 53N + 420  budget + 1,268
======================================== =================== =================

A run whose budget arrives within 300 cycles of MF therefore publishes within
1,650 cycles at 16 cores, which is in time for every control period of three
or more intervals (PERIOD_M1 of 2 or more).

With ``CORE_RAIL_EN`` a run makes at most 17 requests, and 128 more when it
builds the H table. The build comes first, and any request can wait behind
the leakage unit's. In the table below L is the largest number of requests
the leakage unit makes in one interval, and the last column takes L = 48,
three per core at 16 cores.

======================================== ========================== ============
Event                                    Latest cycle               At 16 cores
======================================== ========================== ============
MF ready, no table build                 start + 2N + 40 + L        start + 120
MF ready, with a table build             start + 2N + 150 + 2L      start + 278
MF handed to the capping controller      start + 7N + 166           start + 278
Target set published                     budget + 42N + 380 + 3L    budget + 1,196
======================================== ========================== ============

MF is handed over in the fixed cycle of the third row in every run, so the
capping controller's run starts in the same cycle whether or not the table
is built. With L = 3N the fixed cycle is at or after the latest ready cycle
for every N up to 16 (equal at 16 cores).

With the capping controller's answer 8 cycles after MF, a run with a table
build publishes within 1,482 cycles at 16 cores and L = 48, inside a control
period of three intervals (1,725 cycles). A run that has not published by
the next boundary is abandoned there, and a new run starts from the new held
set. With a shorter period a run can be abandoned every time, and the
sequencer then keeps the last target set it was given (the boot ratio after
reset).

Capping
-------

The capping controller sets the package budget that the allocator shares out.
It runs once per control period, after the allocator has found the minimum
feasible budget ``MF`` of the period, and reads only the held set and the
active limit group. A run starts in the cycle in which the allocator hands MF
over, called cycle t below. It forms three loop outputs, takes the smallest,
clamps it to the range from MF to BUDGET_MAX, updates the cap throttle and
then updates the three loop trims. Between runs every register of the
controller holds.

Loops
~~~~~

Each loop compares a measured value ``X`` with a setpoint ``S`` and produces
an output ``U`` in the power format, as a signed number. The inputs of each
loop are listed below. ``F`` is the feed-forward term and ``s`` the shift
that brings a product back to the power format.

======= ========= ======================================= =========== ===
Loop    X         S                                       F           s
======= ========= ======================================= =========== ===
Short   SHORT_AVG SHORT_LIMIT - SHORT_MARGIN              SHORT_LIMIT 8
Long    LONG_AVG  LONG_LIMIT - LONG_MARGIN                LONG_LIMIT  8
Thermal MAX_TEMP  (THERMAL_LIMIT - THERMAL_MARGIN) x 16   BUDGET_MAX  4
======= ========= ======================================= =========== ===

SHORT_AVG, LONG_AVG and MAX_TEMP are the values in the held set. The thermal
setpoint is in the 8.4 format of MAX_TEMP, so the thermal error has 4 fraction
bits and the power errors have 8. The gains are the two fields of the loop's
gain word, ``KP`` in bits 31:16 with 8 fraction bits and ``KI`` in bits 15:0
with 16 fraction bits, both unsigned.

In the steps below ``>>`` rounds toward minus infinity, every sum and product
is exact and signed, and ``clamp(x, lo, hi)`` is the larger of lo and the
smaller of x and hi. Each loop has a trim ``T``, a signed number of watts with
16 fraction bits. Every loop computes:

#. the error ``E = clamp(S - X, -32768, 32767)``,
#. the proportional term ``P = (KP x E) >> s``,
#. the output ``U = F + P + (T >> 8)``.

In the power loops KP is in watts per watt, and in the thermal loop it is in
watts per degree. A power loop is deadbeat for its average when KP is the
window length over the control period, less one. With SHORT_SHIFT = 8 and
PERIOD_M1 = 7 that is 256 / 8 - 1 = 31 (KP = 0x1F00). With no trim a power
loop settles with its average ``M / (KP + 1)`` above the setpoint, where M
is the margin, which keeps the average below the limit.

Budget and limiting loop
~~~~~~~~~~~~~~~~~~~~~~~~

``Umin`` is the smallest of the three outputs, and the loop that gives it is
the minimum loop. A tie goes to the first loop in the order short, long,
thermal. The budget is ``max(MF, min(BUDGET_MAX, Umin))``, so MF wins when
it is above BUDGET_MAX. The budget is at its minimum when it equals MF.

CAP_STATUS.LIMITING_LOOP is 0 when Umin is above BUDGET_MAX, because the
clamp at BUDGET_MAX then sets the budget. Otherwise it is 1, 2 or 3 for a
minimum loop of short, long or thermal, and this holds also when MF raises
the budget above Umin.

Trim update
~~~~~~~~~~~

Each trim is updated after the budget is known, from the error and the output
of the same run. The integral step is cut back by the amount that the output
missed the budget by, but the cut never reverses the step. A trim therefore
cannot wind up while its loop does not set the budget, or while the budget is
held at MF or at BUDGET_MAX. Every loop computes:

#. the step ``D = (KI x E) >> s``, in watts with 16 fraction bits,
#. the cut step ``C = clamp(D - (U - BUDGET) x 256, min(0, D), max(0, D))``,
#. the new trim ``T = clamp(T + C, -BUDGET_MAX x 256, BUDGET_MAX x 256)``.

In the power loops KI is the part of the error added to the trim per control
period. In the thermal loop it is in watts per degree per control period. The
trims are zero after reset, and a limit commit does not clear them.

Cap throttle
~~~~~~~~~~~~

The cap throttle source is a level from 0 to 7 that goes to every core's
throttle arbiter and reads as CAP_STATUS.CAP_LEVEL. Each run changes it by
one step at most:

* up by one when the budget is at its minimum, the held SHORT_AVG is above
  SHORT_LIMIT and the level is below 7,
* down by one when the budget is not at its minimum and the level is above 0,
* otherwise not at all.

A run that raises the level sets STATUS.CAP.

Timing and reset
~~~~~~~~~~~~~~~~

The run of a control period whose boundary is cycle b starts in cycle
t = b + D. D depends only on N and on whether every CORE_REQ.WEIGHT is zero,
as the allocator samples them in cycle b + 1. It is given in the table below.

=========================== == == == == == == == == == == == == == == ==
N                           2  3  4  5  6  7  8  9  10 11 12 13 14 15 16
=========================== == == == == == == == == == == == == == == ==
D, some weight above zero   21 21 24 25 28 29 31 34 35 38 39 42 43 46 47
D, every weight zero        20 21 23 25 27 29 31 33 35 37 39 41 43 45 47
=========================== == == == == == == == == == == == == == == ==

The table holds without ``CORE_RAIL_EN``. With it the allocator hands MF over
in cycle start + 7N + 166 of every run, whether or not the run builds the H
table, so D is 7N + 167 for every N and whatever the weights.

D is the same with and without ``CURRENT_LIMIT_EN``, in the first period
after reset, and in a period that abandons the previous allocation run. The
allocator's evaluator requests before MF wait only for the leakage unit,
whose requests follow the same schedule in every interval, so D does not
depend on data or APB traffic. The weights matter because the allocator asks
the evaluator for the weight reciprocal only when their sum is not zero.
MIN_FEASIBLE shows the MF of the run from cycle t.

Every run takes the same number of cycles. For a run that starts in cycle t,
the results appear in the cycles listed below.

============================================ ===========================
Result                                       First cycle
============================================ ===========================
BUDGET, CAP_STATUS.LIMITING_LOOP, CAP_LEVEL  t + 8
Budget to the allocator (one cycle)          t + 8
Cap throttle source at every arbiter         t + 8
STATUS.CAP after a rise                      t + 9
Trims                                        t + 12
============================================ ===========================

The cap throttle source changes only in cycle t + 8, and it requests the
level that CAP_STATUS.CAP_LEVEL shows in the same cycle. When the new level
raises a core's target above its applied level, the target is on
``throttle_o`` from cycle t + 9. A target that falls is applied under the
DWELL rule (see *Throttle arbitration*).

The held set and the active limit group must not change from cycle t to
cycle t + 11, and the next run must not start before cycle t + 12. After
reset BUDGET, LIMITING_LOOP, CAP_LEVEL and every trim are zero.

Gain reset values
~~~~~~~~~~~~~~~~~

The gain words reset to the values below.

============ ======== ======================= ========================
Word         Reset    KP                      KI
============ ======== ======================= ========================
SHORT_GAIN   1F000000 31                      0
LONG_GAIN    1F000000 31                      0
THERMAL_GAIN 40008000 64 W per degree         0.5 W per degree
============ ======== ======================= ========================

The short loop is deadbeat at the reset windows and period. A deadbeat long
loop would need a KP of 2047, which is beyond the 8.8 range, and it would
drop the budget to MF for a whole period for every watt of long error. At
KP = 31 the long loop has a pole of 0.984 per period instead, a time constant
of about 64 periods. The thermal gains suit a thermal time constant of about
200 intervals and about 0.125 degrees per package watt. In such a plant the
proportional term alone keeps the temperature between the setpoint and the
limit, and the trim then removes the remaining error with a time constant of
about 150 periods.

Budget Exchange
===============

This section specifies budget exchange ahead of its RTL, which release 1.1
does not contain. The message protocol below was model-checked as given in
*Protocol model*.

A package holds several compute tiles, each with its own Murnavo-PCU, and the
tiles share one package power total. With ``EXCHANGE_EN`` the tiles sit on a
ring, each linked to one upstream and one downstream neighbour. Every tile
keeps a floor of its own and borrows the rest of its budget from one pool,
which circulates as a token. An idle tile gives budget back to the pool and a
busy tile takes it, so the sum of the tiles' budgets stays within the
package total. One tile of the ring is the master. It creates the token,
releases it once per exchange period, sets the level that limits each tile's
share, and rebuilds the token from scratch when it is lost or the
configuration changes.

Budget moves in exchange units of ``U = 2^UNIT_SHIFT`` power steps, and
UNIT_SHIFT must be equal on every tile of a ring. Each tile has a floor F and
a ceiling C in units and holds h units, its held budget. The master also has
the package total T. The token carries the pool p, the number of free units,
and the level L. The rule that the whole protocol keeps is conservation. At
every moment the sum of h over the enabled tiles plus the pool of every TOKEN
is at most the total in force. Every TOKEN counts, whatever its epoch,
whether it is on a link, inside a tile for its pass or forwarding, or held
by the master. A joining tile, and a master that has not acted since its
enable, count as holding nothing. The total in force is the master's T with
one exception. A total that an adoption lowers is in force only from the
first unmarked return whose floor sum fits it, and the higher total holds
until then, also under a floor shift. A total that an adoption raises is in
force from the adoption.

Link ports
----------

The ring link uses the ports below. They exist in every build.

===================== ===== ========== =========================================
Port                  Dir   Type       Description
===================== ===== ========== =========================================
``exch_in_i``         in    exch_msg_t Message from the upstream neighbour
``exch_in_valid_i``   in    1          Message valid
``exch_in_ready_o``   out   1          Message accepted when high with valid
``exch_out_o``        out   exch_msg_t Message to the downstream neighbour
``exch_out_valid_o``  out   1          Message valid
``exch_out_ready_i``  in    1          Downstream accepts when high with valid
===================== ===== ========== =========================================

A message is transferred in a cycle in which valid and ready are both high.
A sender holds its message and valid until the message is taken and never
withdraws it except by reset. Ready may depend on nothing but the receiver's
own state, so ``exch_in_ready_o`` is driven from a register. The tile wrappers
do any clock crossing, and the ports are synchronous to ``clk_i``. A ring
holds 2 to 16 tiles.

A member holds at most one message at a time. It raises
``exch_in_ready_o`` only when it holds none, and it takes no new message
before the one it holds has been taken downstream or dropped. The master
absorbs every message and forwards none, so it raises ``exch_in_ready_o`` in
every cycle out of reset, whatever it holds. A ring of full members
therefore always drains into the master and cannot lock, and it never holds
more messages than it has tiles.

While ``rst_ni`` is low, ``exch_in_ready_o`` and ``exch_out_valid_o`` are
low and ``exch_out_o`` is zero. A tile in reset therefore stalls the ring
behind it, and the only message lost is the one it held. Without
``EXCHANGE_EN`` the three outputs are held at zero and the inputs are
ignored. Such a tile never takes a message, so it stalls its upstream
neighbour for good and cannot sit on a ring.

With exchange disabled (EXCH_CFG.EN = 0) a tile keeps ``exch_in_ready_o``
high and drops every message it takes, so a stale message dies there. A
message already on ``exch_out_o`` when EN is cleared stays there until it is
taken, because it cannot be withdrawn, and nothing follows it.

Messages
--------

Every message is one 32-bit word of type ``mvp_pkg::exch_msg_t``. Its fields
are given below, most significant first.

======= ======= ============ ==================================================
Bits    Width   Field        Meaning
======= ======= ============ ==================================================
31:30   2       KIND         0 unknown, 1 TOKEN, 2 RESYNC, 3 floor TOKEN
29:27   3       EPOCH        Epoch of the message, wrapping
26:23   4       MASTER       TILE_ID of the master that created the message
22:0    23      PAYLOAD      By kind, below
======= ======= ============ ==================================================

Kind 0 is never sent, so an all-zero word is an unknown message. The payload
of a TOKEN and of a floor TOKEN (``exch_token_t``) is laid out as follows.

======= ======= ============ ==================================================
Bits    Width   Field        Meaning
======= ======= ============ ==================================================
22:13   10      POOL         Free units p (zero in a floor TOKEN)
12:3    10      LEVEL        Level L in units. In a floor TOKEN bits 6:3 hold
                             the floor shift s and bits 12:7 are zero.
2       1       RESYNC_REQ   A tile asks the master for a resynchronization
1       1       SHORT        A tile got less than it asked for
0       1       CAPPED       A tile's ask was held down by F + L alone
======= ======= ============ ==================================================

The payload of a RESYNC (``exch_resync_t``) is laid out as follows.

======= ======= ============ ==================================================
Bits    Width   Field        Meaning
======= ======= ============ ==================================================
22:15   8       RESERVED     Sent as zero, ignored
14:1    14      FLOOR_SUM    Sum of the counted floors in units
0       1       DUPLICATE    A member already held this epoch
======= ======= ============ ==================================================

Units, floors, ceilings, h, T, p and L are 10 bits. Sums formed on the way
(F + L, h + STEP, the ask plus MARGIN) are exact and saturate at 1023. The
pool that a pass sends also saturates at 1023, and the floor sum saturates
at 16,383 at every add, the master's own count included. Neither
saturation acts on a ring of at most 16 tiles with well-formed tokens,
because 16 counts of at most 1023 are below 2^14 and ``h + p`` never
exceeds T.

Registers
---------

The exchange registers sit at offsets 0x400 to 0x45C of the global map. The
tile group (EXCH_TILE and EXCH_ASK) and the master group (EXCH_TOTAL and
EXCH_TIME) are shadowed. Unlike the groups of *Shadow Groups* they are
adopted through a resynchronization and not at a control-period boundary
(see *Configuration changes*).

====== ================== ==== ================================================
Offset Name               Type Description
====== ================== ==== ================================================
0x400  EXCH_CFG           RW   Enable, master, tile id and unit
0x404  EXCH_TILE_SHADOW   RW   Floor and ceiling, shadow
0x408  EXCH_ASK_SHADOW    RW   Margin and step, shadow
0x40C  EXCH_TOTAL_SHADOW  RW   Package total and level step, shadow
0x410  EXCH_TIME_SHADOW   RW   Exchange period and timeout, shadow
0x420  EXCH_TILE_ACTIVE   RO   Floor and ceiling, active
0x424  EXCH_ASK_ACTIVE    RO   Margin and step, active
0x428  EXCH_TOTAL_ACTIVE  RO   Package total and level step, active
0x42C  EXCH_TIME_ACTIVE   RO   Exchange period and timeout, active
0x440  EXCH_STATUS        RO   State, epoch, held budget
0x444  EXCH_TOKEN         RO   Level and pool of the last token
0x448  EXCH_DEMAND        RO   Target of the last pass and present cap
0x44C  EXCH_FORCE         RO   In-force count and minimum feasible budget
0x450  EXCH_FAULT         W1C  Exchange faults
0x454  EXCH_ROTATIONS     RO   Token passes, saturating
0x458  EXCH_RESYNCS       RO   Resynchronizations, saturating
0x45C  EXCH_FLOOR_SUM     RO   Floor sum of the last RESYNC
====== ================== ==== ================================================

Offsets 0x414 to 0x41C and 0x430 to 0x43C are reserved. The fields are listed
below. Every count is in exchange units unless the table says otherwise.

================== ====== ============= ===== ===================================
Register           Bits   Field         Reset Meaning
================== ====== ============= ===== ===================================
EXCH_CFG           0      EN            0     Exchange enabled
EXCH_CFG           1      MASTER        0     This tile is the master
EXCH_CFG           7:4    TILE_ID       0     Tile id, sent in MASTER
EXCH_CFG           11:8   UNIT_SHIFT    8     Unit is 2^n power steps, 0 to 10
EXCH_TILE_*        9:0    FLOOR         000   Floor F
EXCH_TILE_*        25:16  CEILING       3FF   Ceiling C
EXCH_ASK_*         9:0    MARGIN        004   Added to the granted sum
EXCH_ASK_*         25:16  STEP          008   Added to h while the cap binds
EXCH_TOTAL_*       9:0    TOTAL         000   Package total T (master)
EXCH_TOTAL_*       25:16  LSTEP         008   Level step (master)
EXCH_TIME_*        7:0    PERIOD        08    Intervals between token
                                                releases, 0 acts as 1 (master)
EXCH_TIME_*        29:16  TIMEOUT       0200  Intervals, 0 disables, raised to
                                                a minimum (master, see *Timing*)
EXCH_STATUS        1:0    STATE         0     0 disabled, 1 joining, 2 member
                                                or master, 3 draining
EXCH_STATUS        2      FAULT         0     Some EXCH_FAULT bit is set
EXCH_STATUS        3      RESYNC_OUT    0     Master: its RESYNC is out
EXCH_STATUS        6:4    EPOCH         0     Epoch held (member) or counter
                                                (master)
EXCH_STATUS        7      RAISE         0     Counted value not yet taken
                                                (member)
EXCH_STATUS        11:8   SHIFT         0     Floor shift in force
EXCH_STATUS        25:16  HELD          000   Held budget h, or F before the
                                                first act
EXCH_TOKEN         9:0    LEVEL         000   LEVEL field of the last token
EXCH_TOKEN         25:16  POOL          000   Pool of the last token
EXCH_DEMAND        9:0    TARGET        000   Target of the last pass or floor
                                                TOKEN
EXCH_DEMAND        25:16  CAP           000   Present cap in units
EXCH_FORCE         9:0    IN_FORCE      000   In-force count of the last write
EXCH_FORCE         25:16  MF            000   m of the last write
EXCH_FAULT         0      TIMEOUT       0     Master: nothing came back in time
EXCH_FAULT         1      FLOOR_SUM     0     Master: floor sum above T
EXCH_FAULT         2      MASTER        0     A message named another master
EXCH_FAULT         3      MF_FLOOR      0     Minimum feasible budget above F
EXCH_FAULT         4      UNKNOWN       0     Unknown message dropped
EXCH_ROTATIONS     31:0   COUNT         0     Tokens of the held epoch
EXCH_RESYNCS       31:0   COUNT         0     RESYNCs sent or acted on
EXCH_FLOOR_SUM     13:0   SUM           0000  Floor sum, see below
================== ====== ============= ===== ===================================

STATE reads 3 while the tile drains, from the cycle after it takes a new
RESYNC, or on the master from the first cycle of its drain, up to and
including its act. A RESYNC waiting on the output after the act reads 2. A
joining tile that is not draining reads 1, and the master reads 2 outside its
drain, also while it is stopped. RAISE is never set on the master, which takes
``h = R`` at the formation. SHIFT reads s from the write of a floor TOKEN of
the tile's pair, or on the master from the formation of a floor TOKEN, and
returns to zero at the tile's next act. HELD reads F on a joining tile and on
a master that has not acted since its enable, which is the value that the
capping controller samples for h (see *Cap and in-force count*).

EXCH_TOKEN shows, on a member, the LEVEL field of the last TOKEN of its pair
that it passed and the pool that left with it. On the master it is loaded at
the formation with the fields of the token formed (L and p, or s and zero
for a floor TOKEN) and at every return with L after its update and the pool
that came back. The master's own pass does not load it. EXCH_DEMAND.TARGET
is the target d of the last pass, or ``F >> s`` after a floor TOKEN of the
tile's pair or the master's formation of one. EXCH_DEMAND.CAP is the cap in
units at the capping controller's input in the present cycle, the pass and
drain forms included. On a member EXCH_FLOOR_SUM is the floor sum it
forwarded in the last RESYNC it acted on, and on the master it is the total
of the last unmarked return, its own count included.

EXCH_ROTATIONS counts, on a member, every TOKEN and floor TOKEN of its pair
that it passes on, at the write. On the master it counts every TOKEN and
floor TOKEN of its epoch that comes back while it is out, also one that
starts a resynchronization. EXCH_RESYNCS counts acts, those of a member on a
new RESYNC and those at which the master sends its RESYNC. A start that is
cut off before its act, and a RESYNC that is only forwarded, are not
counted. Both counters saturate at 2^32 - 1 and clear with
COUNTER_CLEAR.EXCHANGE.

While EN reads zero, every field of EXCH_STATUS, EXCH_TOKEN, EXCH_DEMAND,
EXCH_FORCE and EXCH_FLOOR_SUM reads zero except EXCH_STATUS.FAULT. A write
that clears EN resets them from the cycle after its access cycle.
EXCH_FAULT, the counters and the configuration words keep their values.

A write is refused with PSLVERR, and nothing changes, in these cases besides
those of *Errors*:

* a write to EXCH_CFG that sets EN while CTRL.AUTO_MODE is zero,
* a write to CTRL that clears AUTO_MODE while EXCH_CFG.EN is set,
* a write to EXCH_CFG that changes MASTER, TILE_ID or UNIT_SHIFT while EN
  reads one, or sets UNIT_SHIFT above 10,
* a write to EXCH_TILE_SHADOW or EXCH_ASK_SHADOW while COMMIT.EXCH_TILE is
  pending, or to EXCH_TOTAL_SHADOW or EXCH_TIME_SHADOW while
  COMMIT.EXCH_MASTER is pending.

Exchange and software DVFS mode exclude each other, because a software target
is not held to the cap. Software sets AUTO_MODE before EN, and clears EN
before AUTO_MODE. MASTER, TILE_ID and UNIT_SHIFT can be written in the same
write that sets EN.

Every EXCH_FAULT bit is sticky. STATUS.EXCH is the summary and the
interrupt source (IRQ_EN.EXCH). Clearing STATUS.EXCH releases nothing.
Clearing EXCH_FAULT.MASTER releases a master (see *Faults*). The other bits
only record.

An EXCH_FAULT bit reads set from the second cycle after the cycle of its
event, and STATUS.EXCH from the cycle after that. The event of each bit is
given in the table below, with a the cycle in which a message is taken.

=========== ==================================================================
Bit         Event
=========== ==================================================================
TIMEOUT     The interval start of the timeout (see *Resynchronization*)
FLOOR_SUM   The write of a floor TOKEN's formation, cycle a + 3 of the
            return, or a + 4 when a capping run samples in cycle a + 3
MASTER      Cycle a of a message that names another master, on the master
MF_FLOOR    The cycle in which a capping run samples
UNKNOWN     Cycle a of an unknown message, on every enabled tile
=========== ==================================================================

Cap and in-force count
----------------------

The exchange cap is a fourth input to the capping controller's minimum,
next to the three loop outputs, before the clamp to the minimum feasible
budget and BUDGET_MAX. It is ``min(2^20 - 1, cap x U)`` in the power format.
A count is rounded up to units by ``ceil(x / U)``, saturating at 1023. The
cap in units is given in the table below for each state.

==================================== ==========================================
State                                Cap in units
==================================== ==========================================
Disabled                             None (the input is 2^20 - 1)
Joining, or master from its enable   F
to its first act
Member or master after a TOKEN pass  ``min(h, d)`` of that pass
Member after it acted on a RESYNC,   h
master after it sent its RESYNC or
formed the token
Member or master after a floor       ``min(h, F >> s)``
TOKEN with shift s
During a pass or the handling of a   ``min(c, I)``
floor TOKEN of the tile's pair
Draining                             ``min(c, F')``
==================================== ==========================================

Here c is the cap that the tile had before the pass or the drain. It is F
for a joining tile and for a master that has not acted since its enable, so
the drain cap of either is F'. F' is the drain floor, the lower of the
active and the shadow floor while COMMIT.EXCH_TILE is pending and the active
floor otherwise. The pass form is timed as *Token and the control path*
gives. A message that is only forwarded leaves the cap as it is, and
neither a pass nor a drain ever raises the cap.

The capping controller samples the exchange cap and ``h x U`` in the cycle t
in which a run starts, and it uses both for the whole run. While RAISE is set,
R stands for h in that sample. A joining tile, and a master that has not acted
since its enable, present F for h, which is also their cap outside a drain. A
loop output equal to the cap wins the tie, and CAP_STATUS.LIMITING_LOOP keeps
its meaning. The cap is applied when it is below the three loop outputs and
not above BUDGET_MAX. It binds from the publication of a run in which it was
applied and whose allocation left a core below its clamped request q_i, until
the next publication. Such a core was held below its request and table limit
for lack of budget, and the allocator reports that condition beside the
granted sum. In a run in which the cap is applied while it binds, the three
integrators hold. The cap throttle rises by one level in a run whose budget is
above the sampled ``h x U``, as it does at the minimum budget. It falls only
in a run whose budget is neither above that sample nor at its minimum.

The in-force count that a tile shows in a cycle is the package budget of
its last published allocation, rounded up to units. While a capping run is
in progress it is raised to the larger of the cap that the run sampled at
its start and the run's minimum feasible budget, both rounded up, because
the run can produce either. The count I that a pass uses is the largest
that the tile shows from the cycle in which it takes the token to the cycle
before its write, so a run that starts during the pass is counted. An act
on a RESYNC uses the count of the cycle before the act. The minimum feasible
budget m is that of the last capping run, rounded up to units, as it is in
the cycle the token is taken, or in the cycle before the act. EXCH_FORCE
shows the I and m that the last pass, floor TOKEN, act or RESYNC return used.
Units within the in-force count are never given back.

Token pass
----------

A member tile passes a TOKEN of its pair (see *Member action*). When the
TOKEN is the first of that epoch to reach the tile (EXCH_STATUS.RAISE set),
h first rises to the count R that the tile added to the floor sum.
The tile then sets its target d and moves units in four steps.

#. Let m be the minimum feasible budget in units, read as given in *Cap and
   in-force count*. If m is above h, the tile takes ``min(p, m - h)`` from
   p into h, because its budget is that high whatever its cap. It sets
   SHORT if p could not cover it.
#. If the cap binds, the ask is ``h + STEP``. Otherwise it is the granted
   sum of the last allocation, rounded up to units, plus MARGIN. The target
   is ``d = max(F, min(ask, F + L, C))``, so a ceiling below the floor acts
   as the floor.
#. The in-force count I is the largest from the take to the write, as
   defined in *Cap and in-force count*.
#. If h is above d, the tile deposits ``max(0, h - max(d, I))`` from h into
   p. If h is below d, it takes ``min(p, d - h)`` from p into h and sets
   SHORT if that is less than ``d - h``. It sets CAPPED when the ask is
   above F + L and F + L is below C. Its cap for the next capping run is
   ``min(h, d)``.

An idle tile therefore cuts its cap at one pass and gives the units back at
the next, once a capping run has brought its in-force count down. A tile sets
the flags and never clears them, and a member with a commit of its tile group
pending, or a joining tile, also sets RESYNC_REQ. The master clears all three
flags when it releases the token.

The master is a tile with a budget of its own. It holds the token between
rotations and releases it at the first interval start at which it holds the
token and at least PERIOD intervals have passed since the last release. The
first token of an epoch is released at the first interval start at which
the master holds it. A token that comes back in cycle a is held from cycle
a + 2, and a token formed from a return in cycle a from the cycle after the
formation's write (see *Resynchronization*). A token that comes back in an
interval-start cycle therefore waits for a later interval start. At the
release the master clears the flags, makes its own pass with the four steps
above, and sends the token. When the token comes back, the master counts a
rotation and updates the level once:

* SHORT set: ``L = max(0, L - LSTEP)``,
* otherwise, CAPPED set and p above zero: ``L = min(T, L + LSTEP)``,
* otherwise L is unchanged.

This converges to a max-min fair share above the floors. A returning token
with RESYNC_REQ set starts a resynchronization instead of the next release.
The master still counts the rotation and updates the level, which has no
further effect, because the formation of the next epoch sets L again. A
commit at the master does not wait for the token's return (see
*Resynchronization*).

Token and the control path
--------------------------

A pass meets the control path only through the values it reads and the cap
it leaves. A pass reads the granted sum, the binding flag and m in the
cycle a in which it takes the token, and it keeps the largest in-force count
from cycle a to the cycle before its write. Its write takes place in cycle
a + 3, or in cycle a + 4 when a capping run samples in cycle a + 3. The table
below gives the outcome for each cycle t in which a capping run samples.

========================================== ====================================
Case                                       Outcome
========================================== ====================================
Sample in cycle a                          The run samples the old cap c and
                                           counts in I with that cap and its
                                           minimum feasible budget
Sample after cycle a and before the write  The run samples ``min(c, I)`` and
                                           counts in the I that the write
                                           keeps
Sample in the cycle of the write           The write waits one cycle, and the
                                           message is presented one cycle
                                           later
Sample in the cycle after the write        The run samples the new cap
Publication in any cycle of the pass       The count read before it is at or
                                           above the published budget
Sample in the cycle in which a tile could  The act waits one cycle
act on a RESYNC
========================================== ====================================

A token presented downstream carries a cap that the next run samples, so
an idle tile's cut reaches its budget at the first publication after its
first pass, and its deposit waits for its next pass after that.

Resynchronization
-----------------

The token is rebuilt from scratch by a change of epoch. The master starts a
resynchronization when it becomes enabled, when EXCH_FAULT.MASTER is
cleared, when its token or RESYNC has not come back within TO intervals
(see *Timing*), when a returning token carries RESYNC_REQ, when a commit of
either of its groups is pending and no RESYNC of its own is out, and when
its RESYNC comes back marked as a duplicate. A commit starts one also while
the token is out, without waiting for its return, and the token is dropped
when it comes back. A commit that comes while a RESYNC is out stays
pending, and the master starts again once that RESYNC has come back or
timed out.

The timeout falls at the TO-th interval start after the cycle in which the
token or RESYNC is taken downstream. An interval start in that cycle does
not count, and a master whose output is stalled does not time out. A
message that comes back in the cycle of the TO-th interval start is in time,
and no timeout fires.

A start that falls while the master makes its own pass, or while its output
still holds a message, waits until that message has been taken downstream,
and the drain begins in the second cycle after that take. This covers a
commit during a release, and an enable or a restart that finds a message
left on ``exch_out_o`` from before an EN clear or a stop. Until the drain
begins, the master keeps its cap and reads STATE = 2.

The master first drains like a member (see *Member action*). Its cap is
``min(c, F')``, and it waits until its in-force count is at or below the
larger of F' and m. It then acts in one cycle in which no capping run
samples. It adopts both pending groups, sets h and its cap to
``min(h, max(F', I))``, adds one to its epoch counter, and presents a RESYNC
of that epoch with a floor sum of zero in the next cycle. At its first act
after its enable it sets h and its cap to zero instead, because it held
nothing. The epoch counter is zero after reset, so the first RESYNC after
reset carries epoch 1. While it drains and while its RESYNC is out, the
master drops every TOKEN that reaches it, whatever its epoch, and every
RESYNC other than its own.

When its RESYNC comes back unmarked in cycle a, the master counts itself as
a member does, with ``R = max(F, I)`` and I of cycle a, and forms the total
``S = FLOOR_SUM + R``. The formation writes in cycle a + 3, or a + 4 when a
capping run samples in cycle a + 3, and the master holds the token it forms
from the next cycle. If S is at most T, the write sets h and the cap to R
and forms a TOKEN of the epoch with ``p = T - S`` and ``L = p``. The master
releases that token at the first interval start at which it holds it, with
its own pass, as at every release. Otherwise see *Floor sum above the
total*. When its RESYNC comes back marked, the epoch collided with one
still held on the ring, and the master starts again at once with the next
epoch.

Member action
~~~~~~~~~~~~~

A member holds the pair of master id and epoch of the last RESYNC it acted
on. An unmarked RESYNC is new to the member when its MASTER and EPOCH differ
from that pair, and every unmarked RESYNC is new to a joining tile. The
member holds a new RESYNC, with its input stalled, until its in-force count
is at or below F', or at or below m where m is higher. Its cap while it
drains is ``min(c, F')``. It then acts, all in one cycle, in a cycle in
which no capping run samples:

#. it adopts its pending tile group, and COMMIT.EXCH_TILE clears,
#. it sets h to ``min(h, max(F', I))``, so h never rises here,
#. it counts ``R = max(F, I)``, with F the floor now active, adds R to
   FLOOR_SUM and keeps R,
#. it takes the RESYNC's MASTER and EPOCH as its pair, sets RAISE, and
   forwards the RESYNC.

A joining tile acts the same way with h taken as zero and becomes a member.
The first TOKEN of the epoch that reaches the member raises h to R before
the four steps and clears RAISE. A higher floor is therefore taken in two
steps, so that no tile rises before every other has drained: the sum counts
it at the RESYNC, and h rises to it only when the first TOKEN of the new
epoch reaches the tile.

A member that receives an unmarked RESYNC of the pair it already holds marks
it as a duplicate and forwards it without acting. A marked RESYNC is
forwarded by every member and joining tile without acting. The ring is in
order, so every older message is ahead of a RESYNC and dies at the master or
at a disabled tile before the RESYNC returns.

Floor sum above the total
~~~~~~~~~~~~~~~~~~~~~~~~~

When the total S of an unmarked return is above T, the master sets
EXCH_FAULT.FLOOR_SUM and sends a floor TOKEN of the epoch with p = 0 and the
shift s, the smallest for which ``S >> s`` is at most T (at most 14). The
floors then yield as core floors do in the allocator, and because
``sum(F >> s) <= S >> s``, the shifted floors fit within T.

The floor TOKEN circulates once per PERIOD like a token, with no level update,
until a RESYNC_REQ or a commit at the master starts a resynchronization. A
floor TOKEN only ever lowers h. A member that receives a floor TOKEN of its
pair sets h to ``min(h, max(F >> s, I))`` and then its cap to
``min(h, F >> s)``, clears RAISE, and forwards the token, setting RESYNC_REQ
if a commit of its tile group is pending. Here h is the held budget, never the
count R, so a tile whose RAISE is set drops R and keeps h. I is the largest
in-force count from the take to the write, as for a pass. Units within the
in-force count stay held until a capping run at the shifted cap has brought
the count down, and the next round lowers h to them. The master does the same
when it forms the floor TOKEN and at every release. A tile that held less than
its shifted floor, such as one that has just joined, stays there, because
raising it while another tile still holds more than its shifted floor could
pass T.

Message handling
----------------

Every message that reaches a tile is handled as the table below gives. A
tile that forwards a message changes only the fields named.

============ ===================================== =============================
Tile         Message                               Action
============ ===================================== =============================
Disabled     Any                                   Drop
Enabled      Unknown kind                          Drop, set UNKNOWN
Master       Naming another master                 Drop, set MASTER
Master       Any, while MASTER is set              Drop
Master       TOKEN or floor TOKEN of its epoch,    Take back (rotation)
             its token out
Master       Any other TOKEN or floor TOKEN        Drop
Master       Its RESYNC, unmarked, while out       Form the token
Master       Its RESYNC, marked, while out         Start again, next epoch
Master       Any other RESYNC                      Drop
Joining      TOKEN or floor TOKEN                  Forward, set RESYNC_REQ
Joining      RESYNC, unmarked                      Drain, act, join
Member       TOKEN of its pair                     Pass (four steps)
Member       Floor TOKEN of its pair               Lower h, forward
Member       TOKEN or floor TOKEN of another pair  Forward
Member       RESYNC, unmarked, of its pair         Mark DUPLICATE, forward
Member       RESYNC, unmarked, of another pair     Drain, act, forward
Member or    RESYNC, marked                        Forward
joining
============ ===================================== =============================

A member or joining tile with a commit of its tile group pending sets
RESYNC_REQ in every TOKEN and floor TOKEN it forwards. A member does not check
the MASTER field beyond the pair, so only a master detects a second master.

Configuration changes
---------------------

The tile group (FLOOR, CEILING, MARGIN, STEP) and the master group (TOTAL,
LSTEP, PERIOD, TIMEOUT) have the commit bits COMMIT.EXCH_TILE and
COMMIT.EXCH_MASTER. A commit bit reads pending from the cycle after the
commit write until the group is adopted. A member adopts its tile group when
it acts on a new RESYNC, and the master adopts both groups as it sends its
RESYNC. A member with a commit of its tile group pending sets RESYNC_REQ in
every token that passes, so its commit is adopted within one rotation and
one resynchronization. The master group is read only on the master. On a
member a commit of the master group stays pending while EN is set, sets no
RESYNC_REQ, and is adopted once EN is cleared.

A tile with EN = 0 adopts a group in the first cycle in which its commit
bit reads pending. That is the cycle after the commit write, or for a
commit already pending, the cycle after the access cycle of the write that
clears EN. The commit bit therefore reads pending for exactly one cycle,
and the active word shows the group from the cycle after it.

Joining
~~~~~~~

A tile whose EN has just been set is joining, not yet a member. Its cap is
its floor, it forwards messages, it sets RESYNC_REQ in every token, and it
joins when it acts on the next unmarked RESYNC. Its floor enters the pool's
accounting only when the first TOKEN of that epoch reaches it. From the
RESYNC to that TOKEN it holds nothing, so its cap is zero and its budget
sits at its minimum feasible budget.

Reset and disable
~~~~~~~~~~~~~~~~~

A tile that leaves reset has EN = 0, so it drops every message, the ring
stops until software enables it again, and its own loops set its budget
meanwhile. A write that clears EN has the same effect on the exchange state
from the cycle after its access cycle. The tile forgets its pair, h, the
level and any held message, and its epoch counter (on the master) restarts
at zero. A master that is reset or disabled and enabled again can therefore
reuse an epoch that is still held on the ring. A member holding that epoch
marks the new RESYNC as a duplicate, and the master starts again with the
next epoch. Software sets EN again no earlier than the wait given under
*Exposures*.

Faults
~~~~~~

The master sets TIMEOUT at every timeout, and FLOOR_SUM at every total above
T. A master that receives a message naming another master sets MASTER and
then drops every message and starts nothing until software clears
EXCH_FAULT.MASTER, after which it starts a resynchronization. A stopped
master keeps h and its cap. It drops a token that it holds, and a drain in
progress ends without an act. A token already in its own pass or on its
output is sent, and it is dropped when it comes back. With two masters on one ring each absorbs the other's RESYNCs, so
neither RESYNC returns, no token is issued and both record the fault.
MF_FLOOR is checked in the sample cycle of every capping run while EN is
set, and it is set when that run's minimum feasible budget, rounded up to
units, is above the active floor. UNKNOWN is set when an enabled tile drops
an unknown message.

Collisions
~~~~~~~~~~

Where two events meet in one cycle the outcome is fixed, as the table below
gives.

========================================== ====================================
Case                                       Outcome
========================================== ====================================
Commit write in the cycle in which the     The write's group is adopted at the
tile acts on a RESYNC, or the master sends next RESYNC. The commit bit clears
its RESYNC                                 and reads pending again from the
                                           next cycle.
Shadow write in that cycle                 PSLVERR, the commit is pending
Hardware set and W1C of one EXCH_FAULT bit The bit is set
Counter increment and ``COUNTER_CLEAR``    The counter becomes 1
Counter increment and counter read         Read returns the value before the
                                           increment
Write that clears EN in the cycle a        The message is dropped, and a
message is taken                           message already on ``exch_out_o``
                                           stays until taken
Return of the master's token in the first  The return is taken, counted and
cycle in which a commit reads pending      used for the level update, and the
                                           commit then starts a
                                           resynchronization instead of the
                                           next release
========================================== ====================================

A message and a capping sample or an allocator publication in the same
cycle are given under *Token and the control path*.

Timing
------

Every hop follows one rule. A tile that takes a message in cycle a and
neither drops nor drains it presents it on ``exch_out_o`` in cycle a + 4,
or in cycle a + 5 when a capping run of that tile samples in cycle a + 3.
This holds for a pass, a floor TOKEN, a message that is only forwarded and
a marked or duplicate RESYNC alike. The master presents a token that it
releases at interval start s in cycle s + 4, or s + 5 under the same rule.
A RESYNC that a tile drains, the master's own included, is presented in the
cycle after the act, at the earliest in cycle a + 2, and the act never falls
in a cycle in which a capping run samples. A tile holds its message on
``exch_out_o`` for as long as its downstream neighbour keeps
``exch_out_ready_i`` low. Samples come once per control period, so at most
one hop of a tile in a control period takes five cycles. H = 4 is the hop
latency below.

A member raises ``exch_in_ready_o`` again in the cycle after its message is
taken downstream, and in cycle a + 2 after a message taken in cycle a that
it drops. A member that holds a message when a write clears EN raises it in
the second cycle after the access cycle of that write, and it takes nothing
in between. The master and a disabled tile keep it high otherwise, and each
decides on a message in the cycle it is taken.

A token rotation on a ring of N tiles with free outputs takes ``N x H``
cycles plus one for each hop that a sample delays, so at most ``5 x N``
cycles. That is at most 80 cycles, so the token is back within the interval
of its release, and the master releases it every ``P_r = max(PERIOD, 1)``
intervals.

A member's in-force count falls within one control period and one
allocation after its cap falls, which is at most ``PERIOD_M1 + 4`` intervals
for the control periods of three or more intervals that the allocator
needs. A RESYNC therefore comes back within the rotation bound
``W = N x (PERIOD_M1 + 4) + 1`` intervals, with the largest PERIOD_M1 on
the ring, where the one interval covers the hops. The master times out
after TO intervals (see *Resynchronization* for where the count starts).
TO is 0 (no timeout) when TIMEOUT is 0, and otherwise

   ``TO = max(TIMEOUT, 16 x (PERIOD_M1 + 4) + 1)``

with TIMEOUT and the master's own PERIOD_M1 as they are when the count
starts. The hardware raises TIMEOUT to this minimum, the bound for 16 tiles
that share the master's control period, and EXCH_TIME_ACTIVE shows TIMEOUT
as written. The reset value, 512 intervals, is above the minimum for
PERIOD_M1 up to 27. The largest minimum, 4,145 intervals at PERIOD_M1 of
255, fits the 14-bit TIMEOUT field.

Budget moves from an idle tile A to a busy tile B as follows, for a
rotation of P_r intervals, a control period of P_c intervals and a
publication delay of at most three intervals. The first pass at A after its
granted sum has fallen cuts its cap to d and deposits nothing, because its
in-force count is still h. The first pass at least ``P_c + 3`` intervals
later deposits ``h - d``. B takes at most STEP units per pass while its cap
binds, from the same rotation when B is downstream of A and from the next one
otherwise, so Δ units reach B in ``ceil(Δ / STEP)`` passes of B. B's cap
applies at its next capping run. With L high enough that ``F + L`` never
limits B, the time from A's first pass to B's budget is at most

   ``P_r x (ceil((P_c + 3) / P_r) + ceil(Δ / STEP)) + P_c + 3``

intervals. B is SHORT in every rotation before the deposit, so L falls by
LSTEP in each of them, and every LSTEP that L must regain adds one rotation.

Exposures
---------

Conservation holds for the held budgets, but the budgets that tiles apply
can pass T in these cases, which software must allow for.

* A joining tile's cap is its floor, which is outside the pool's accounting
  from the write that sets EN until the first TOKEN of the epoch it joined
  reaches it. The package can be over T by that floor for up to one rotation
  and one resynchronization. Under a floor shift no TOKEN raises the tile,
  and its budget falls to its minimum feasible budget at the publication
  of the first capping run that samples its cap after its act. A master's
  floor is outside the accounting in the same way from its enable to its
  first act, after which it holds nothing until its formation.
* A tile that leaves reset, or whose EN is cleared, is set by its own loops
  up to its BUDGET_MAX until it joins again. The units it held leave the
  accounting and no other tile can take them, so the package can be over T
  by that tile's BUDGET_MAX less the units it held. The ring stops at the
  tile, and the members that the master's next RESYNCs reach before it
  drain to their floors.
* A minimum feasible budget above h holds the budget above ``h x U`` until
  the tile's next pass takes the difference from the pool, at most one
  rotation. The cap throttle rises meanwhile. Under a floor shift there is no
  pool, so the budget stays there, and a run that sampled R before a floor
  TOKEN dropped it raises the throttle only from the next run.
* Under a floor shift the held budgets keep units in force above the
  shifted floors until capping runs have brought them down, and a total
  lowered in the same resynchronization is not yet in force. The package
  stays within the higher total.

The epoch has three bits, and the ring can hold stale messages. A stale
RESYNC can carry the epoch of the master's current one, either because the
master counted through all eight epochs while it waited on the ring or
because the master was reset and counts again from zero. The master then
takes it for its return and forms the pool from a floor sum that a tile has
since counted differently, and the held budgets can pass T. Software must
follow two rules to avoid this.

#. TIMEOUT must be 0 or at least the rotation bound W of *Timing* for the
   ring's size and its largest PERIOD_M1. The hardware enforces the minimum
   for 16 tiles at the master's own PERIOD_M1 (see *Timing*). Software must
   raise TIMEOUT above that where a tile of the ring has a larger
   PERIOD_M1.
#. Software must not set EN on a tile, the master included, earlier than
   the master's TO intervals (W where TIMEOUT is 0) after the tile left
   reset or had EN cleared. Every message then on the ring reaches the tile
   while it still drops messages, except a message stalled behind a tile in
   reset, which that tile drops when it leaves reset.

With both rules, a stale RESYNC of the current epoch needs eight master
timeouts while it is stalled behind a tile in reset, and that tile drops it
when it leaves reset. The hardware cannot enforce the second rule, because
a tile does not know the ring's timeout.

Protocol model
--------------

The message protocol is checked in Murphi by ``dv/model/exch_ring.m``, which
``make model-exch_ring`` runs outside CI with rumur. The model follows this
section rule for rule, and each Murphi rule names the subsection it comes
from. It has three tiles on one ring, with tile 0 the master and tile 1
able to become a second master. Each link is a one-message buffer, each
member holds at most one message, and a message that no rule of a state
expects stops the check with an error. The quantities are scaled down as
the table below gives. The epoch keeps its three bits.

======================== =====================================================
Quantity                 Values in the model
======================== =====================================================
Units (h, p, L, I, cap)  0 to 2
Total T                  2 at the start, 1 or 2 by commit
Floor F                  1, 0, 1 at the start (1, 1, 1 in the floor-sum
                         start), 0 to 2 by commit
Ceiling C                2, 2, 1, fixed
Minimum feasible budget  0, and on tile 2 one rise to 2
Ask                      0 to 2, chosen at every pass
LSTEP                    1
======================== =====================================================

The ask stands for both the binding ask and the granted sum plus MARGIN, so
STEP, MARGIN and the binding flag are not modelled apart. A capping run and
its allocation are one step that sets the in-force count to the minimum
feasible budget or to the larger of it and the cap, so intermediate budgets
are left out. The cycle order of a pass against a capping sample and a
publication is the subject of the pipeline model and is not in this one.
Reset keeps the configuration in the model, which stands for software
writing it again before it sets EN.

Each run starts in one of four start states and has at most the number of
disturbances given in the table below. Enables, reset releases, capping
runs and asks are free in every run.

=============== ======= =======================================================
Start           Number  Disturbances
=============== ======= =======================================================
Main            2       Reset or EN clear of any tile, floor commit, total
                        commit, early timeout, rise of the minimum feasible
                        budget
Unknown word    2       One unknown word put on a link, reset or EN clear, the
                        rise
Two masters     2       Tile 1 made a master while disabled, reset or EN
                        clear, the rise
Floor sum       1       Reset or EN clear, floor commit, the rise
=============== ======= =======================================================

Software's enable rule is built in, so EN is set on a tile only when every
message that was on the ring at its reset or EN clear has gone or waits for
a tile in reset. A timeout fires freely only when every message on the ring
waits for a tile in reset, which TIMEOUT at or above its bound implies, and
any other timeout is an early one and counts as a disturbance. Software
removes a second master by clearing EN and MASTER, and clears
EXCH_FAULT.MASTER, at any time.

The model checks the properties below.

=============================== ==============================================
Property                        Check
=============================== ==============================================
Conservation                    The sum of h over all tiles plus p of every
                                TOKEN on a link or held by the master is at
                                most the total in force, in every state
One token                       At most one TOKEN or floor TOKEN of master 0
                                and its present epoch is on the ring or held
One message per member          A member draining a RESYNC has nothing on its
                                output link
No deposit in force             A pass that deposits leaves h at or above I
Expected messages               The master never sees a second TOKEN of its
                                epoch or one of the other kind
Token comes back                After the resets stop, at most four master
                                starts come before a TOKEN of the epoch
                                returns, and no state is stuck
=============================== ==============================================

The last property is a bounded-progress encoding, not a liveness property
of the checker. The resets stop in any state in which every tile is out of
reset and enabled and tile 1 is not a master. From there no disturbance
comes, the minimum feasible budget is fixed, and a capping run only lowers
an in-force count, so every step other than a master start moves a message
on or lowers a count. A run without a return would need endless starts,
which the bound of four catches, and a state with no step left is reported
by the checker's deadlock detection. The first return folds the state into
one final state. The checker's own liveness property was tried on an
earlier version of the model and dropped, because its second phase worked
through at most about 2,000 states a second against more than a million
pending. Two faults planted in copies of the model show that this check can
fail: a master that ignores the return of its RESYNC breaks the bound of
four starts, and a member that never ends its drain after the resets stop
is reported as a deadlock.

``make model-exch_ring`` passes. It explores 4,365,860 states with
17,776,506 rules fired in 77 s by the checker's count, on eight threads of
a machine shared with other jobs, and ``make model``, which builds and runs
both models, took 2 min 54 s. Every cover point of the model is reached,
among them a RESYNC marked as a duplicate (19,838 states), a stale TOKEN of
the epoch while its RESYNC is out (13,968), the master in reset while a
neighbour is in reset (699), a floor TOKEN on the ring, a master stopped by
a second master and a member draining with a floor commit pending.

The model leaves out rings of more than three tiles, so it never holds more
than three messages and cannot show an epoch that comes round again behind
a tile in reset. It leaves out runs with more than two disturbances, the
cycle timing of a pass, ceiling commits, UNIT_SHIFT, EXCH_PERIOD (the
master releases at any time), the counters and the fault bits other than
the master's stop. It found the faults MC1 to MC4, which the design datasheet
lists under *Budget Exchange Tests* as directed tests for the exchange RTL,
and the rules above are those that fixed them. Release 1.1 has no such RTL,
so none of these tests exists yet.

The rules below are decisions of this datasheet where the message protocol
left a choice, and the model follows each of them.

* An act on a RESYNC never raises h, it sets ``h = min(h, max(F', I))``, a
  joining tile and a master at its first act after its enable count as
  holding nothing, and h rises to the counted value R at the first TOKEN of
  the epoch.
* A lowered total is in force from the first unmarked return whose floor
  sum fits it, and a raised one from its adoption.
* A floor TOKEN only lowers h, to ``min(h, max(F >> s, I))`` with h the
  held budget and never R, and it drops R.
* A drain only lowers the cap, to ``min(c, F')``.
* The master drains before it sends its RESYNC, counts itself at the
  return with ``R = max(F, I)``, and makes its own pass at every release.
* A member's pair is master and epoch, a marked RESYNC is forwarded by
  everyone without acting, and only a master detects a second master, then
  drops everything and starts nothing until its fault is cleared.
* A RESYNC that reaches the master while none of its own is out is
  dropped.
* A commit of either group at the master starts a resynchronization at
  once, also while its token is out, but not while a RESYNC of the master
  is out.
* Members hold one message, while the master takes a message in every
  cycle, so the ring cannot lock.
* The timeout counts from the cycle the message is taken downstream,
  TIMEOUT must cover a RESYNC's way around the ring, and software sets EN
  only after the wait of *Exposures*. The model has both as assumptions.
* SHORT lowers the level before CAPPED can raise it, and L stays within 0
  and T.
* CAPPED is set when the ask is above F + L and F + L is below C, and a
  ceiling below the floor acts as the floor.
* A disabled tile puts no cap on its budget and adopts a commit at once,
  and clearing EN drops a held message but not one already on
  ``exch_out_o``.
* MASTER, TILE_ID and UNIT_SHIFT change only with EN clear or in the write
  that sets it.
* Every enabled tile drops an unknown word and sets UNKNOWN.
* The floor TOKEN circulates every PERIOD until a RESYNC_REQ or a master
  commit starts a resynchronization.

These rules were decided in this datasheet and are outside the model: the
hop latency and the rotation time of *Timing*, the hardware minimum of TO
and the interval start at which a timeout falls, the release of a token at
the first interval start at which the master holds it, the wait of a master
start for its output, the status values, counters and fault timing of
*Registers*, and the values that EXCH_FORCE shows. The model leaves out the
level update at a return that carries RESYNC_REQ. No property depends on
that update, because the formation of the next epoch sets the level again.
The cycle rules of a pass against the
control path are checked by the pipeline model of the design datasheet.
