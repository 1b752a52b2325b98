.. ============================================================================
.. interface.rst : ports, registers and behaviour at the ports
.. ============================================================================

##############################
Murnavo-PCU Interface Datasheet
##############################

.. sectnum::

Murnavo-PCU controls droop response, frequency and voltage of a compute tile
of up to 16 cores on one shared rail. Everything seen at its ports and
registers is specified here, fully enough to build a reference model from.
Units marked *not yet built* in the README have their registers and ports
defined here, and their registers behave as stated under *Units not yet built* until the
unit lands.

Parameters
==========

The top level ``mvp_pcu`` has three parameters.

==================== ======= ===================================================
Parameter            Default Meaning
==================== ======= ===================================================
``NUM_CORES``        16      Number of cores, 2 to 16
``CURRENT_LIMIT_EN`` 1       Package current, peak-current compare and current
                             throttle present
``RESIDENCY_EN``     1       Limit-residency counters present
==================== ======= ===================================================

Ports
=====

Every port is synchronous to ``clk_i``. Inputs are sampled at the rising edge,
and every output is driven from a register unless the table says otherwise.
Per-core ports are packed arrays indexed by core, ``[NUM_CORES-1:0]``, and the
width column gives the width of one element times N, the core count.

================== ===== ========= ===========================================
Port               Dir   Width     Description
================== ===== ========= ===========================================
``clk_i``          in    1         Clock, 575 MHz
``rst_ni``         in    1         Asynchronous reset, active low
``apb_psel_i``     in    1         APB4 select
``apb_penable_i``  in    1         APB4 enable
``apb_pwrite_i``   in    1         APB4 write
``apb_paddr_i``    in    12        APB4 byte address
``apb_pwdata_i``   in    32        APB4 write data
``apb_pstrb_i``    in    4         APB4 write strobes
``apb_pprot_i``    in    3         APB4 protection, ignored
``apb_prdata_o``   out   32        APB4 read data
``apb_pready_o``   out   1         APB4 ready (decoded from the request)
``apb_pslverr_o``  out   1         APB4 error (decoded from the request)
``droop_code_i``   in    63 x N    Droop sensor thermometer code, every cycle
``temp_code_i``    in    8 x N     Thermal sensor code
``temp_valid_i``   in    1 x N     Thermal code valid strobe
``snap_req_o``     out   1 x N     Activity snapshot request
``snap_valid_i``   in    1 x N     Snapshot beat valid
``snap_ready_o``   out   1 x N     Snapshot beat ready
``snap_count_i``   in    16 x N    Snapshot beat, one event count
``snap_last_i``    in    1 x N     Snapshot beat is the last of its snapshot
``stretch_o``      out   1 x N     Clock-stretch request
``throttle_o``     out   3 x N     Issue-throttle level
``ratio_o``        out   6 x N     Frequency ratio code to the clock generator
``ratio_req_o``    out   1 x N     Ratio request
``ratio_ack_i``    in    1 x N     Ratio acknowledge
``rail_vcode_o``   out   8         Rail voltage code to the regulator
``rail_req_o``     out   1         Rail request
``rail_ack_i``     in    1         Rail acknowledge
``irq_o``          out   1         Interrupt, active high, level
``shutdown_req_o`` out   1         Shutdown request, held until reset
================== ===== ========= ===========================================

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

``rst_ni`` resets every control register of the block. While it is asserted,
``apb_pready_o``, ``snap_ready_o``, ``snap_req_o``, ``ratio_req_o``,
``rail_req_o``, ``irq_o`` and ``shutdown_req_o`` are low, ``stretch_o`` and
``throttle_o`` are zero, ``ratio_o`` holds the boot ratio (8) and
``rail_vcode_o`` holds the boot code (120). No port accepts a transfer while
the block is in reset. The first APB access after reset completes normally,
including one whose setup cycle is the first cycle after ``rst_ni`` rises.

Reset does not reach the regulator, the clock generators or the cores. The
sequencer therefore resynchronizes with them after reset (see *Resynchronization after reset*),
and the telemetry input realigns the snapshot framing (see *Snapshots*).

Timebase
========

An interval is 575 cycles. Cycle 0 of interval 0 is the first cycle after
``rst_ni`` rises. A control period is ``PERIOD.PERIOD_M1 + 1`` intervals. The
period index advances at each interval start and wraps to zero at the interval
start that follows an index equal to or above ``PERIOD_M1``, using the
value of ``PERIOD_M1`` in the last cycle of the ending interval. A control-period
boundary is cycle 0 of an interval whose period index is zero, so the first
cycle after reset is a boundary.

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
* a write to a shadow register of a group whose commit is pending (see *Shadow Groups*).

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
``CURRENT_LIMIT_EN`` PKG_CURRENT, PEAK_CURRENT and CURRENT_HYST of the limit
                     group (shadow and active), STATUS.CURRENT,
                     IRQ_EN.CURRENT, CAP_STATUS.CURRENT_THROTTLE, RES_CURRENT
``RESIDENCY_EN``     RES_DROOP, RES_CURRENT, RES_THERMAL, RES_CAP
==================== ==========================================================

Lock
----

Writing one to ``CTRL.LOCK`` sets the lock, which holds until reset. While it
is set, every write to ``CTRL``, ``COMMIT`` and every register of access type
RW (including the shadow registers) returns PSLVERR. Writes to W1C registers
and to ``COUNTER_CLEAR`` are still accepted.

Collisions
----------

Where software and hardware meet on one register the outcome is fixed.

========================================== ===================================
Case                                       Outcome
========================================== ===================================
Hardware set and W1C of one status bit     The bit is set
in one cycle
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
========================================== ===================================

Register Map
============

All registers are 32 bits wide at word-aligned byte offsets. The access types
are RO (read-only), RW, W1C (write one to clear), W1S (write one to set, reads
pending state) and WO (write-only pulse, reads zero). RW registers of units
not yet built are implemented as storage and read back what was written.

Global registers
----------------

The global registers are listed below.

====== ================ ==== ===========================================
Offset Name             Type Description
====== ================ ==== ===========================================
0x000  ID               RO   Identification and build options
0x004  CTRL             RW   Lock and mode
0x008  COMMIT           W1S  Shadow group commit and pending
0x00C  PERIOD           RW   Control period length
0x010  STATUS           W1C  Sticky status
0x014  IRQ_EN           RW   Interrupt enables, one per STATUS bit
0x018  COUNTER_CLEAR    WO   Counter clear pulses
0x01C  TIME             RO   Period index and interval count
0x020  DVFS_TIMEOUT     RW   Regulator and clock-generator timeouts
0x024  RAIL_STATUS      RO   Rail handshake state
0x028  THROTTLE_CFG     RW   Minimum dwell
0x02C  TELEM_CFG        RW   Snapshot timeouts and temperature filter
0x030  THERMAL_CFG      RW   Hot and critical trip levels
0x034  LEAK_L0          RW   Leakage at the reference point
0x038  LEAK_COEF        RW   Leakage exponent coefficients
0x03C  LEAK_REF         RW   Leakage reference temperature and voltage
0x040  WINDOW_CFG       RW   Window time constants and power scale
0x080  PKG_POWER        RO   Package power of the last interval
0x084  PKG_CURRENT      RO   Package current of the last interval
0x088  SHORT_AVG        RO   Short-window average power
0x08C  LONG_AVG         RO   Long-window average power
0x090  ENERGY_LO        RO   Energy counter, low half (captures high)
0x094  ENERGY_HI        RO   Energy counter, captured high half
0x098  BUDGET           RO   Package budget of the last control period
0x09C  GRANTED_SUM      RO   Granted cost sum of the last allocation
0x0A0  MIN_FEASIBLE     RO   Minimum feasible budget
0x0A4  CAP_STATUS       RO   Cap throttle and limiting loop
0x0A8  MAX_TEMP         RO   Maximum filtered temperature
0x100  LIMIT_SHADOW[12] RW   Limit group, shadow
0x140  LIMIT_ACTIVE[12] RO   Limit group, active
0x200  VF_SHADOW[16]    RW   V/F table, shadow, four codes per word
0x240  VF_CFG_SHADOW    RW   Guard band, voltage cap, minimum ratio, shadow
0x280  VF_ACTIVE[16]    RO   V/F table, active
0x2C0  VF_CFG_ACTIVE    RO   Guard band, voltage cap, minimum ratio, active
0x300  WEIGHT_SHADOW[24] RW  Event weights, shadow
0x380  WEIGHT_ACTIVE[24] RO  Event weights, active
0x800  CORE[c]          --   Per-core block at 0x800 + 0x80 x c
====== ================ ==== ===========================================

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
====== ================ ==== ===========================================

Offsets 0x0C and 0x54 to 0x7C of each block are unmapped.

Field definitions
-----------------

Fields not listed are reserved. Reset values are in hexadecimal unless
written otherwise.

=================== ======= ======================= ===== ====================
Register            Bits    Field                   Reset Meaning
=================== ======= ======================= ===== ====================
ID                  31:16   MAGIC                   4D56  Constant
ID                  15:12   VERSION                 1     Constant
ID                  9       RESIDENCY_EN            par   Build option
ID                  8       CURRENT_LIMIT_EN        par   Build option
ID                  4:0     NUM_CORES               par   Core count
CTRL                0       LOCK                    0     Set only
CTRL                1       AUTO_MODE               0     Targets from the
                                                          allocator when one
COMMIT              0       VF                      0     Commit V/F group
COMMIT              1       WEIGHTS                 0     Commit weights
COMMIT              2       LIMITS                  0     Commit limit group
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
COUNTER_CLEAR       0       DROOP_COUNTS            0     Clear DROOP_COUNT1/2
COUNTER_CLEAR       1       RESIDENCY               0     Clear RES_*
TIME                7:0     PERIOD_INDEX            0     Interval in period
TIME                31:16   INTERVAL_COUNT          0     Intervals since
                                                          reset, wrapping
DVFS_TIMEOUT        15:0    REG_TIMEOUT             2000  Cycles, 0 disables
DVFS_TIMEOUT        31:16   CLK_TIMEOUT             0400  Cycles, 0 disables
RAIL_STATUS         7:0     ACK_CODE                78    Acknowledged code
RAIL_STATUS         15:8    REQ_CODE                78    Code on the port
RAIL_STATUS         23:16   TARGET_CODE             78    Rail target
RAIL_STATUS         24      PENDING                 0     Request outstanding
RAIL_STATUS         25      BOOT_DONE               0     Resynchronized
RAIL_STATUS         26      ADOPTING                0     Table adoption
THROTTLE_CFG        7:0     DWELL                   10    Minimum dwell, cycles
TELEM_CFG           5:0     FIRST_BEAT_TIMEOUT      30    Cycles, at most 63
TELEM_CFG           13:8    STALL_LIMIT             08    Total stall cycles
                                                          per snapshot
TELEM_CFG           18:16   TEMP_FILTER_SHIFT       2     Filter 2^-n
THERMAL_CFG         7:0     HOT                     8C    Code (100 C)
THERMAL_CFG         15:8    CRITICAL                9B    Code (115 C)
THERMAL_CFG         18:16   HOT_THROTTLE            4     Level on a hot trip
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
ENERGY_LO/HI        31:0    ENERGY                  0     Energy counter
CAP_STATUS          2:0     CAP_LEVEL               0     Cap throttle level
CAP_STATUS          5:4     LIMITING_LOOP           0     0 none, 1 short,
                                                          2 long, 3 thermal
CAP_STATUS          8       CURRENT_THROTTLE        0     Peak-current active
MAX_TEMP            11:0    TEMP                    0     Filtered, 8.4
VF_SHADOW/ACTIVE[i] 8k+7:8k CODE[4i+k]              par   Code of ratio 4i+k,
                                                          reset 100 + 2 x r
VF_CFG_*            7:0     GUARD                   04    Guard band, codes
VF_CFG_*            15:8    VMAX                    F0    Maximum rail code
VF_CFG_*            21:16   RATIO_MIN               08    Minimum ratio
WEIGHT_*[e]         11:0    WEIGHT                  001   Weight of event e
=================== ======= ======================= ===== ====================

The limit group words, at offsets 0x00 to 0x2C of LIMIT_SHADOW and
LIMIT_ACTIVE, are these.

====== ================ ====== ===== =========================================
Offset Name             Bits   Reset Meaning
====== ================ ====== ===== =========================================
0x00   SHORT_LIMIT      19:0   0C800 Short-window power limit (200 W)
0x04   LONG_LIMIT       19:0   0AF00 Long-window power limit (175 W)
0x08   THERMAL_LIMIT    7:0    87    Temperature limit code (95 C)
0x0C   PEAK_CURRENT     19:0   19000 Peak current limit (400 A)
0x10   CURRENT_HYST     19:0   00A00 Current throttle hysteresis (10 A)
0x14   BUDGET_MAX       19:0   19000 Maximum package budget (400 W)
0x18   SHORT_GAIN       31:0   001F0000 KP 8.8 in 31:16, KI 0.16 in 15:0
0x1C   LONG_GAIN        31:0   001F0000 As SHORT_GAIN
0x20   THERMAL_GAIN     31:0   01000000 As SHORT_GAIN
0x24   SHORT_MARGIN     19:0   00100 Setpoint below the short limit
0x28   LONG_MARGIN      19:0   00100 Setpoint below the long limit
0x2C   THERMAL_MARGIN   7:0    02    Setpoint below the thermal limit
====== ================ ====== ===== =========================================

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
SNAP_STATUS       0      STALE          0     Last interval stale
SNAP_STATUS       15:8   STALE_COUNT    0     Stale intervals, saturating
ACT_SUM_LO/HI     32:0   ACT_SUM        0     Activity sum
DYN_POWER         19:0   POWER          0     Dynamic power
LEAK_POWER        19:0   POWER          0     Leakage power
ALLOC_STATUS      5:0    RATIO          0     Allocated ratio
================= ====== ============== ===== ================================

Units not yet built
-------------------

Until a unit is built, its RW registers are storage as above, its RO
registers read zero, and its status bits are never set. The README lists the
units not yet built.

Shadow Groups
=============

The V/F group (VF_SHADOW and VF_CFG_SHADOW), the weights and the limit group
are shadowed. Software writes a group's shadow registers and then writes one
to its COMMIT bit. The bit then reads one (pending). The group is copied to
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
(entry r+1 at or above entry r for every r), ``CODE[RATIO_MIN] + GUARD``
must not exceed ``VMAX``, and VMAX must not exceed the reset VMAX (240),
which is the highest code the block ever requests. A failing table is refused: COMMIT.VF stays zero,
STATUS.VF_TABLE_ERR is set, and the write completes without PSLVERR.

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

THROTTLE_STATUS.CAUSE names the first source, in the order droop, current,
thermal, cap, that is active. Droop is active while either level's state is
set, and another source while its request is non-zero. The cause is zero when
no source is active. CAUSE and LEVEL are the values for the outputs of the
same cycle.

Counters and flags
------------------

DROOP_COUNT1 and DROOP_COUNT2 count the samples at which a level's state
becomes set. RES_DROOP, RES_CURRENT, RES_THERMAL and RES_CAP count the cycles
in which the source is the CAUSE. Every counter saturates at 2^32 - 1, and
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
starts at an interval whose INTERVAL_COUNT is a multiple of ``2^WINDOW``.
WINDOW is read at every interval start, so a change ends the running window
at the next aligned start. The values CODE shows in the first three cycles
after reset are left out. Until the first window completes WINMIN reads 63.
L1_TRIP and L2_TRIP show the levels' states.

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
acknowledged state is updated when the acknowledge rises.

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
   target only when the target is legal at the acknowledged rail code and no
   rail request at a lower code is outstanding.

Timeouts and faults
-------------------

A rail request not acknowledged within REG_TIMEOUT cycles of its rise sets
STATUS.REG_FAULT once. The timeout is reached when the request has been up
without an acknowledge for REG_TIMEOUT consecutive cycles, and an acknowledge
seen in the last of them is in time. Timeouts also apply to the handshakes of
the resynchronization after reset. While REG_FAULT is set, no rail request and no ratio
increase is issued, and decreases are still requested. The outstanding request
stays up, and a late acknowledge updates the acknowledged code. Software
clears the fault by writing one to STATUS.REG_FAULT.

A ratio request not acknowledged within CLK_TIMEOUT cycles sets
STATUS.CLK_FAULT and the core's DVFS_STATUS.TIMED_OUT. TIMED_OUT clears when
the acknowledge arrives. While any core is TIMED_OUT, the rail is not lowered.

A handshake is outstanding while its request or its acknowledge is high.
Decisions pause for eight cycles after BOOT_DONE is set and after an adoption
starts and ends, while the table-derived registers settle. A new target
reaches the ratio rules two cycles after it is written and the rail target
four cycles after. The rail is lowered only to a code that also covers every
core's present target.

Table adoption
--------------

A committed V/F group is adopted at the first control-period boundary at which
BOOT_DONE is set and no handshake is outstanding. For each core, let
``need(r)`` be the larger of the old and the new ``CODE[r] + GUARD``, and let
the cap be the highest ratio at or below the core's acknowledged ratio whose
need is at most the lower of the two VMAX values (zero when none is). While
RAIL_STATUS.ADOPTING is set, each core is lowered to its cap where needed, no
ratio rises, the rail is raised under the old table to the largest need of
the cores' caps, and the rail is never lowered. When every core is at or
below its cap, every handshake is idle and the acknowledged rail covers every
need, the new group becomes active, COMMIT.VF clears and ADOPTING clears.
While ADOPTING is set, DVFS_STATUS.TARGET shows the capped target and
RAIL_STATUS.TARGET_CODE the adoption need, and a regulator fault stalls the
adoption. Where no ratio fits both tables under the lower VMAX, the cap is
ratio 0 and the rail is raised to ratio 0's need, which can exceed that VMAX. The normal rules then
apply with the new group.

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

Interval and Control Paths
==========================

These units are not yet built. The rules below bind them.

Snapshots
---------

At cycle 0 of each interval ``snap_req_o`` rises for every core with no
snapshot outstanding. A core answers with 24 beats in event order over
``snap_valid_i`` and ``snap_ready_o`` and marks the 24th with
``snap_last_i``. Core wrappers hold all 24 counts before the first beat, so a
snapshot has no stall of more than a few cycles. A snapshot whose first beat
does not come within FIRST_BEAT_TIMEOUT cycles, whose stall cycles in total
exceed STALL_LIMIT, or that is not complete at the drain deadline is stale.
Its remaining beats are accepted and discarded up to the beat marked last. A
beat marked last that is not the 24th, or a 24th beat not marked last, makes
the snapshot stale and restarts the framing after the marked beat. The drain
order rotates by one core every interval, so a stale core is not always the
same one.

Allocation
----------

The allocator costs each core's ratio at trial rail codes. It searches the
rail codes, costs each trial at its own voltage, caps ratios at what the trial
code allows, and keeps the highest code whose resulting ratios still need it.
The granted cost sum never exceeds the package budget.
