// C/N0 from the prompt and noise-arm power filters by a table logarithm.
module svr_lock_cn0
  import svr_pkg::*;
  import svr_lock_pkg::*;
(
    input logic clk,

    input svr_lock_stage_t            stage_i   [LockStages],
    input svr_lock_set_t              settings_i[  LockSets],
    input logic            [PowW-1:0] fp_i,                    // stage 8
    input logic            [PowW-1:0] fn_i,

    output logic [Cn0W-1:0] cn0_o  // stage 15
);

  localparam int unsigned ShiftedW = PowW + MantW;
  localparam int unsigned ScaledW = DeltaW + Cn0ScaleW;
  localparam int unsigned SumW = ScaledW - Cn0ScaleW + 2;

  localparam int unsigned LeadSpan = 1 << LeadW;

  // A prefix OR from the top marks every bit below the leading one, which
  // leaves the leading one alone in a one-hot word. Each bit of its
  // position is then an OR over half of that word.
  function automatic logic [LeadW-1:0] leading_one(logic [PowW-1:0] value);
    logic [LeadSpan-1:0] above;
    logic [LeadSpan-1:0] onehot;
    logic [   LeadW-1:0] position;
    above = {LeadSpan'(value) >> 1};
    for (int unsigned step = 1; step < LeadSpan; step = step * 2) begin
      above = above | (above >> step);
    end
    onehot = LeadSpan'(value) & ~above;
    for (int unsigned k = 0; k < LeadW; k++) begin
      position[k] = 1'b0;
      for (int unsigned b = 0; b < LeadSpan; b++) begin
        if (b[k]) begin
          position[k] = position[k] | onehot[b];
        end
      end
    end
    return position;
  endfunction

  // SIGNAL POWER
  logic [DiffW-1:0] signal;
  logic [ PowW-1:0] signal_q;
  logic [ PowW-1:0] noise_q9;
  logic [      5:0] positive_q;  // stages 9 to 14

  assign signal = add_wide({1'b0, fp_i}, ~{1'b0, fn_i}, 1'b1);

  always_ff @(posedge clk) begin
    signal_q      <= signal[PowW-1:0];
    noise_q9      <= fn_i;
    positive_q[0] <= !signal[DiffW-1] && signal != '0;
    for (int unsigned k = 1; k < 6; k++) begin
      positive_q[k] <= positive_q[k-1];
    end
  end

  // LEADING ONES AND MANTISSAS
  // Six bits below the leading one, read from the value shifted up by six
  // so that short values need no left shift.
  logic [   LeadW-1:0] signal_lead;
  logic [   LeadW-1:0] noise_lead;
  logic [ShiftedW-1:0] signal_shifted;
  logic [ShiftedW-1:0] noise_shifted;
  logic [   MantW-1:0] signal_mant_q;
  logic [   MantW-1:0] noise_mant_q;
  logic [   LeadW-1:0] signal_lead_q;
  logic [   LeadW-1:0] noise_lead_q;
  logic                noise_zero_q;

  assign signal_lead    = leading_one(signal_q);
  assign noise_lead     = leading_one(noise_q9);
  assign signal_shifted = {signal_q, MantW'(0)} >> signal_lead;
  assign noise_shifted  = {noise_q9, MantW'(0)} >> noise_lead;

  always_ff @(posedge clk) begin
    signal_mant_q <= signal_shifted[MantW-1:0];
    noise_mant_q  <= noise_shifted[MantW-1:0];
    signal_lead_q <= signal_lead;
    noise_lead_q  <= noise_lead;
    noise_zero_q  <= noise_q9 == '0;
  end

  // LOGARITHMS AND RATIO
  logic        [  LogW-1:0] signal_log;
  logic        [  LogW-1:0] noise_log;
  logic signed [DeltaW-1:0] delta_q;

  assign signal_log = {signal_lead_q, LogTable[signal_mant_q]};
  assign noise_log  = noise_zero_q ? '0 : {noise_lead_q, LogTable[noise_mant_q]};

  always_ff @(posedge clk) begin
    delta_q <= $signed({1'b0, signal_log}) - $signed({1'b0, noise_log});
  end

  // SCALE BY 771 = 512 + 256 + 2 + 1
  logic signed [ScaledW-1:0] delta_wide;
  logic signed [ScaledW-1:0] upper_q;
  logic signed [ScaledW-1:0] lower_q;
  logic signed [ScaledW-1:0] scaled_q;

  assign delta_wide = ScaledW'(delta_q);

  always_ff @(posedge clk) begin
    upper_q  <= (delta_wide <<< 9) + (delta_wide <<< 8);
    lower_q  <= (delta_wide <<< 1) + delta_wide;
    scaled_q <= upper_q + lower_q;
  end

  // OFFSET AND LIMITS
  // The offset is registered a stage ahead, and the limits test the sign and
  // the bits above the result instead of comparing.
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t            set12;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [Cn0W-1:0] offset_q;
  logic signed   [SumW-1:0] sum_q;
  logic          [Cn0W-1:0] cn0_q;

  assign set12 = settings_i[stage_i[12].set];

  always_ff @(posedge clk) begin
    offset_q <= set12.cn0_offset;
    sum_q    <= SumW'(scaled_q >>> Cn0ScaleW) + SumW'({1'b0, offset_q});
    if (!positive_q[5] || sum_q[SumW-1]) begin
      cn0_q <= '0;
    end else if (|sum_q[SumW-2:Cn0W]) begin
      cn0_q <= '1;
    end else begin
      cn0_q <= sum_q[Cn0W-1:0];
    end
  end

  assign cn0_o = cn0_q;

  // UNUSED
  /* verilator lint_off UNUSEDSIGNAL */  // only the shifted-in mantissa bits are kept
  logic unused_shift;
  assign unused_shift = ^{signal_shifted[ShiftedW-1:MantW], noise_shifted[ShiftedW-1:MantW]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
