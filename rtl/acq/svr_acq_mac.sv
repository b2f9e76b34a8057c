// Wide multiply-add a x b + c, formed digit by digit on one two-stage 17 x 17 multiplier.
module svr_acq_mac #(
    localparam int unsigned AW     = 49,  // signed
    localparam int unsigned BW     = 32,  // unsigned
    localparam int unsigned RW     = 96,  // signed addend and result
    localparam int unsigned DigitW = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start_i,
    input  logic signed [AW-1:0] a_i,
    input  logic        [BW-1:0] b_i,
    input  logic signed [RW-1:0] c_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic        [RW-1:0] result_o  // holds until the next start
);

  localparam int unsigned OperandW = DigitW + 1;
  localparam int unsigned ProductW = 2 * OperandW;
  localparam int unsigned AccW = ProductW + 3;
  localparam int unsigned StepW = 4;
  localparam int unsigned LastStep = 14;

  logic                    busy_q;
  logic        [StepW-1:0] step_q;
  logic signed [   AW-1:0] a_q;
  logic        [   BW-1:0] b_q;
  logic signed [   RW-1:0] c_q;
  logic signed [ AccW-1:0] acc_q;

  // SCHEDULE
  // The six digit products go in three clocks before they are added, column
  // by column from the least significant. Each column starts from the carry
  // of the one below plus its digit of c, and gives one result digit.
  //
  //   step  issue    accumulate
  //   0     a0 b0
  //   2     a1 b0    c0
  //   3     a0 b1    + a0 b0
  //   4              digit 0, carry + c1
  //   5     a2 b0    + a1 b0
  //   6     a1 b1    + a0 b1
  //   7              digit 1, carry + c2
  //   8     a2 b1    + a2 b0
  //   9              + a1 b1
  //   10             digit 2, carry + c3
  //   11             + a2 b1
  //   12             digit 3, carry + c4
  //   13             digit 4, carry + c5
  //   14             digit 5
  logic                    issue;
  logic        [      1:0] a_digit;
  logic                    b_digit;
  logic                    add_product;
  logic                    emit;
  logic        [      2:0] digit;

  always_comb begin
    issue       = 1'b0;
    a_digit     = '0;
    b_digit     = 1'b0;
    add_product = 1'b0;
    emit        = 1'b0;
    digit       = '0;
    unique case (step_q)
      4'd0: begin
        issue = 1'b1;
      end
      4'd2: begin
        issue   = 1'b1;
        a_digit = 2'd1;
      end
      4'd3: begin
        issue       = 1'b1;
        b_digit     = 1'b1;
        add_product = 1'b1;
      end
      4'd4: begin
        emit  = 1'b1;
        digit = 3'd0;
      end
      4'd5: begin
        issue       = 1'b1;
        a_digit     = 2'd2;
        add_product = 1'b1;
      end
      4'd6: begin
        issue       = 1'b1;
        a_digit     = 2'd1;
        b_digit     = 1'b1;
        add_product = 1'b1;
      end
      4'd7: begin
        emit  = 1'b1;
        digit = 3'd1;
      end
      4'd8: begin
        issue       = 1'b1;
        a_digit     = 2'd2;
        b_digit     = 1'b1;
        add_product = 1'b1;
      end
      4'd9: add_product = 1'b1;
      4'd10: begin
        emit  = 1'b1;
        digit = 3'd2;
      end
      4'd11: add_product = 1'b1;
      4'd12: begin
        emit  = 1'b1;
        digit = 3'd3;
      end
      4'd13: begin
        emit  = 1'b1;
        digit = 3'd4;
      end
      4'd14: begin
        emit  = 1'b1;
        digit = 3'd5;
      end
      default: ;
    endcase
  end

  // DIGIT PRODUCTS
  // The top digit of a carries the sign, every other digit is unsigned.
  logic signed [OperandW-1:0] mul_a;
  logic signed [OperandW-1:0] mul_b;
  logic signed [OperandW-1:0] mul_a_q;
  logic signed [OperandW-1:0] mul_b_q;
  logic        [ProductW-1:0] product;

  always_comb begin
    unique case (a_digit)
      2'd0:    mul_a = $signed({1'b0, a_q[DigitW-1:0]});
      2'd1:    mul_a = $signed({1'b0, a_q[2*DigitW-1:DigitW]});
      default: mul_a = a_q[AW-1:2*DigitW];
    endcase
    mul_b = b_digit ? $signed({1'b0, b_q[BW-1:DigitW]}) : $signed({1'b0, b_q[DigitW-1:0]});
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
    end
  end

  svr_mul #(
      .AW    (OperandW),
      .BW    (OperandW),
      .Signed(1'b1),
      .Slices(2)
  ) u_mul (
      .clk(clk),
      .a_i(mul_a_q),
      .b_i(mul_b_q),
      .p_o(product)
  );

  // COLUMN SUMS
  logic signed [AccW-1:0] next_c;

  always_comb begin
    unique case (digit)
      3'd0:    next_c = AccW'({1'b0, c_q[2*DigitW-1:DigitW]});
      3'd1:    next_c = AccW'({1'b0, c_q[3*DigitW-1:2*DigitW]});
      3'd2:    next_c = AccW'({1'b0, c_q[4*DigitW-1:3*DigitW]});
      3'd3:    next_c = AccW'({1'b0, c_q[5*DigitW-1:4*DigitW]});
      default: next_c = AccW'($signed(c_q[RW-1:5*DigitW]));
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      step_q   <= '0;
      a_q      <= '0;
      b_q      <= '0;
      c_q      <= '0;
      acc_q    <= '0;
      done_o   <= 1'b0;
      result_o <= '0;
    end else begin
      done_o <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        step_q <= '0;
        a_q    <= a_i;
        b_q    <= b_i;
        c_q    <= c_i;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == 4'd2) begin
          acc_q <= AccW'({1'b0, c_q[DigitW-1:0]});
        end else if (add_product) begin
          acc_q <= acc_q + AccW'($signed(product));
        end else if (emit && step_q != 4'(LastStep)) begin
          acc_q <= (acc_q >>> DigitW) + next_c;
        end
        if (emit) begin
          result_o[32'(digit)*DigitW+:DigitW] <= acc_q[DigitW-1:0];
        end
        if (step_q == 4'(LastStep)) begin
          busy_q <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !busy_q)
  else $error("multiply-add started while busy");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
