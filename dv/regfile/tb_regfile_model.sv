// ============================================================================
// tb_regfile_model.sv : register map reference model for tb_regfile
// ============================================================================

package tb_regfile_model_pkg;
  import mvp_pkg::*;

  // ==========================================================================
  // Register map of the datasheet, written out independently of the RTL
  // ==========================================================================
  localparam int unsigned Words = 1024;
  localparam int unsigned Cores = 16;

  localparam int unsigned AId = 'h000;
  localparam int unsigned ACtrl = 'h004;
  localparam int unsigned ACommit = 'h008;
  localparam int unsigned APeriod = 'h00C;
  localparam int unsigned AStatus = 'h010;
  localparam int unsigned AIrqEn = 'h014;
  localparam int unsigned AClear = 'h018;
  localparam int unsigned ATime = 'h01C;
  localparam int unsigned ADvfsTimeout = 'h020;
  localparam int unsigned ARailStatus = 'h024;
  localparam int unsigned AThrottleCfg = 'h028;
  localparam int unsigned ATelemCfg = 'h02C;
  localparam int unsigned AThermalCfg = 'h030;
  localparam int unsigned ALeakL0 = 'h034;
  localparam int unsigned ALeakCoef = 'h038;
  localparam int unsigned ALeakRef = 'h03C;
  localparam int unsigned AWindowCfg = 'h040;
  localparam int unsigned AVregTimeout = 'h044;
  localparam int unsigned AVregFault = 'h048;
  localparam int unsigned APkgPower = 'h080;
  localparam int unsigned APkgCurrent = 'h084;
  localparam int unsigned AShortAvg = 'h088;
  localparam int unsigned ALongAvg = 'h08C;
  localparam int unsigned AEnergyLo = 'h090;
  localparam int unsigned AEnergyHi = 'h094;
  localparam int unsigned ABudget = 'h098;
  localparam int unsigned AGrantedSum = 'h09C;
  localparam int unsigned AMinFeasible = 'h0A0;
  localparam int unsigned ACapStatus = 'h0A4;
  localparam int unsigned AMaxTemp = 'h0A8;
  localparam int unsigned AIntervalStatus = 'h0AC;
  localparam int unsigned ALimShadow = 'h100;
  localparam int unsigned ALimActive = 'h140;
  localparam int unsigned AVfShadow = 'h200;
  localparam int unsigned AVfCfgShadow = 'h240;
  localparam int unsigned AVfActive = 'h280;
  localparam int unsigned AVfCfgActive = 'h2C0;
  localparam int unsigned AWeightShadow = 'h300;
  localparam int unsigned AWeightActive = 'h380;
  localparam int unsigned ACoreBase = 'h800;
  localparam int unsigned ACoreStride = 'h80;

  localparam int unsigned ODroopCfg = 'h00;
  localparam int unsigned ODroopCal = 'h04;
  localparam int unsigned OCoreReq = 'h08;
  localparam int unsigned OSensorStatus = 'h10;
  localparam int unsigned OSensorFlags = 'h14;
  localparam int unsigned ODvfsStatus = 'h18;
  localparam int unsigned OThrottleStatus = 'h1C;
  localparam int unsigned ODroopCount1 = 'h20;
  localparam int unsigned ODroopCount2 = 'h24;
  localparam int unsigned OResDroop = 'h28;
  localparam int unsigned OResCurrent = 'h2C;
  localparam int unsigned OResThermal = 'h30;
  localparam int unsigned OResCap = 'h34;
  localparam int unsigned OTempStatus = 'h38;
  localparam int unsigned OSnapStatus = 'h3C;
  localparam int unsigned OActSumLo = 'h40;
  localparam int unsigned OActSumHi = 'h44;
  localparam int unsigned ODynPower = 'h48;
  localparam int unsigned OLeakPower = 'h4C;
  localparam int unsigned OAllocStatus = 'h50;
  localparam int unsigned OVregStatus = 'h54;
  localparam int unsigned OCurrent = 'h58;

  localparam int unsigned GVf = 0;
  localparam int unsigned GWeights = 1;
  localparam int unsigned GLimits = 2;

  typedef enum int {
    KNone,
    KRo,
    KRw,
    KW1c,
    KW1s,
    KWo
  } kind_e;

  function automatic int unsigned core_addr(int unsigned core, int unsigned offset);
    return ACoreBase + ACoreStride * core + offset;
  endfunction

  // Field masks of the per-core read-only registers
  function automatic logic [31:0] core_ro_mask(int unsigned offset);
    case (offset)
      OSensorStatus: return 32'h0003_3F3F;
      ODvfsStatus: return 32'h033F_3F3F;
      OThrottleStatus: return 32'h0000_0177;
      ODroopCount1, ODroopCount2, OResDroop, OResCurrent, OResThermal, OResCap: return '1;
      OTempStatus: return 32'hFF03_0FFF;
      OSnapStatus: return 32'h0000_FF01;
      OActSumLo: return '1;
      OActSumHi: return 32'h1;
      ODynPower, OLeakPower: return 32'h000F_FFFF;
      OAllocStatus: return 32'h3F;
      OVregStatus: return 32'h03FF_FFFF;
      OCurrent: return 32'h000F_FFFF;
      default: return '0;
    endcase
  endfunction

  // Field masks of the global read-only inputs
  function automatic logic [31:0] glob_ro_mask(int unsigned addr);
    case (addr)
      ARailStatus: return 32'h07FF_FFFF;
      APkgPower, APkgCurrent, AShortAvg, ALongAvg, ABudget, AGrantedSum, AMinFeasible:
      return 32'h000F_FFFF;
      ACapStatus: return 32'h0000_0137;
      AMaxTemp: return 32'h0000_0FFF;
      AIntervalStatus: return 32'h0000_03FF;
      default: return '0;
    endcase
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class regfile_model #(
      int unsigned NumCores = 16,
      bit CurrentEn = 1'b1,
      bit ResidencyEn = 1'b1,
      bit RailEn = 1'b1
  );
    kind_e kind[Words];
    logic [31:0] wmask[Words];
    logic [31:0] mval[Words];
    bit removed[Words];
    int grp[Words];
    bit active_word[Words];
    bit pending[3];
    logic [31:0] status;
    logic [1:0] flags[Cores];
    logic [31:0] energy_hi;
    logic [31:0] vreg_fault;
    bit exp_clear_droop;
    bit exp_clear_res;
    int errors;
    int checks;

    function new();
      errors = 0;
      checks = 0;
      reset();
    endfunction

    function void chk(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        $display("[%0t] ERROR: %s", $time, what);
      end
    endfunction

    // CORE_FAULT is bit 11 and CURRENT bit 9
    function logic [31:0] status_bits();
      logic [31:0] bits;
      bits = 32'h7FF;
      if (!CurrentEn) bits[9] = 1'b0;
      if (RailEn) bits[11] = 1'b1;
      return bits;
    endfunction

    function logic [31:0] core_bits();
      return 32'((64'd1 << NumCores) - 1);
    endfunction

    function void def(int unsigned addr, kind_e k, logic [31:0] mask, logic [31:0] rst, bit rem,
                      int group);
      kind[addr/4] = k;
      wmask[addr/4] = mask;
      mval[addr/4] = rem ? '0 : rst;
      removed[addr/4] = rem;
      grp[addr/4] = group;
    endfunction

    function logic [7:0] vf_reset_code(int unsigned r);
      return 8'(100 + 2 * r);
    endfunction

    function void reset();
      logic [31:0] lim_mask [12];
      logic [31:0] lim_reset[12];
      for (int w = 0; w < int'(Words); w++) begin
        kind[w] = KNone;
        wmask[w] = '0;
        mval[w] = '0;
        removed[w] = 0;
        grp[w] = -1;
        active_word[w] = 0;
      end
      def(AId, KRo, '0, '0, 0, -1);
      def(ACtrl, KRw, 32'h3, 32'h0, 0, -1);
      def(ACommit, KW1s, 32'h7, 32'h0, 0, -1);
      def(APeriod, KRw, 32'hFF, 32'h07, 0, -1);
      def(AStatus, KW1c, status_bits(), 32'h0, 0, -1);
      def(AIrqEn, KRw, status_bits(), 32'h0, 0, -1);
      def(AClear, KWo, 32'h3, 32'h0, 0, -1);
      def(ATime, KRo, '0, '0, 0, -1);
      def(ADvfsTimeout, KRw, 32'hFFFF_FFFF, 32'h0400_2000, 0, -1);
      def(ARailStatus, KRo, '0, '0, 0, -1);
      // CURRENT_LEVEL is a removed field without the current limit
      def(AThrottleCfg, KRw, CurrentEn ? 32'h7FF : 32'hFF, CurrentEn ? 32'h410 : 32'h10, 0, -1);
      def(ATelemCfg, KRw, 32'h0007_3F3F, 32'h0002_0830, 0, -1);
      def(AThermalCfg, KRw, 32'h0F07_FFFF, 32'h0204_9B8C, 0, -1);
      def(ALeakL0, KRw, 32'h000F_FFFF, 32'h0000_0200, 0, -1);
      def(ALeakCoef, KRw, 32'hFFFF_FFFF, 32'h0, 0, -1);
      def(ALeakRef, KRw, 32'h0000_FFFF, 32'h0000_B441, 0, -1);
      def(AWindowCfg, KRw, 32'hFFFF_1F1F, 32'h0100_0E08, 0, -1);
      def(AVregTimeout, KRw, 32'h0000_FFFF, 32'h0000_2000, !RailEn, -1);
      def(AVregFault, KW1c, core_bits(), 32'h0, !RailEn, -1);
      def(APkgPower, KRo, '0, '0, 0, -1);
      // Package current stays with per-core rails
      def(APkgCurrent, KRo, '0, '0, !(CurrentEn || RailEn), -1);
      def(AShortAvg, KRo, '0, '0, 0, -1);
      def(ALongAvg, KRo, '0, '0, 0, -1);
      def(AEnergyLo, KRo, '0, '0, 0, -1);
      def(AEnergyHi, KRo, '0, '0, 0, -1);
      def(ABudget, KRo, '0, '0, 0, -1);
      def(AGrantedSum, KRo, '0, '0, 0, -1);
      def(AMinFeasible, KRo, '0, '0, 0, -1);
      def(ACapStatus, KRo, '0, '0, 0, -1);
      def(AMaxTemp, KRo, '0, '0, 0, -1);
      def(AIntervalStatus, KRo, '0, '0, 0, -1);

      lim_mask = '{
          32'hFFFFF,
          32'hFFFFF,
          32'hFF,
          32'hFFFFF,
          32'hFFFFF,
          32'hFFFFF,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'hFFFFF,
          32'hFFFFF,
          32'hFF
      };
      lim_reset = '{
          32'h0C800,
          32'h0AF00,
          32'h87,
          32'h19000,
          32'h00A00,
          32'h19000,
          32'h1F00_0000,
          32'h1F00_0000,
          32'h4000_8000,
          32'h00100,
          32'h00100,
          32'h02
      };
      for (int i = 0; i < 12; i++) begin
        bit rem;
        rem = !CurrentEn && (i == 3 || i == 4);
        def(ALimShadow + 4 * i, KRw, lim_mask[i], lim_reset[i], rem, GLimits);
        def(ALimActive + 4 * i, KRo, lim_mask[i], lim_reset[i], rem, GLimits);
        active_word[(ALimActive+4*i)/4] = 1;
      end
      for (int i = 0; i < 16; i++) begin
        logic [31:0] word;
        word = {
          vf_reset_code(4 * i + 3),
          vf_reset_code(4 * i + 2),
          vf_reset_code(4 * i + 1),
          vf_reset_code(4 * i)
        };
        def(AVfShadow + 4 * i, KRw, '1, word, 0, GVf);
        def(AVfActive + 4 * i, KRo, '1, word, 0, GVf);
        active_word[(AVfActive+4*i)/4] = 1;
      end
      // HEADROOM in 31:24 is a field of per-core rails
      def(AVfCfgShadow, KRw, RailEn ? 32'hFF3F_FFFF : 32'h003F_FFFF,
          RailEn ? 32'h0808_F004 : 32'h0008_F004, 0, GVf);
      def(AVfCfgActive, KRo, RailEn ? 32'hFF3F_FFFF : 32'h003F_FFFF,
          RailEn ? 32'h0808_F004 : 32'h0008_F004, 0, GVf);
      active_word[AVfCfgActive/4] = 1;
      for (int e = 0; e < 24; e++) begin
        def(AWeightShadow + 4 * e, KRw, 32'hFFF, 32'h1, 0, GWeights);
        def(AWeightActive + 4 * e, KRo, 32'hFFF, 32'h1, 0, GWeights);
        active_word[(AWeightActive+4*e)/4] = 1;
      end

      for (int c = 0; c < int'(NumCores); c++) begin
        def(core_addr(c, ODroopCfg), KRw, 32'hC73F_3F3F, 32'h0, 0, -1);
        def(core_addr(c, ODroopCal), KRw, 32'h00FF_073F, 32'h0, 0, -1);
        def(core_addr(c, OCoreReq), KRw, 32'h00FF_3F3F, 32'h0001_0808, 0, -1);
        def(core_addr(c, OSensorFlags), KW1c, 32'h3, 32'h0, 0, -1);
        for (int w = 0; w < 32; w++) begin
          int unsigned offset;
          bit rem;
          offset = 4 * w;
          rem = 0;
          if (offset == OResDroop || offset == OResThermal || offset == OResCap) rem = !ResidencyEn;
          if (offset == OResCurrent) rem = !(ResidencyEn && CurrentEn);
          if (offset == OVregStatus || offset == OCurrent) rem = !RailEn;
          if (core_ro_mask(offset) != 0) begin
            def(core_addr(c, offset), KRo, core_ro_mask(offset), '0, rem, -1);
          end
        end
      end

      foreach (pending[g]) pending[g] = 0;
      status = '0;
      foreach (flags[c]) flags[c] = '0;
      energy_hi = '0;
      vreg_fault = '0;
      exp_clear_droop = 0;
      exp_clear_res = 0;
    endfunction

    function logic [7:0] vf_code(int unsigned base, int unsigned r);
      logic [31:0] word;
      word = mval[(base+4*(r/4))/4];
      return word[8*(r%4)+:8];
    endfunction

    // HEADROOM reads zero without per-core rails, so the sums below are
    // those of the shared rail there
    function bit vf_ok();
      int unsigned guard;
      int unsigned vmax;
      int unsigned rmin;
      int unsigned headroom;
      for (int r = 0; r < 63; r++) begin
        if (vf_code(AVfShadow, r + 1) < vf_code(AVfShadow, r)) return 0;
      end
      guard = 32'(mval[AVfCfgShadow/4][7:0]);
      vmax = 32'(mval[AVfCfgShadow/4][15:8]);
      rmin = 32'(mval[AVfCfgShadow/4][21:16]);
      headroom = 32'(mval[AVfCfgShadow/4][31:24]);
      if (vmax > 240) return 0;
      if (32'(vf_code(AVfShadow, rmin)) + guard + headroom > vmax) return 0;
      if (RailEn && headroom > vmax) return 0;
      if (RailEn && int'(vmax) - int'(headroom) > 240 - 8) return 0;
      return vf_pair_ok();
    endfunction

    // Ratio 0 of both groups under the lower of the two VMAX values
    function bit vf_pair_ok();
      int unsigned need_active;
      int unsigned need_shadow;
      int unsigned vmax_active;
      int unsigned vmax_shadow;
      int unsigned headroom;
      headroom = (mval[AVfCfgActive/4][31:24] > mval[AVfCfgShadow/4][31:24]) ?
          32'(mval[AVfCfgActive/4][31:24]) : 32'(mval[AVfCfgShadow/4][31:24]);
      need_active = 32'(vf_code(AVfActive, 0)) + 32'(mval[AVfCfgActive/4][7:0]) + headroom;
      need_shadow = 32'(vf_code(AVfShadow, 0)) + 32'(mval[AVfCfgShadow/4][7:0]) + headroom;
      vmax_active = 32'(mval[AVfCfgActive/4][15:8]);
      vmax_shadow = 32'(mval[AVfCfgShadow/4][15:8]);
      if (need_active > vmax_active || need_active > vmax_shadow) return 0;
      if (need_shadow > vmax_active || need_shadow > vmax_shadow) return 0;
      return 1;
    endfunction

    // Expected read; source is the input word behind a read-only register
    function void read(int unsigned addr, logic [31:0] source, output logic [31:0] data,
                       output bit err);
      int unsigned w;
      int unsigned core;
      int unsigned offset;
      w = addr / 4;
      data = '0;
      err = 0;
      if (addr % 4 != 0 || addr >= 4096 || kind[w] == KNone) begin
        err = 1;
        return;
      end
      if (removed[w]) return;
      core   = (addr >= ACoreBase) ? (addr - ACoreBase) / ACoreStride : 0;
      offset = (addr >= ACoreBase) ? (addr - ACoreBase) % ACoreStride : 0;
      case (kind[w])
        KRw:  data = mval[w];
        KW1s: data = {29'b0, pending[GLimits], pending[GWeights], pending[GVf]};
        KW1c: begin
          if (addr == AStatus) data = status;
          else if (addr == AVregFault) data = vreg_fault;
          else data = {30'b0, flags[core]};
        end
        KWo:  data = '0;
        default: begin
          if (active_word[w]) begin
            data = mval[w];
          end else if (addr == AId) begin
            data = {16'h4D56, 4'h2, 1'b0, RailEn, ResidencyEn, CurrentEn, 3'b0, 5'(NumCores)};
          end else if (addr == ATime || addr == AEnergyLo) begin
            data = source;
          end else if (addr == AEnergyHi) begin
            data = energy_hi;
          end else if (addr >= ACoreBase) begin
            data = source & core_ro_mask(offset);
          end else begin
            data = source & glob_ro_mask(addr);
            if (addr == ACapStatus && !CurrentEn) data[8] = 1'b0;
          end
        end
      endcase
    endfunction

    // Applies a write and returns the expected error
    function bit write(int unsigned addr, logic [31:0] data, logic [3:0] strb);
      int unsigned w;
      int unsigned core;
      w = addr / 4;
      exp_clear_droop = 0;
      exp_clear_res = 0;
      if (addr % 4 != 0 || addr >= 4096 || kind[w] == KNone) return 1;
      if (strb != 4'hF) return 1;
      if (removed[w]) return 0;
      core = (addr >= ACoreBase) ? (addr - ACoreBase) / ACoreStride : 0;
      case (kind[w])
        KRo: return 1;
        KRw: begin
          if (mval[ACtrl/4][0]) return 1;
          if (grp[w] >= 0 && pending[grp[w]]) return 1;
          if (addr == ACtrl) begin
            mval[w] = {30'b0, data[1], data[0] | mval[w][0]};
          end else begin
            mval[w] = data & wmask[w];
          end
        end
        KW1s: begin
          if (mval[ACtrl/4][0]) return 1;
          for (int g = 0; g < 3; g++) begin
            if (data[g] && !pending[g]) begin
              if (g == GVf && !vf_ok()) begin
                status[0] = 1'b1;
              end else begin
                pending[g] = 1;
              end
            end
          end
        end
        KW1c: begin
          if (addr == AStatus) status = status & ~data;
          else if (addr == AVregFault) vreg_fault = vreg_fault & ~data;
          else flags[core] = flags[core] & ~data[1:0];
        end
        KWo: begin
          exp_clear_droop = data[0];
          exp_clear_res   = data[1] && ResidencyEn;
        end
        default: ;
      endcase
      return 0;
    endfunction

    function void status_set(logic [31:0] bits);
      status = status | (bits & status_bits());
    endfunction

    function void vreg_fault_set(logic [31:0] bits);
      if (RailEn) vreg_fault = vreg_fault | (bits & core_bits());
    endfunction

    function void copy(int unsigned from, int unsigned to, int unsigned count);
      for (int i = 0; i < int'(count); i++) mval[to/4+i] = mval[from/4+i];
    endfunction

    function void boundary();
      if (pending[GWeights]) begin
        copy(AWeightShadow, AWeightActive, 24);
        pending[GWeights] = 0;
      end
      if (pending[GLimits]) begin
        copy(ALimShadow, ALimActive, 12);
        pending[GLimits] = 0;
      end
    endfunction

    function void adopt();
      copy(AVfShadow, AVfActive, 17);
      pending[GVf] = 0;
    endfunction

    // Struct outputs against the model, field by field from the datasheet
    function void check_outputs(string where, pcu_cfg_t cfg, core_cfg_t [NumCores-1:0] core_cfg,
                                vf_group_t vf_shadow, vf_group_t vf_active, logic vf_pending,
                                weights_t weights, limit_group_t limits, status_t status_out,
                                logic [NumCores-1:0] vreg_fault_out);
      logic [31:0] w;
      bit ok;
      ok = 1;
      w  = mval[ACtrl/4];
      ok &= cfg.lock == w[0] && cfg.auto_mode == w[1];
      ok &= cfg.period_m1 == mval[APeriod/4][7:0];
      w = mval[ADvfsTimeout/4];
      ok &= cfg.reg_timeout == w[15:0] && cfg.clk_timeout == w[31:16];
      ok &= cfg.core_timeout == mval[AVregTimeout/4][15:0];
      ok &= cfg.dwell == mval[AThrottleCfg/4][7:0];
      ok &= cfg.current_level == mval[AThrottleCfg/4][10:8];
      w = mval[ATelemCfg/4];
      ok &= cfg.telem.first_beat_timeout == w[5:0] && cfg.telem.stall_limit == w[13:8] &&
          cfg.telem.temp_filter_shift == w[18:16];
      w = mval[AThermalCfg/4];
      ok &= cfg.thermal.hot == w[7:0] && cfg.thermal.critical == w[15:8] &&
          cfg.thermal.hot_throttle == w[18:16] && cfg.thermal.hot_hyst == w[27:24];
      ok &= cfg.leak.l0 == mval[ALeakL0/4][19:0];
      ok &= cfg.leak.coef_t == mval[ALeakCoef/4][15:0];
      ok &= cfg.leak.coef_v == mval[ALeakCoef/4][31:16];
      ok &= cfg.leak.t0 == mval[ALeakRef/4][7:0] && cfg.leak.v0 == mval[ALeakRef/4][15:8];
      w = mval[AWindowCfg/4];
      ok &= cfg.window.short_shift == w[4:0] && cfg.window.long_shift == w[12:8] &&
          cfg.window.power_scale == w[31:16];
      chk(ok, $sformatf("%s: cfg_o fields", where));

      for (int c = 0; c < int'(NumCores); c++) begin
        ok = 1;
        w  = mval[core_addr(c, ODroopCfg)/4];
        ok &= core_cfg[c].droop.level1 == w[5:0] && core_cfg[c].droop.level2 == w[13:8];
        ok &= core_cfg[c].droop.hyst == w[21:16] && core_cfg[c].droop.throttle == w[26:24];
        ok &= core_cfg[c].droop.l1_en == w[30] && core_cfg[c].droop.l2_en == w[31];
        w = mval[core_addr(c, ODroopCal)/4];
        ok &= core_cfg[c].droop.offset == w[5:0] && core_cfg[c].droop.window == w[10:8] &&
            core_cfg[c].droop.release_time == w[23:16];
        w = mval[core_addr(c, OCoreReq)/4];
        ok &= core_cfg[c].alloc.request == w[5:0] && core_cfg[c].alloc.floor == w[13:8] &&
            core_cfg[c].alloc.weight == w[23:16];
        chk(ok, $sformatf("%s: core_cfg_o[%0d] fields", where, c));
      end

      ok = 1;
      for (int r = 0; r < 64; r++) begin
        ok &= vf_shadow.codes[r] == vf_code(AVfShadow, r);
        ok &= vf_active.codes[r] == vf_code(AVfActive, r);
      end
      w = mval[AVfCfgShadow/4];
      ok &= vf_shadow.guard == w[7:0] && vf_shadow.vmax == w[15:8] &&
          vf_shadow.ratio_min == w[21:16] && vf_shadow.headroom == w[31:24];
      w = mval[AVfCfgActive/4];
      ok &= vf_active.guard == w[7:0] && vf_active.vmax == w[15:8] &&
          vf_active.ratio_min == w[21:16] && vf_active.headroom == w[31:24];
      ok &= vf_pending == pending[GVf];
      chk(ok, $sformatf("%s: V/F group outputs", where));

      ok = 1;
      for (int e = 0; e < 24; e++) ok &= weights[e] == mval[AWeightActive/4+e][11:0];
      chk(ok, $sformatf("%s: weights_o", where));

      ok = 1;
      ok &= limits.short_limit == mval[ALimActive/4+0][19:0];
      ok &= limits.long_limit == mval[ALimActive/4+1][19:0];
      ok &= limits.thermal_limit == mval[ALimActive/4+2][7:0];
      ok &= limits.peak_current == mval[ALimActive/4+3][19:0];
      ok &= limits.current_hyst == mval[ALimActive/4+4][19:0];
      ok &= limits.budget_max == mval[ALimActive/4+5][19:0];
      ok &= {limits.short_gain.kp, limits.short_gain.ki} == mval[ALimActive/4+6];
      ok &= {limits.long_gain.kp, limits.long_gain.ki} == mval[ALimActive/4+7];
      ok &= {limits.thermal_gain.kp, limits.thermal_gain.ki} == mval[ALimActive/4+8];
      ok &= limits.short_margin == mval[ALimActive/4+9][19:0];
      ok &= limits.long_margin == mval[ALimActive/4+10][19:0];
      ok &= limits.thermal_margin == mval[ALimActive/4+11][7:0];
      chk(ok, $sformatf("%s: limits_o", where));

      chk(32'(status_out) == status, $sformatf(
          "%s: status_o %h, expected %h", where, status_out, status));
      chk(32'(vreg_fault_out) == vreg_fault, $sformatf(
          "%s: vreg_fault_o %h, expected %h", where, vreg_fault_out, vreg_fault));
    endfunction
  endclass

endpackage
