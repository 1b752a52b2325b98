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

endpackage
