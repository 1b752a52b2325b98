// ============================================================================
// mvp_fv_pkg.sv : reference functions shared by the proof wrappers
// ============================================================================

package mvp_fv_pkg;
  import mvp_pkg::*;

  // A sample trips a level when the corrected bit at its trip position is zero
  function automatic logic droop_trips(sensor_code_t raw, droop_code_t level,
                                       logic [5:0] offset);
    logic        [SensorW+1:0] padded;
    logic        [SensorW-1:0] corrected;
    logic signed [        7:0] position;

    // Bubble correction
    padded = {1'b0, raw, 1'b1};
    for (int bit_index = 0; bit_index < SensorW; bit_index++) begin
      corrected[bit_index] = (padded[bit_index] & padded[bit_index+1])
          | (padded[bit_index+1] & padded[bit_index+2])
          | (padded[bit_index] & padded[bit_index+2]);
    end

    // Trip position, saturated at 62
    position = $signed({2'b00, level}) - $signed({{2{offset[5]}}, offset}) - 8'sd1;
    if (position > 8'sd62) begin
      position = 8'sd62;
    end
    return position >= 8'sd0 && !corrected[position[5:0]];
  endfunction

  // ==========================================================================
  // V/F groups
  // ==========================================================================
  typedef logic [VcodeW:0] need_t;

  // A table code, GUARD and HEADROOM add up to at most 765, so rail needs
  // take two bits over a code and never wrap
  localparam int unsigned RailNeedW = VcodeW + 2;
  typedef logic [RailNeedW-1:0] rail_need_t;

  function automatic need_t code_need(vf_group_t group, ratio_t ratio_code);
    return need_t'(group.codes[ratio_code]) + need_t'(group.guard);
  endfunction

  function automatic rail_need_t rail_need(vf_group_t group, ratio_t ratio_code);
    return rail_need_t'(code_need(group, ratio_code)) + rail_need_t'(group.headroom);
  endfunction

  // Commit check of the shadow against the active group. HEADROOM is zero
  // without per-core rails, which leaves the checks of release 1.0.
  function automatic logic commit_ok(vf_group_t shadow, vf_group_t active,
                                     logic core_rail_en = 1'b0);
    logic       ok;
    rail_need_t zero_need;
    rail_need_t zero_limit;

    // Shadow alone
    ok = vf_rising(shadow.codes);
    ok &= rail_need(shadow, shadow.ratio_min) <= rail_need_t'(shadow.vmax);
    ok &= shadow.vmax <= VmaxReset;

    // Ratio 0 of both groups, as an adoption applies the higher need and the
    // larger HEADROOM at once
    zero_need = code_need(active, '0) > code_need(shadow, '0)
        ? rail_need_t'(code_need(active, '0)) : rail_need_t'(code_need(shadow, '0));
    zero_need += active.headroom > shadow.headroom
        ? rail_need_t'(active.headroom) : rail_need_t'(shadow.headroom);
    zero_limit = active.vmax < shadow.vmax ? rail_need_t'(active.vmax) : rail_need_t'(shadow.vmax);
    ok &= zero_need <= zero_limit;

    // Resynchronization core code
    if (core_rail_en) begin
      ok &= shadow.headroom <= shadow.vmax;
      ok &= rail_need_t'(shadow.vmax)
          <= rail_need_t'(ResyncCoreVcode) + rail_need_t'(shadow.headroom);
    end
    return ok;
  endfunction

  // A group the register file can hold as active: the reset group passes,
  // and a group that passes against the active group also passes against
  // itself
  function automatic logic group_legal(vf_group_t group, logic core_rail_en = 1'b0);
    return commit_ok(group, group, core_rail_en);
  endfunction

  // Consequence of a non-decreasing table for one pair of ratios
  function automatic logic rising_pair(vf_table_t codes, ratio_t low, ratio_t high);
    return low > high || codes[low] <= codes[high];
  endfunction

endpackage
