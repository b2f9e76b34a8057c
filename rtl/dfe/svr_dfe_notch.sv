// First-order complex adaptive notch whose zero follows a tone by sign-regressor LMS.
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
    output logic                     blank_o,

    input logic                     error_valid_i,  // error_i holds the last sample's error
    input logic signed [NotchW-1:0] error_re_i,
    input logic signed [NotchW-1:0] error_im_i
);

  localparam int unsigned PartW = ProdW - ZeroFracW;
  localparam int unsigned SumW = PartW + 2;
  localparam int unsigned ZeroSumW = ZeroAccW + 1;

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

  // The zero limit tests the top bit of the sum instead of comparing, which
  // keeps the 32-bit add and the limit short enough for one clock.
  function automatic logic signed [ZeroAccW-1:0] clip_zero(logic signed [ZeroSumW-1:0] value);
    logic fits;
    fits = value[ZeroSumW-1] == value[ZeroAccW-1];
    if (fits) return ZeroAccW'(value);
    return value[ZeroSumW-1] ? {1'b1, {(ZeroAccW - 1) {1'b0}}} : {1'b0, {(ZeroAccW - 1) {1'b1}}};
  endfunction

  function automatic logic signed [GradW-1:0] signed_term(logic negate,
                                                          logic signed [NotchW-1:0] value);
    return negate ? -GradW'(value) : GradW'(value);
  endfunction

  logic                        enable_q;  // settings of the sample in flight
  logic        [    StepW-1:0] sample_step_q;
  logic signed [ ZeroAccW-1:0] zero_re_q;
  logic signed [ ZeroAccW-1:0] zero_im_q;
  logic signed [  FilterW-1:0] state_re_q;
  logic signed [  FilterW-1:0] state_im_q;
  logic signed [  FilterW-1:0] last_re_q;  // pole state of the sample before
  logic signed [  FilterW-1:0] last_im_q;
  logic        [    StepW-1:0] step_q;
  logic                        adapt_q;
  logic signed [StepGradW-1:0] grad_re_q;
  logic signed [StepGradW-1:0] grad_im_q;
  logic                        update_stb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      sample_step_q <= '0;
    end else if (operand_i) begin
      enable_q      <= enable_i;
      sample_step_q <= step_i;
    end
  end

  assign zero_re_o = zero_re_q[ZeroAccW-1-:ZeroW];
  assign zero_im_o = zero_im_q[ZeroAccW-1-:ZeroW];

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
  // Both notches take the cascade output as their error, so the first notch
  // does not chase the tone the second one removes. The gradient is shifted
  // up by 15 - m rather than down by m, to avoid rounding small steps away.
  logic                    negative_re;  // regressor signs
  logic                    negative_im;
  logic signed [GradW-1:0] grad_re;
  logic signed [GradW-1:0] grad_im;
  logic        [StepW-1:0] shift;

  assign negative_re = last_re_q[FilterW-1];
  assign negative_im = last_im_q[FilterW-1];
  assign grad_re = signed_term(negative_re, error_re_i) + signed_term(negative_im, error_im_i);
  assign grad_im = signed_term(negative_re, error_im_i) + signed_term(!negative_im, error_re_i);
  assign shift = ~step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_stb_q <= 1'b0;
      grad_re_q    <= '0;
      grad_im_q    <= '0;
    end else begin
      update_stb_q <= error_valid_i;
      if (error_valid_i) begin
        grad_re_q <= adapt_q ? StepGradW'(grad_re) <<< shift : '0;
        grad_im_q <= adapt_q ? StepGradW'(grad_im) <<< shift : '0;
      end
    end
  end

  // ZERO UPDATE
  logic signed [ZeroSumW-1:0] zero_sum_re;
  logic signed [ZeroSumW-1:0] zero_sum_im;

  assign zero_sum_re = ZeroSumW'(zero_re_q) + ZeroSumW'(grad_re_q);
  assign zero_sum_im = ZeroSumW'(zero_im_q) + ZeroSumW'(grad_im_q);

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

  assert property (@(posedge clk) disable iff (!rst_n) finish_i |-> !error_valid_i)
  else $error("gradient taken in the clock the sample registers change");

  assert property (@(posedge clk) disable iff (!rst_n)
      update_stb_q && !enable_q |=> zero_re_q == '0 && zero_im_q == '0)
  else $error("disabled notch kept its zero");
  /* verilator lint_on SYNCASYNCNET */
`endif

  // PARAMETER CHECKS
  if (ZeroExtraW != (1 << StepW) - 1) begin : g_bad_extra
    $error("svr_dfe_notch shifts by the inverted step, so the zero needs 2^StepW - 1 extra bits");
  end

endmodule
