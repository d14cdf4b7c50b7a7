// =============================================================================
// nnq_ingest_lane.sv : DC removal, gain and skew for one lane
// =============================================================================

module nnq_ingest_lane
  import nnq_pkg::*;
#(
    parameter nnq_cfg_t CFG = NNQ_CFG_DEFAULT,
    localparam int unsigned S = 2 * CFG.SYMS_PER_CLK
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions' disable iff reads the asynchronous reset
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Raw beat, cycle t, taken only once ready_i is set after the reset release
    input logic                        valid_i,
    input logic                        ready_i,
    input logic [S-1:0][NNQ_ADC_W-1:0] samples_i,

    // Active configuration. The shifts are read one stage and the AGC target
    // two stages ahead of their loop to keep the loop short.
    input logic                   dc_en_i,
    input logic [NNQ_SHIFT_W-1:0] dc_shift_i,
    input logic                   agc_en_i,
    input logic [NNQ_SHIFT_W-1:0] agc_shift_i,
    input logic [ NNQ_GAIN_W-1:0] agc_gain_i,
    input logic [           15:0] agc_target_i,
    input logic [           15:0] los_floor_i,

    // Loss of signal in force, and the beat's own low flag in cycle t + 4
    input  logic los_i,
    output logic low_o,

    // Skew set for stage 3
    input logic [NNQ_SKEW_INT_W-1:0]                 skew_int_i,
    input logic [   NNQ_FD_TAPS-1:0][NNQ_COEF_W-1:0] coef_i,

    // Butterfly input, cycle t + 8
    output logic [S-1:0][NNQ_BFI_W-1:0] samples_o
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  function automatic int unsigned nnq_max(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int SInt = int'(S);
  localparam int unsigned GrowW = $clog2(S);

  localparam int unsigned DcW = 16;
  localparam int unsigned DcFracW = 8;
  localparam int unsigned DcSubW = NNQ_ADC_W + DcFracW + 1;
  localparam int unsigned AdcDcW = NNQ_ADC_W + 1;
  localparam int unsigned RawSumW = NNQ_ADC_W + GrowW;
  localparam int unsigned DcErrW = nnq_max(RawSumW + DcFracW, DcW + GrowW) + 1;
  localparam int unsigned DcShMax = DcErrW - 1;
  localparam int unsigned DcShTop = (DcShMax > (1 << NNQ_SHIFT_W) - 1) ? (1 << NNQ_SHIFT_W) - 1 : DcShMax;
  localparam int unsigned DcAccW = DcErrW + DcShTop + 1;
  localparam int unsigned DcWideW = DcErrW + 1;

  localparam int unsigned AgcW = 20;
  localparam int unsigned AgcFracW = 8;
  localparam int unsigned TargetW = 16;
  localparam int unsigned GainProdW = AdcDcW + NNQ_GAIN_W + 1;
  localparam int unsigned GainFracW = 8;
  localparam int unsigned GainOutW = GainProdW - GainFracW;
  localparam int unsigned SquareW = 2 * NNQ_ADC_W - 1;
  localparam int unsigned PowerW = SquareW + GrowW;
  localparam int unsigned AgcErrW = nnq_max(TargetW + GrowW, PowerW) + 1;
  localparam int unsigned AgcShMax = AgcErrW - 1;
  localparam int unsigned AgcStepW = (AgcErrW < AgcW + 1) ? AgcErrW : AgcW + 1;
  localparam int unsigned AgcSumW = AgcW + 2;
  localparam int unsigned PowerGroup = 4;
  localparam int unsigned PowerParts = (S + PowerGroup - 1) / PowerGroup;
  localparam int unsigned PartW = SquareW + $clog2(PowerGroup);

  localparam int unsigned InPowerW = SquareW + GrowW;
  localparam int unsigned MeanSquareW = 2 * RawSumW;
  localparam int unsigned FloorW = 16 + 2 * GrowW;
  localparam int unsigned SpreadW = nnq_max(nnq_max(InPowerW + GrowW, MeanSquareW), FloorW) + 2;

  localparam int unsigned IntMax = (1 << NNQ_SKEW_INT_W) - 1;
  localparam int unsigned ExtLen = NNQ_HIST_ING + S;
  localparam int unsigned WinLen = S + NNQ_FD_TAPS - 1;
  localparam int unsigned FirProdW = NNQ_COEF_W + NNQ_BFI_W;
  localparam int unsigned FirSumW = FirProdW + $clog2(NNQ_FD_TAPS);
  localparam int unsigned FirFracW = 10;
  localparam int unsigned FirOutW = FirSumW - FirFracW;

  // Shifts past these limits give the same floor, so the adders stay narrow
  localparam logic [NNQ_SHIFT_W-1:0] DcShLimit = NNQ_SHIFT_W'(DcShTop);
  localparam logic [NNQ_SHIFT_W-1:0] AgcShLimit =
      (AgcShMax > (1 << NNQ_SHIFT_W) - 1) ? '1 : NNQ_SHIFT_W'(AgcShMax);

  localparam logic signed [NNQ_BFI_W-1:0] SampleMax = NNQ_BFI_W'((1 << (NNQ_BFI_W - 1)) - 1);
  localparam logic signed [NNQ_BFI_W-1:0] SampleMin = NNQ_BFI_W'(-(1 << (NNQ_BFI_W - 1)));
  localparam logic signed [DcW-1:0] DcMax = DcW'((1 << (DcW - 1)) - 1);
  localparam logic signed [DcW-1:0] DcMin = DcW'(-(1 << (DcW - 1)));

  // A step beyond the accumulator range saturates it just the same
  localparam logic signed [AgcErrW-1:0] AgcStepMax = AgcErrW'((1 << (AgcStepW - 1)) - 1);
  localparam logic signed [AgcErrW-1:0] AgcStepMin = AgcErrW'(-(1 << (AgcStepW - 1)));

  localparam logic signed [GainProdW-1:0] GainRound = GainProdW'(1 << (GainFracW - 1));
  localparam logic signed [FirSumW-1:0] FirRound = FirSumW'(1 << (FirFracW - 1));

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------

  localparam int unsigned LastStage = NNQ_LAT_ING - 1;

  logic [LastStage:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], valid_i && ready_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Raw sample register
  // ---------------------------------------------------------------------------

  logic signed [NNQ_ADC_W-1:0] raw_s1[S];

  always_ff @(posedge clk) begin
    for (int i = 0; i < S; i++) begin
      raw_s1[i] <= signed'(samples_i[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // DC subtraction and raw sum, cycle t + 1
  // ---------------------------------------------------------------------------

  logic signed [    DcW-1:0] dc_est_q;
  logic signed [ DcSubW-1:0] dc_sub   [S];
  logic signed [ AdcDcW-1:0] adc_dc   [S];
  logic signed [RawSumW-1:0] raw_sum;

  // a - ((D + 128) >>> 8) is done as ({a, 127} - D) >>> 8 to keep one adder
  always_comb begin
    for (int i = 0; i < S; i++) begin
      dc_sub[i] = signed'({raw_s1[i][NNQ_ADC_W-1], raw_s1[i], 8'h7F}) - DcSubW'(dc_est_q);
      adc_dc[i] = dc_sub[i][DcSubW-1:DcFracW];
    end
  end

  always_comb begin
    raw_sum = '0;
    for (int i = 0; i < S; i++) begin
      raw_sum += RawSumW'(raw_s1[i]);
    end
  end

  // Input power of the raw beat, in groups
  logic [SquareW-1:0] in_square[S];
  logic [PartW-1:0] in_part[PowerParts];

  always_comb begin
    for (int i = 0; i < S; i++) begin
      in_square[i] = SquareW'(raw_s1[i]) * SquareW'(raw_s1[i]);
    end
    for (int g = 0; g < PowerParts; g++) begin
      in_part[g] = '0;
      for (int j = 0; j < PowerGroup; j++) begin
        if (g * PowerGroup + j < S) begin
          in_part[g] += PartW'(in_square[g*PowerGroup+j]);
        end
      end
    end
  end

  logic signed [ AdcDcW-1:0] adc_dc_s2  [         S];
  logic signed [RawSumW-1:0] raw_sum_s2;
  logic        [  PartW-1:0] in_part_s2 [PowerParts];

  always_ff @(posedge clk) begin
    adc_dc_s2  <= adc_dc;
    raw_sum_s2 <= raw_sum;
    in_part_s2 <= in_part;
  end

  // ---------------------------------------------------------------------------
  // Input spread, cycles t + 2 and t + 3
  // ---------------------------------------------------------------------------

  logic [   InPowerW-1:0] in_power;
  logic [   InPowerW-1:0] in_power_s3;
  logic [MeanSquareW-1:0] mean_square_s3;
  logic [     FloorW-1:0] floor_s3;

  always_comb begin
    in_power = '0;
    for (int g = 0; g < PowerParts; g++) begin
      in_power += InPowerW'(in_part_s2[g]);
    end
  end

  always_ff @(posedge clk) begin
    in_power_s3    <= in_power;
    mean_square_s3 <= MeanSquareW'(raw_sum_s2 * raw_sum_s2);
    floor_s3       <= FloorW'(los_floor_i) * FloorW'(SInt * SInt);
  end

  // S sum(a^2) - (sum a)^2 is S^2 times the beat's variance, so a constant
  // input of any code is low. The three terms meet in one carry-save sum.
  logic signed [SpreadW-1:0] spread_margin;
  logic                      low_s4;

  assign spread_margin = SpreadW'(in_power_s3) * SpreadW'(SInt) - SpreadW'(mean_square_s3)
                       - SpreadW'(floor_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_s4 <= 1'b0;
    end else begin
      low_s4 <= spread_margin[SpreadW-1];
    end
  end

  assign low_o = low_s4;

  // The low flag follows the beat to its gain update
  logic [LastStage:5] low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
    end else begin
      low_q <= {low_q[LastStage-1:5], low_s4};
    end
  end

  // ---------------------------------------------------------------------------
  // Gain multiply, cycle t + 2
  // ---------------------------------------------------------------------------

  logic        [     AgcW-1:0] agc_acc_q;
  logic signed [GainProdW-1:0] gain_prod   [S];
  logic signed [GainProdW-1:0] gain_prod_s3[S];
  logic signed [  RawSumW-1:0] raw_sum_s3;

  always_comb begin
    for (int i = 0; i < S; i++) begin
      gain_prod[i] = GainProdW'(adc_dc_s2[i]) *
                     GainProdW'(signed'({1'b0, agc_acc_q[AgcW-1:AgcFracW]})) + GainRound;
    end
  end

  always_ff @(posedge clk) begin
    gain_prod_s3 <= gain_prod;
    raw_sum_s3   <= raw_sum_s2;
  end

  // ---------------------------------------------------------------------------
  // Gain saturation, cycle t + 3
  // ---------------------------------------------------------------------------

  logic signed [GainOutW-1:0] gain_out[S];
  logic [S-1:0][NNQ_BFI_W-1:0] gained;

  always_comb begin
    for (int i = 0; i < S; i++) begin
      gain_out[i] = gain_prod_s3[i][GainProdW-1:GainFracW];
      if (gain_out[i] > GainOutW'(SampleMax)) begin
        gained[i] = SampleMax;
      end else if (gain_out[i] < GainOutW'(SampleMin)) begin
        gained[i] = SampleMin;
      end else begin
        gained[i] = gain_out[i][NNQ_BFI_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DC drive term, cycle t + 3
  // ---------------------------------------------------------------------------

  logic        [NNQ_SHIFT_W-1:0] dc_lift;
  logic signed [     DcAccW-1:0] dc_drive;

  // The loop sum is scaled by 2^(DcShTop - n), so its result sits at a fixed
  // position and no shift follows the adder.
  always_comb begin
    dc_lift  = DcShLimit - ((dc_shift_i > DcShLimit) ? DcShLimit : dc_shift_i);
    dc_drive = (DcAccW'(raw_sum_s3) <<< DcFracW) <<< dc_lift;
  end

  logic        [             S-1:0][ NNQ_BFI_W-1:0] gained_s4;
  logic signed [        DcAccW-1:0]                 dc_drive_s4;
  logic        [         DcShTop:0]                 dc_lift_sel_s4;
  logic        [NNQ_SKEW_INT_W-1:0]                 offset_s4;
  logic        [   NNQ_FD_TAPS-1:0][NNQ_COEF_W-1:0] coef_s4;

  // The window starts IntMax - I samples above the oldest history sample
  always_ff @(posedge clk) begin
    gained_s4      <= gained;
    dc_drive_s4    <= dc_drive;
    dc_lift_sel_s4 <= (DcShTop + 1)'(1) << dc_lift;
    offset_s4      <= NNQ_SKEW_INT_W'(IntMax) - skew_int_i;
    coef_s4        <= coef_i;
  end

  // ---------------------------------------------------------------------------
  // DC loop, cycle t + 4
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // The bits below DcShTop only carry into the estimate
  logic signed [ DcAccW-1:0] dc_acc;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ DcAccW-1:0] dc_wide_est;
  logic signed [ DcAccW-1:0] dc_lifted;
  logic signed [DcWideW-1:0] dc_wide;
  logic signed [    DcW-1:0] dc_next;

  // D + ((256 s - S D) >>> n) is summed as ((D << m) + ((256 s - S D) << (m - n))) >>> m
  // with m = DcShTop, which is exact and leaves one carry-propagate adder in the loop.
  // The lift is a one-hot word, so the estimate passes one AND-OR level on its way in.
  always_comb begin
    dc_wide_est = DcAccW'(dc_est_q);
    dc_lifted   = '0;
    for (int j = 0; j <= DcShTop; j++) begin
      dc_lifted |= (dc_wide_est <<< j) & {DcAccW{dc_lift_sel_s4[j]}};
    end
    dc_acc  = (dc_wide_est <<< DcShTop) + dc_drive_s4 - dc_lifted * DcAccW'(SInt);
    dc_wide = dc_acc[DcAccW-1:DcShTop];

    if (dc_wide > DcWideW'(DcMax)) begin
      dc_next = DcMax;
    end else if (dc_wide < DcWideW'(DcMin)) begin
      dc_next = DcMin;
    end else begin
      dc_next = dc_wide[DcW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_est_q <= '0;
    end else if (!dc_en_i) begin
      dc_est_q <= '0;
    end else if (valid_q[4] && !low_s4 && !los_i) begin
      dc_est_q <= dc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Skew window and sample history, cycle t + 4
  // ---------------------------------------------------------------------------

  logic [NNQ_HIST_ING-1:0][NNQ_BFI_W-1:0] hist_q;
  logic [      ExtLen-1:0][NNQ_BFI_W-1:0] ext;
  logic [      WinLen-1:0][NNQ_BFI_W-1:0] window;

  // Element 0 of ext is the oldest history sample
  assign ext = {gained_s4, hist_q};

  always_comb begin
    for (int j = 0; j < WinLen; j++) begin
      window[j] = ext[j+int'(offset_s4)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else if (valid_q[4]) begin
      hist_q <= ext[ExtLen-1:S];
    end
  end

  // ---------------------------------------------------------------------------
  // Squares, cycle t + 4
  // ---------------------------------------------------------------------------

  logic [SquareW-1:0] square[S];
  logic [PartW-1:0] part[PowerParts];

  // The square is below 2^15, so the low product bits are exact
  always_comb begin
    for (int i = 0; i < S; i++) begin
      square[i] = SquareW'(signed'(gained_s4[i])) * SquareW'(signed'(gained_s4[i]));
    end
    for (int g = 0; g < PowerParts; g++) begin
      part[g] = '0;
      for (int j = 0; j < PowerGroup; j++) begin
        if (g * PowerGroup + j < S) begin
          part[g] += PartW'(square[g*PowerGroup+j]);
        end
      end
    end
  end

  logic [     WinLen-1:0][ NNQ_BFI_W-1:0] window_s5;
  logic [NNQ_FD_TAPS-1:0][NNQ_COEF_W-1:0] coef_s5;
  logic [      PartW-1:0]                 part_s5   [PowerParts];

  always_ff @(posedge clk) begin
    window_s5 <= window;
    coef_s5   <= coef_s4;
    part_s5   <= part;
  end

  // ---------------------------------------------------------------------------
  // FIR products and power sum, cycle t + 5
  // ---------------------------------------------------------------------------

  logic signed [FirProdW-1:0] fir_prod[S][NNQ_FD_TAPS];
  logic        [  PowerW-1:0] power;

  always_comb begin
    for (int m = 0; m < S; m++) begin
      for (int k = 0; k < NNQ_FD_TAPS; k++) begin
        fir_prod[m][k] = FirProdW'(signed'(coef_s5[k])) *
                         FirProdW'(signed'(window_s5[m+NNQ_FD_TAPS-1-k]));
      end
    end
  end

  always_comb begin
    power = '0;
    for (int g = 0; g < PowerParts; g++) begin
      power += PowerW'(part_s5[g]);
    end
  end

  logic signed [FirProdW-1:0] fir_prod_s6[S][NNQ_FD_TAPS];
  logic        [  PowerW-1:0] power_s6;
  logic        [ AgcErrW-1:0] target_s6;

  always_ff @(posedge clk) begin
    fir_prod_s6 <= fir_prod;
    power_s6    <= power;
    target_s6   <= AgcErrW'(agc_target_i) * AgcErrW'(SInt);
  end

  // ---------------------------------------------------------------------------
  // FIR sum, cycle t + 6
  // ---------------------------------------------------------------------------

  logic signed [FirSumW-1:0] fir_sum[S];

  always_comb begin
    for (int m = 0; m < S; m++) begin
      fir_sum[m] = FirRound;
      for (int k = 0; k < NNQ_FD_TAPS; k++) begin
        fir_sum[m] += FirSumW'(fir_prod_s6[m][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGC step, cycle t + 6
  // ---------------------------------------------------------------------------

  logic        [NNQ_SHIFT_W-1:0] agc_shift;
  logic signed [    AgcErrW-1:0] agc_err;
  logic signed [    AgcErrW-1:0] agc_scaled;
  logic signed [   AgcStepW-1:0] agc_step;

  always_comb begin
    agc_shift  = (agc_shift_i > AgcShLimit) ? AgcShLimit : agc_shift_i;
    agc_err    = target_s6 - AgcErrW'(power_s6);
    agc_scaled = agc_err >>> agc_shift;

    if (agc_scaled > AgcStepMax) begin
      agc_step = AgcStepMax[AgcStepW-1:0];
    end else if (agc_scaled < AgcStepMin) begin
      agc_step = AgcStepMin[AgcStepW-1:0];
    end else begin
      agc_step = agc_scaled[AgcStepW-1:0];
    end
  end

  logic signed [ FirSumW-1:0] fir_sum_s7  [S];
  logic signed [AgcStepW-1:0] agc_step_s7;

  always_ff @(posedge clk) begin
    fir_sum_s7  <= fir_sum;
    agc_step_s7 <= agc_step;
  end

  // ---------------------------------------------------------------------------
  // AGC loop, cycle t + 7
  // ---------------------------------------------------------------------------

  logic signed [AgcSumW-1:0] agc_sum;
  logic        [   AgcW-1:0] agc_next;

  always_comb begin
    agc_sum = signed'(AgcSumW'(agc_acc_q)) + AgcSumW'(agc_step_s7);

    if (agc_sum[AgcSumW-1]) begin
      agc_next = '0;
    end else if (agc_sum[AgcW]) begin
      agc_next = '1;
    end else begin
      agc_next = agc_sum[AgcW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_acc_q <= AgcW'(NNQ_TAP_ONE * NNQ_TAP_ONE);
    end else if (!agc_en_i) begin
      agc_acc_q <= {agc_gain_i, AgcFracW'(0)};
    end else if (valid_q[7] && !low_q[7] && !los_i) begin
      agc_acc_q <= agc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // FIR rounding and saturation, cycle t + 7
  // ---------------------------------------------------------------------------

  logic signed [FirOutW-1:0] fir_out[S];
  logic [S-1:0][NNQ_BFI_W-1:0] skewed;

  always_comb begin
    for (int m = 0; m < S; m++) begin
      fir_out[m] = fir_sum_s7[m][FirSumW-1:FirFracW];
      if (fir_out[m] > FirOutW'(SampleMax)) begin
        skewed[m] = SampleMax;
      end else if (fir_out[m] < FirOutW'(SampleMin)) begin
        skewed[m] = SampleMin;
      end else begin
        skewed[m] = fir_out[m][NNQ_BFI_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    samples_o <= skewed;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (NNQ_LAT_ING == 8)
    else $fatal(1, "ingest lane pipeline is built for a latency of 8");
    assert (NNQ_HIST_ING == IntMax + NNQ_FD_TAPS - 1)
    else $fatal(1, "ingest history does not match the skew window");
  end

  logic            dc_hold;
  logic            agc_hold;
  logic [AgcW-1:0] agc_forced;

  assign dc_hold  = dc_en_i && (!valid_q[4] || low_s4 || los_i);
  assign agc_hold = agc_en_i && (!valid_q[7] || low_q[7] || los_i);

  always_ff @(posedge clk) begin
    agc_forced <= {agc_gain_i, AgcFracW'(0)};
  end

  a_hist_holds_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_q[4] |=> $stable(hist_q));

  a_dc_holds_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) dc_hold |=> $stable(dc_est_q));

  a_dc_forced :
  assert property (@(posedge clk) disable iff (!rst_n) !dc_en_i |=> (dc_est_q == '0));

  a_agc_holds_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) agc_hold |=> $stable(agc_acc_q));

  a_agc_forced :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_en_i |=> (agc_acc_q == agc_forced));
`endif

endmodule
