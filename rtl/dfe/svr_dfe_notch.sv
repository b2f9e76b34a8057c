// First-order complex adaptive notch whose zero follows a tone by sign-error LMS.
module svr_dfe_notch
  import svr_dfe_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             operand_i,  // the multiplier takes this notch's operands
    input logic             finish_i,   // this notch's product is on the multiplier output
    input logic             enable_i,
    input logic [StepW-1:0] step_i,

    output logic signed [  ZeroW-1:0] zero_re_o,
    output logic signed [  ZeroW-1:0] zero_im_o,
    output logic signed [FilterW-1:0] state_next_re_o,  // pole state as loaded at the finish
    output logic signed [FilterW-1:0] state_next_im_o,

    input logic signed [ProdW-1:0] prod_re_i,
    input logic signed [ProdW-1:0] prod_im_i,
    input logic signed [ProdW-1:0] pole_re_i,
    input logic signed [ProdW-1:0] pole_im_i,

    input  logic signed [NotchW-1:0] x_re_i,
    input  logic signed [NotchW-1:0] x_im_i,
    input  logic                     blank_i,
    output logic signed [NotchW-1:0] y_re_o,
    output logic signed [NotchW-1:0] y_im_o,
    output logic                     blank_o
);

  localparam int unsigned PartW = ProdW - ZeroFracW;
  localparam int unsigned SumW = PartW + 2;
  localparam int unsigned ZeroSumW = GradW + 1;

  // Saturate to the full two's complement range of the narrower word
  function automatic logic signed [NotchW-1:0] clip_output(logic signed [SumW-1:0] value);
    localparam logic signed [SumW-1:0] High = SumW'((1 << (NotchW - 1)) - 1);
    localparam logic signed [SumW-1:0] Low = -SumW'(1 << (NotchW - 1));
    if (value > High) return NotchW'(High);
    if (value < Low) return NotchW'(Low);
    return NotchW'(value);
  endfunction

  function automatic logic signed [FilterW-1:0] clip_state(logic signed [SumW-1:0] value);
    localparam logic signed [SumW-1:0] High = SumW'((1 << (FilterW - 1)) - 1);
    localparam logic signed [SumW-1:0] Low = -SumW'(1 << (FilterW - 1));
    if (value > High) return FilterW'(High);
    if (value < Low) return FilterW'(Low);
    return FilterW'(value);
  endfunction

  // The zero update is the longest path of the notch, so its limit tests the
  // bits above the result instead of comparing.
  function automatic logic signed [ZeroW-1:0] clip_zero(logic signed [ZeroSumW-1:0] value);
    logic fits;
    fits = value[ZeroSumW-1:ZeroW-1] == '0 || value[ZeroSumW-1:ZeroW-1] == '1;
    if (fits) return ZeroW'(value);
    return value[ZeroSumW-1] ? {1'b1, {(ZeroW - 1) {1'b0}}} : {1'b0, {(ZeroW - 1) {1'b1}}};
  endfunction

  function automatic logic signed [GradW-1:0] signed_term(logic negate,
                                                          logic signed [FilterW-1:0] value);
    return negate ? -GradW'(value) : GradW'(value);
  endfunction

  logic                      enable_q;  // settings of the sample in flight
  logic        [  StepW-1:0] sample_step_q;
  logic signed [  ZeroW-1:0] zero_re_q;
  logic signed [  ZeroW-1:0] zero_im_q;
  logic signed [FilterW-1:0] state_re_q;
  logic signed [FilterW-1:0] state_im_q;
  logic signed [FilterW-1:0] last_re_q;  // pole state of the sample before
  logic signed [FilterW-1:0] last_im_q;
  logic        [  StepW-1:0] step_q;
  logic                      adapt_q;
  logic signed [  GradW-1:0] grad_re_q;
  logic signed [  GradW-1:0] grad_im_q;
  logic                      grad_stb_q;
  logic                      update_stb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      sample_step_q <= '0;
    end else if (operand_i) begin
      enable_q      <= enable_i;
      sample_step_q <= step_i;
    end
  end

  assign zero_re_o = zero_re_q;
  assign zero_im_o = zero_im_q;

  // FILTER
  // The input less the pole term (z f / 2^pole) is the output, and adding
  // back the whole product z f gives the new pole state.
  logic signed [PartW-1:0] prod_re;
  logic signed [PartW-1:0] prod_im;
  logic signed [PartW-1:0] pole_re;
  logic signed [PartW-1:0] pole_im;
  logic signed [ SumW-1:0] out_re;
  logic signed [ SumW-1:0] out_im;
  logic signed [ SumW-1:0] next_re;
  logic signed [ SumW-1:0] next_im;

  assign prod_re = PartW'(prod_re_i >>> ZeroFracW);
  assign prod_im = PartW'(prod_im_i >>> ZeroFracW);
  assign pole_re = PartW'(pole_re_i >>> ZeroFracW);
  assign pole_im = PartW'(pole_im_i >>> ZeroFracW);
  assign out_re  = SumW'(x_re_i) - SumW'(pole_re);
  assign out_im  = SumW'(x_im_i) - SumW'(pole_im);
  assign next_re = SumW'(x_re_i) - SumW'(pole_re) + SumW'(prod_re);
  assign next_im = SumW'(x_im_i) - SumW'(pole_im) + SumW'(prod_im);

  always_comb begin
    state_next_re_o = state_re_q;
    state_next_im_o = state_im_q;
    if (finish_i) begin
      state_next_re_o = enable_q ? clip_state(next_re) : '0;
      state_next_im_o = enable_q ? clip_state(next_im) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_re_q <= '0;
      state_im_q <= '0;
      last_re_q  <= '0;
      last_im_q  <= '0;
      y_re_o     <= '0;
      y_im_o     <= '0;
      blank_o    <= 1'b1;
      step_q     <= '0;
      adapt_q    <= 1'b0;
    end else if (finish_i) begin
      last_re_q <= state_re_q;
      last_im_q <= state_im_q;
      blank_o   <= blank_i;
      step_q    <= sample_step_q;
      adapt_q   <= enable_q && !blank_i;
      state_re_q <= state_next_re_o;
      state_im_q <= state_next_im_o;
      if (enable_q) begin
        y_re_o <= clip_output(out_re);
        y_im_o <= clip_output(out_im);
      end else begin
        y_re_o <= x_re_i;
        y_im_o <= x_im_i;
      end
    end
  end

  // GRADIENT
  // The update lands one sample late, which leaves the whole period to the
  // filter recurrence. A sample that was blanked or bypassed adds nothing.
  logic                    sign_re;  // set for a negative output
  logic                    sign_im;
  logic signed [GradW-1:0] half;
  logic signed [GradW-1:0] grad_re;
  logic signed [GradW-1:0] grad_im;

  assign sign_re = y_re_o[NotchW-1];
  assign sign_im = y_im_o[NotchW-1];
  assign half    = step_q == '0 ? '0 : GradW'(1) <<< (step_q - 1'b1);
  assign grad_re = signed_term(sign_re, last_re_q) + signed_term(sign_im, last_im_q) + half;
  assign grad_im = signed_term(sign_im, last_re_q) + signed_term(!sign_re, last_im_q) + half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_stb_q   <= 1'b0;
      update_stb_q <= 1'b0;
      grad_re_q    <= '0;
      grad_im_q    <= '0;
    end else begin
      grad_stb_q   <= finish_i;
      update_stb_q <= grad_stb_q;
      if (grad_stb_q) begin
        grad_re_q <= adapt_q ? grad_re : '0;
        grad_im_q <= adapt_q ? grad_im : '0;
      end
    end
  end

  // ZERO UPDATE
  logic signed [ZeroSumW-1:0] zero_sum_re;
  logic signed [ZeroSumW-1:0] zero_sum_im;

  assign zero_sum_re = ZeroSumW'(zero_re_q) + ZeroSumW'(grad_re_q >>> step_q);
  assign zero_sum_im = ZeroSumW'(zero_im_q) + ZeroSumW'(grad_im_q >>> step_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_re_q <= '0;
      zero_im_q <= '0;
    end else if (update_stb_q) begin
      if (enable_q) begin
        zero_re_q <= clip_zero(zero_sum_re);
        zero_im_q <= clip_zero(zero_sum_im);
      end else begin
        zero_re_q <= '0;
        zero_im_q <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) finish_i && $past(
      rst_n, 2
  ) |-> $past(
      operand_i, 2
  ))
  else $error("notch product taken without its operands");

  assert property (@(posedge clk) disable iff (!rst_n) operand_i |=> !operand_i ##1 !operand_i)
  else $error("notch operands more often than once a period");

  assert property (@(posedge clk) disable iff (!rst_n)
      finish_i && !enable_q |=> state_re_q == '0 && state_im_q == '0)
  else $error("bypassed notch kept its pole state");

  assert property (@(posedge clk) disable iff (!rst_n) update_stb_q |-> !operand_i)
  else $error("zero updated in the clock the multiplier reads it");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
