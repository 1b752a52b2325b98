# ============================================================================
# elab.tcl : Yosys elaboration checks
# ============================================================================
# Environment: MVP_ROOT, ELAB_TOP, ELAB_PARAMS (-GNAME=VALUE list).
# Every check logs one "elab-check:" line, and the Makefile recipe fails unless
# all of them and the closing "elab-pass:" line are in the log.

yosys -import

proc note {msg} {
  puts $msg
  log "$msg\n"
}

proc fail {msg} {
  note "elab-fail: $msg"
  error $msg
}

proc selected {pattern} {
  return [tee -q -s result.string select -list {*}$pattern]
}

set top    $::env(ELAB_TOP)
set params $::env(ELAB_PARAMS)

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
# SYNTHESIS removes the assertion macros. The hierarchy is kept so that every
# latch can be traced to the module that holds it.
read_slang -D SYNTHESIS --keep-hierarchy --top $top {*}$params \
  -f $::env(MVP_ROOT)/rtl/mvp_pcu.f
hierarchy -check -top $top
yosys proc

# ----------------------------------------------------------------------------
# Latches
# ----------------------------------------------------------------------------
# The behavioural model of mvp_clock_gate holds the enable in a latch while
# the clock is low, as the integrated clock-gate cell does. That latch is the
# only one intended. Each instance must hold exactly one, and no other module
# may hold any.
set gate_latches 0
foreach module [tee -q -s result.string select -list-mod t:\$*latch* t:\$sr t:\$_SR_* %u %u %m] {
  set latches [selected [list $module/t:\$*latch* $module/t:\$sr $module/t:\$_SR_* %u %u]]
  set count   [llength $latches]
  if {![string match {mvp_clock_gate} $module] && ![string match {mvp_clock_gate$*} $module]} {
    fail "latch in $module: $latches"
  }
  if {$count != 1} {
    fail "$module holds $count latches, expected 1"
  }
  incr gate_latches
}
note "elab-check: latches ok ($gate_latches, each in mvp_clock_gate)"

# ----------------------------------------------------------------------------
# Undriven nets
# ----------------------------------------------------------------------------
# read_slang drives a variable that is never assigned with a constant X, which
# check does not report. It does the same for a register bit that is assigned
# only in the reset branch. Every X constant is turned into a cell before the
# clean-up can fold it away, and any named net that such a cell drives is
# reported as undriven. X constants that only feed logic, as the untaken
# paths of function returns do, are counted but allowed.
setundef -anyseq
flatten
opt_clean
set undriven {}
foreach wire [selected {t:$anyseq %co:+[Y]}] {
  if {![string match {*/$*} $wire]} {
    lappend undriven $wire
  }
}
note "elab-info: [llength [selected {t:$anyseq}]] X constants in all, [llength $undriven] on named nets"
if {[llength $undriven] > 0} {
  fail "never assigned, or assigned only under reset: $undriven"
}
note "elab-check: no X-driven nets"

# ----------------------------------------------------------------------------
# Undriven, multiply driven and looped nets
# ----------------------------------------------------------------------------
# check -assert stops with an error on any problem it reports.
if {[catch {check -assert}]} {
  fail "check reported undriven, multiply driven or looped nets (warnings above)"
}
note "elab-check: check -assert clean"

if {[catch {scc -expect 0}]} {
  fail "combinational loop (an always_comb that does not assign on every path also ends up here)"
}
note "elab-check: no combinational loops"

note "elab-pass: $top $params"
