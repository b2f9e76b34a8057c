// Sum of two signed products in two pipeline stages.
module svr_loop_dot #(
    parameter  int unsigned W      = 19,
    parameter  int unsigned Slices = 4,         // partial products of each product
    localparam int unsigned PW     = 2 * W + 1
) (
    input  logic          clk,
    input  logic [ W-1:0] a_i,
    input  logic [ W-1:0] b_i,
    input  logic [ W-1:0] c_i,
    input  logic [ W-1:0] d_i,
    output logic [PW-1:0] sum_o  // a * b + c * d
);

  localparam int unsigned SliceW = (W + Slices - 1) / Slices;
  localparam int unsigned TopW = W - (Slices - 1) * SliceW;
  localparam int unsigned PartW = W + SliceW + 1;

  typedef logic [Slices-1:0][PartW-1:0] parts_t;

  // Every slice but the top one is taken as unsigned, and the top one
  // carries the sign of the second operand.
  function automatic parts_t partials(input logic [W-1:0] x, input logic [W-1:0] y);
    parts_t               parts;
    logic signed [   W:0] x_ext;
    logic signed [TopW:0] top_ext;
    x_ext   = $signed({x[W-1], x});
    top_ext = $signed({y[W-1], y[W-1-:TopW]});
    for (int k = 0; k < Slices; k++) begin
      if (k == Slices - 1) begin
        parts[k] = PartW'(x_ext * top_ext);
      end else begin
        parts[k] = PartW'(x_ext * $signed({1'b0, y[k*SliceW+:SliceW]}));
      end
    end
    return parts;
  endfunction

  // PARTIAL PRODUCTS
  parts_t first_q;
  parts_t second_q;

  always_ff @(posedge clk) begin
    first_q  <= partials(a_i, b_i);
    second_q <= partials(c_i, d_i);
  end

  // SUM OF BOTH PRODUCTS
  always_ff @(posedge clk) begin
    logic [PW-1:0] sum;
    sum = '0;
    for (int k = 0; k < Slices; k++) begin
      sum = sum + (PW'($signed(first_q[k])) << (k * SliceW));
      sum = sum + (PW'($signed(second_q[k])) << (k * SliceW));
    end
    sum_o <= sum;
  end

  // PARAMETER CHECKS
  if (Slices < 1 || Slices > W) begin : g_bad_slices
    $error("svr_loop_dot: Slices must lie in 1 to W");
  end

endmodule
