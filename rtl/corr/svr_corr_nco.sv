// Code and carrier NCO advance of one channel sample, over two barrel stages.
module svr_corr_nco
  import svr_pkg::*;
#(
    localparam int unsigned LengthW = ChipW + 1
) (
    input logic clk,
    input logic rst_n, // assertions only

    // STAGE 0
    input logic        [     ChipW-1:0] chip_i,
    input logic        [ CodeFracW-1:0] frac_i,
    input logic        [ CodeFracW-1:0] code_inc_i,
    input logic signed [     SlewW-1:0] remainder_i,
    input logic signed [     SlewW-1:0] pending_i,
    input logic        [   LengthW-1:0] length_i,
    input logic        [CarrPhaseW-1:0] carr_phase_i,
    input logic        [CarrPhaseW-1:0] carr_inc_i,
    input logic        [CarrCycleW-1:0] carr_cycles_i,

    // STAGE 1
    output logic crossed_o,  // prompt crossed a chip boundary
    output logic [1:0] chips_crossed_o,
    output logic epoch_o,
    output logic [ChipW-1:0] chip_o,
    output logic [CodeFracW-1:0] frac_o,
    output logic signed [SlewW-1:0] remainder_o,
    output logic signed [SlewW-1:0] merged_o,  // remainder plus the pending slew, saturated
    output logic [CarrPhaseW-1:0] carr_phase_o,
    output logic [CarrCycleW-1:0] carr_cycles_o
);

  localparam int unsigned SumW = CodeFracW + 3;
  localparam int unsigned Candidates = 3;  // the prompt moves 0, 1 or 2 chips a sample
  localparam int unsigned MergeW = SlewW + 2;
  localparam logic signed [SlewW-1:0] SlewMax = {1'b0, {(SlewW - 1) {1'b1}}};
  localparam logic signed [SlewW-1:0] SlewMin = {1'b1, {(SlewW - 1) {1'b0}}};

  // SLEW CLAMP
  // The clamp is decided here from two flags, so the next stage adds one
  // operand to the fraction. Below the clamp the step cancels the increment
  // and the fraction stays where it was.
  logic signed [SlewW:0] remainder_plus_inc;
  logic                  clamp_low;
  logic                  clamp_high;

  always_comb begin
    remainder_plus_inc = (SlewW + 1)'(remainder_i) + (SlewW + 1)'({1'b0, code_inc_i});
    clamp_low = remainder_plus_inc[SlewW];
    clamp_high = remainder_i > $signed(SlewW'(MaxSlewStep));
  end

  // CHIP CANDIDATES
  // The chip index after the sample is formed for each possible carry out of
  // the fraction here, so the next stage only selects by that carry.
  logic [Candidates-1:0][LengthW-1:0] candidate;
  logic [Candidates-1:0]              candidate_wraps;

  always_comb begin
    for (int unsigned moved = 0; moved < Candidates; moved++) begin
      logic [LengthW-1:0] ahead;
      logic [  LengthW:0] beyond;  // ahead minus the length, negative when inside the code
      ahead = LengthW'(chip_i) + LengthW'(moved);
      beyond = (LengthW + 1)'(chip_i) + (LengthW + 1)'(moved) - (LengthW + 1)'(length_i);
      candidate_wraps[moved] = !beyond[LengthW];
      candidate[moved] = candidate_wraps[moved] ? beyond[LengthW-1:0] : ahead;
    end
  end

  // CARRIER
  logic [CarrPhaseW:0] carr_sum;
  logic                carr_wrap_up;
  logic                carr_wrap_down;

  always_comb begin
    carr_sum = {1'b0, carr_phase_i} + {1'b0, carr_inc_i};
    carr_wrap_up = !carr_inc_i[CarrPhaseW-1] && carr_sum[CarrPhaseW];
    carr_wrap_down = carr_inc_i[CarrPhaseW-1] && !carr_sum[CarrPhaseW];
  end

  // STAGE 0 REGISTERS
  logic                                      clamp_low_q;
  logic                                      clamp_high_q;
  logic        [     CodeFracW-1:0]          frac_q;
  logic        [       CodeFracW:0]          frac_sum_q;  // fraction plus increment
  logic signed [         SlewW-1:0]          remainder_q;
  logic signed [           SlewW:0]          remainder_plus_inc_q;
  logic signed [         SlewW-1:0]          pending_q;
  logic signed [        MergeW-1:0]          merge_sum_q;  // remainder plus pending slew
  logic        [    Candidates-1:0][LengthW-1:0] candidate_q;
  logic        [    Candidates-1:0]          candidate_wraps_q;
  logic        [    CarrPhaseW-1:0]          carr_phase_q;
  logic        [    CarrCycleW-1:0]          carr_cycles_q;
  logic                                      carr_wrap_up_q;
  logic                                      carr_wrap_down_q;

  always_ff @(posedge clk) begin
    clamp_low_q <= clamp_low;
    clamp_high_q <= clamp_high;
    frac_q <= frac_i;
    frac_sum_q <= {1'b0, frac_i} + {1'b0, code_inc_i};
    remainder_q <= remainder_i;
    remainder_plus_inc_q <= remainder_plus_inc;
    pending_q <= pending_i;
    merge_sum_q <= MergeW'(remainder_i) + MergeW'(pending_i);
    candidate_q <= candidate;
    candidate_wraps_q <= candidate_wraps;
    carr_phase_q <= carr_sum[CarrPhaseW-1:0];
    carr_cycles_q <= carr_cycles_i;
    carr_wrap_up_q <= carr_wrap_up;
    carr_wrap_down_q <= carr_wrap_down;
  end

  // CODE ADVANCE
  logic signed [SumW-1:0] code_sum;
  logic signed [SumW-1:0] addend;
  logic        [     1:0] moved;

  always_comb begin
    addend = clamp_high_q ? SumW'(MaxSlewStep) : SumW'(remainder_q);
    if (clamp_low_q) begin
      code_sum = SumW'({1'b0, frac_q});
    end else begin
      code_sum = $signed({2'b00, frac_sum_q}) + addend;
    end
    moved = code_sum[CodeFracW+1:CodeFracW];
    chips_crossed_o = moved;
    crossed_o = moved != 2'd0;
    frac_o = code_sum[CodeFracW-1:0];
    epoch_o = 1'b0;
    chip_o = '0;
    for (int unsigned index = 0; index < Candidates; index++) begin
      if (moved == 2'(index)) begin
        epoch_o = candidate_wraps_q[index];
        chip_o  = candidate_q[index][ChipW-1:0];
      end
    end
  end

  // REMAINDER AND SLEW MERGE
  // The pending slew joins the remainder at an epoch. Both are formed for
  // every sample, so the write-back only selects.
  logic signed [MergeW-1:0] merged_wide;

  always_comb begin
    if (clamp_low_q) begin
      remainder_o = remainder_plus_inc_q[SlewW-1:0];
      merged_wide = MergeW'(remainder_plus_inc_q) + MergeW'(pending_q);
    end else if (clamp_high_q) begin
      remainder_o = remainder_q - SlewW'(MaxSlewStep);
      merged_wide = merge_sum_q - MergeW'(MaxSlewStep);
    end else begin
      remainder_o = '0;
      merged_wide = MergeW'(pending_q);
    end
    if (merged_wide > MergeW'(SlewMax)) begin
      merged_o = SlewMax;
    end else if (merged_wide < MergeW'(SlewMin)) begin
      merged_o = SlewMin;
    end else begin
      merged_o = merged_wide[SlewW-1:0];
    end
  end

  // CYCLE COUNT
  always_comb begin
    carr_phase_o = carr_phase_q;
    if (carr_wrap_up_q) begin
      carr_cycles_o = carr_cycles_q + 1'b1;
    end else if (carr_wrap_down_q) begin
      carr_cycles_o = carr_cycles_q - 1'b1;
    end else begin
      carr_cycles_o = carr_cycles_q;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_clamp_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(clamp_low_q && clamp_high_q))
  else $error("slew clamped at both ends");

  a_moves_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) !code_sum[SumW-1] && moved != 2'd3)
  else $error("code phase moved more than two chips in one sample");
`endif

endmodule
