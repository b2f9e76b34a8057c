// Integer multiplier in two pipeline stages, partial products on slices of the second operand.
module svr_mul #(
    parameter  int unsigned AW     = 18,
    parameter  int unsigned BW     = 18,
    parameter  bit          Signed = 1'b1,  // both operands two's complement
    parameter  int unsigned Slices = 2,     // partial products of the first stage
    localparam int unsigned PW     = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a_i,
    input  logic [BW-1:0] b_i,
    output logic [PW-1:0] p_o
);

  localparam int unsigned SliceW = (BW + Slices - 1) / Slices;
  localparam int unsigned TopW = BW - (Slices - 1) * SliceW;
  localparam int unsigned PartW = AW + SliceW + 1;

  logic signed [   AW:0] a_ext;
  logic signed [TopW:0] top_ext;
  logic        [Slices-1:0][PartW-1:0] part_q;

  assign a_ext   = $signed({Signed & a_i[AW-1], a_i});
  assign top_ext = $signed({Signed & b_i[BW-1], b_i[BW-1-:TopW]});

  // PARTIAL PRODUCTS
  // Every slice but the top one is taken as unsigned, and the top one carries
  // the sign of b when the operands are signed.
  always_ff @(posedge clk) begin
    for (int k = 0; k < Slices; k++) begin
      if (k == Slices - 1) begin
        part_q[k] <= PartW'(a_ext * top_ext);
      end else begin
        part_q[k] <= PartW'(a_ext * $signed({1'b0, b_i[k*SliceW+:SliceW]}));
      end
    end
  end

  // SUM
  always_ff @(posedge clk) begin
    logic [PW-1:0] sum;
    sum = '0;
    for (int k = 0; k < Slices; k++) begin
      sum = sum + (PW'($signed(part_q[k])) << (k * SliceW));
    end
    p_o <= sum;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Slices >= 1 && Slices <= BW)
    else $fatal(1, "svr_mul: Slices must lie in 1 to BW");
  end
`endif

endmodule
