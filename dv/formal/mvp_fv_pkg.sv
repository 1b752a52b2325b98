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

  function automatic need_t code_need(vf_group_t group, ratio_t ratio_code);
    return need_t'(group.codes[ratio_code]) + need_t'(group.guard);
  endfunction

  // A group the register file can hold as active
  function automatic logic group_legal(vf_group_t group);
    return vf_rising(group.codes) && code_need(group, group.ratio_min) <= need_t'(group.vmax)
        && code_need(group, '0) <= need_t'(group.vmax) && group.vmax <= VmaxReset;
  endfunction

  // Commit check of the shadow against the active group
  function automatic logic commit_ok(vf_group_t shadow, vf_group_t active);
    logic  ok;
    need_t zero_need;
    need_t zero_limit;

    ok = vf_rising(shadow.codes);
    ok &= code_need(shadow, shadow.ratio_min) <= need_t'(shadow.vmax);
    ok &= shadow.vmax <= VmaxReset;

    zero_need  = code_need(active, '0) > code_need(shadow, '0)
        ? code_need(active, '0) : code_need(shadow, '0);
    zero_limit = active.vmax < shadow.vmax ? need_t'(active.vmax) : need_t'(shadow.vmax);
    ok &= zero_need <= zero_limit;
    return ok;
  endfunction

  // Consequence of a non-decreasing table for one pair of ratios
  function automatic logic rising_pair(vf_table_t codes, ratio_t low, ratio_t high);
    return low > high || codes[low] <= codes[high];
  endfunction

  // ==========================================================================
  // V/F groups with per-core rails
  // ==========================================================================
  // Core code and headroom sums are nine bits, so they never wrap
  function automatic need_t rail_need(vf_group_t group, ratio_t ratio_code);
    return code_need(group, ratio_code) + need_t'(group.headroom);
  endfunction

  // A group the register file can hold as active with per-core rails
  function automatic logic rails_group_legal(vf_group_t group);
    return vf_rising(group.codes) && rail_need(group, group.ratio_min) <= need_t'(group.vmax)
        && rail_need(group, '0) <= need_t'(group.vmax) && group.vmax <= VmaxReset
        && group.headroom <= group.vmax
        && group.vmax - group.headroom <= ResyncCoreVcode;
  endfunction

  // Commit check with per-core rails
  function automatic logic rails_commit_ok(vf_group_t shadow, vf_group_t active);
    logic              ok;
    logic [VcodeW+1:0] zero_need;
    logic [VcodeW+1:0] zero_limit;

    ok = vf_rising(shadow.codes);
    ok &= rail_need(shadow, shadow.ratio_min) <= need_t'(shadow.vmax);
    ok &= shadow.vmax <= VmaxReset;
    ok &= shadow.headroom <= shadow.vmax;
    ok &= shadow.vmax - shadow.headroom <= ResyncCoreVcode;

    // An adoption applies the higher need and the larger HEADROOM at once
    zero_need  = code_need(active, '0) > code_need(shadow, '0)
        ? (VcodeW+2)'(code_need(active, '0)) : (VcodeW+2)'(code_need(shadow, '0));
    zero_need += active.headroom > shadow.headroom
        ? (VcodeW+2)'(active.headroom) : (VcodeW+2)'(shadow.headroom);
    zero_limit = active.vmax < shadow.vmax ? (VcodeW+2)'(active.vmax) : (VcodeW+2)'(shadow.vmax);
    ok &= zero_need <= zero_limit;
    return ok;
  endfunction

endpackage
