# ============================================================================
# M25.eqy : estimator sequence state codes for the M25 proof
# ============================================================================

# Gold code, then gate code
# The unused code of each side is mapped to the other, because both decode as
# busy without a factor or power slot. An unmapped code would be a free value
# on every cycle and defeat the induction.
[recode mvp_power_est seq_q]
00 00
01 01
10 11
11 10

# Both state registers and every decode of them land in one partition, so the
# mapping is proved by induction and not taken on trust
[partition mvp_power_est]
sticky seq_q
name seq_fsm seq_q

# One partition per net rather than per bit, which runs about six times faster
[collect mvp_power_est]
join *

# The sat strategy finds no initial state once the gate side of a partition
# holds a flop, so its base case passes unchecked. The sequence partition is
# pinned to sby, whose base case starts with the gold flops unknown until reset.
[strategy seq_fsm]
use sby
depth 4
pin mvp_power_est.seq_fsm
noapply *
