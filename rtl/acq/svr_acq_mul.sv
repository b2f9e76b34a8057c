// Signed multiplier split over two pipeline stages.
module svr_acq_mul #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned Slices = 2,  // partial products of the first stage
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned SliceW = (BW + Slices - 1) / Slices;
  localparam int unsigned TopW = BW - SliceW * (Slices - 1);

  // PARTIAL PRODUCTS
  // Every slice of b but the top one is unsigned, and the top one carries
  // the sign.
  logic signed [PW-1:0] part_q[Slices];

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    if (slice == Slices - 1) begin : g_top
      logic signed [AW+TopW-1:0] product;

      assign product = a_i * $signed(b_i[BW-1-:TopW]);

      always_ff @(posedge clk) begin
        part_q[slice] <= PW'(product) <<< (SliceW * slice);
      end
    end else begin : g_low
      logic signed [AW+SliceW:0] product;

      assign product = a_i * $signed({1'b0, b_i[SliceW*slice+:SliceW]});

      always_ff @(posedge clk) begin
        part_q[slice] <= PW'(product) <<< (SliceW * slice);
      end
    end
  end

  // SUM
  always_ff @(posedge clk) begin
    logic signed [PW-1:0] sum;
    sum = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      sum += part_q[slice];
    end
    p_o <= sum;
  end

endmodule
