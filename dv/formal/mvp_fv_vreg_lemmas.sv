// ============================================================================
// mvp_fv_vreg_lemmas.sv : core regulator invariants, bound into the unit
// ============================================================================

// Bound into mvp_dvfs_vreg, whose handshake counts and code lookups it reads
// by upward name. The sequencer reaches the unit through a generate block
// with a twin of the same name, and the simulator resolves no name past it,
// so these invariants sit inside the unit.
module mvp_fv_vreg_lemmas
  import mvp_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2
) (
    input logic      clk_i,
    input logic      rst_ni,
    input vf_group_t vf_active_i,
    input vf_group_t vf_shadow_i,
    input logic      adopting_i,
    input logic      boot_safe_i,
    input logic      boot_final_i
);

  typedef logic [VcodeW:0] need_t;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_lemma
    logic   [1:0] boot;
    vcode_t       ack;
    logic         pending;
    vcode_t       lookup_code;
    ratio_t       lookup_ratio;
    logic         lookup_fresh;
    need_t        lookup_active;
    need_t        lookup_shadow;
    need_t        expected;

    vcode_t       request;
    vcode_t       high;

    assign boot         = g_core[core].boot_q;
    assign ack          = g_core[core].ack_q;
    assign pending      = g_core[core].pending_q;
    assign request      = g_core[core].request_q;
    assign high         = g_core[core].high_q;
    assign lookup_code  = u_codes.code_q[core];
    assign lookup_ratio = u_codes.ratio_q[core];
    assign lookup_fresh = u_codes.fresh_q[core];

    // Boot handshake counts: none past two, one only inside a boot step,
    // the first one moves the code off its reset value and the last leaves
    // the handshake idle
    a_boot_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        boot <= 2'd2 && (boot_safe_i || boot_final_i || boot != 2'd1)
        && (!boot_safe_i || ((boot == '0) == (ack == BootVcode)))
        && (!boot_final_i || ((boot == '0) == (ack == ResyncCoreVcode)))
        && (!(boot_safe_i || boot_final_i) || boot != 2'd2 || !pending));

    // The kept higher code is the higher of the acknowledged and the
    // requested code while a request is out, and the acknowledged code else
    a_high_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        high == ((pending && (request > ack)) ? request : ack));

    // A fresh code target is the need of the ratio it was looked up for,
    // under both groups while adopting, saturated at the top code
    assign lookup_active = need_t'(vf_active_i.codes[lookup_ratio]) + need_t'(vf_active_i.guard);
    assign lookup_shadow = need_t'(vf_shadow_i.codes[lookup_ratio]) + need_t'(vf_shadow_i.guard);
    assign expected = (adopting_i && (lookup_shadow > lookup_active)) ? lookup_shadow :
        lookup_active;

    a_code_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lookup_fresh || lookup_code == (expected[VcodeW] ? 8'hFF : expected[VcodeW-1:0]));
  end

endmodule

bind mvp_dvfs_vreg mvp_fv_vreg_lemmas #(
    .NUM_CORES(NUM_CORES)
) u_fv_lemmas (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .vf_active_i (vf_active_i),
    .vf_shadow_i (vf_shadow_i),
    .adopting_i  (adopting_i),
    .boot_safe_i (boot_safe_i),
    .boot_final_i(boot_final_i)
);
