// ============================================================================
// mvp_dvfs_pkg.sv : DVFS sequencer internal types
// ============================================================================

package mvp_dvfs_pkg;

  // --------------------------------------------------------------------------
  // Timers and counts
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned TimerW         = 16;
  localparam int unsigned TickCountW     = 8;
  localparam int unsigned BootHandshakes = 2;
  localparam int unsigned BootCountW     = 2;
  // verilog_format: on

  // verilog_format: off
  typedef logic [TimerW-1:0]     timer_t;
  typedef logic [TickCountW-1:0] tick_count_t;
  typedef logic [BootCountW-1:0] boot_count_t;
  // verilog_format: on

  localparam boot_count_t BootCountDone = boot_count_t'(BootHandshakes);

  // A timeout of 128 cycles or more counts ticks of 2^shift cycles, with 64
  // to 128 ticks in the timeout
  localparam int unsigned TicksPerTimeoutW = 6;

  // Stages from the table limits to the rail target: clamped target, goal,
  // highest ratio over the cores and rail target
  localparam int unsigned TargetStages = 4;

  // --------------------------------------------------------------------------
  // Resynchronization
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BootWaitIdle = 3'd0,
    BootRailSafe = 3'd1,
    BootCores    = 3'd2,
    BootRail     = 3'd3,
    BootRun      = 3'd4,
    BootVregSafe = 3'd5,
    BootVregBoot = 3'd6
  } boot_state_e;

endpackage
