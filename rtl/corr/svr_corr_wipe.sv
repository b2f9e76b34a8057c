// Sixteen-phase carrier wipe-off of one requantized sample.
module svr_corr_wipe
  import svr_pkg::*;
#(
    localparam int unsigned PhaseW = 4,
    localparam int unsigned WipedW = 9
) (
    input logic clk,
    input logic rst_n, // assertions only

    // STAGE 0
    input logic              blank_i,
    input logic [QuantW-1:0] i_i,
    input logic [QuantW-1:0] q_i,
    input logic [PhaseW-1:0] phase_i,  // carrier phase bits 31:28

    // STAGE 1
    output logic                     blank_o,
    output logic signed [WipedW-1:0] i_o,
    output logic signed [WipedW-1:0] q_o
);

  localparam int unsigned LevelW = QuantW + 1;
  localparam int unsigned TrigW = 5;

  // COS AND SIN TABLE
  logic signed [TrigW-1:0] cosine;
  logic signed [TrigW-1:0] sine;

  always_comb begin
    unique case (phase_i)
      4'd0: {cosine, sine} = {5'sd8, 5'sd0};
      4'd1: {cosine, sine} = {5'sd7, 5'sd3};
      4'd2: {cosine, sine} = {5'sd6, 5'sd6};
      4'd3: {cosine, sine} = {5'sd3, 5'sd7};
      4'd4: {cosine, sine} = {5'sd0, 5'sd8};
      4'd5: {cosine, sine} = {-5'sd3, 5'sd7};
      4'd6: {cosine, sine} = {-5'sd6, 5'sd6};
      4'd7: {cosine, sine} = {-5'sd7, 5'sd3};
      4'd8: {cosine, sine} = {-5'sd8, 5'sd0};
      4'd9: {cosine, sine} = {-5'sd7, -5'sd3};
      4'd10: {cosine, sine} = {-5'sd6, -5'sd6};
      4'd11: {cosine, sine} = {-5'sd3, -5'sd7};
      4'd12: {cosine, sine} = {5'sd0, -5'sd8};
      4'd13: {cosine, sine} = {5'sd3, -5'sd7};
      4'd14: {cosine, sine} = {5'sd6, -5'sd6};
      default: {cosine, sine} = {5'sd7, -5'sd3};
    endcase
  end

  // ROTATION
  logic signed [LevelW-1:0] level_i;
  logic signed [LevelW-1:0] level_q;
  logic signed [WipedW-1:0] wiped_i;
  logic signed [WipedW-1:0] wiped_q;

  always_comb begin
    level_i = {i_i, 1'b1};
    level_q = {q_i, 1'b1};
    wiped_i = WipedW'(level_i * cosine) + WipedW'(level_q * sine);
    wiped_q = WipedW'(level_q * cosine) - WipedW'(level_i * sine);
  end

  always_ff @(posedge clk) begin
    blank_o <= blank_i;
    i_o <= wiped_i;
    q_o <= wiped_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_wiped_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_o <= 9'sd84 && i_o >= -9'sd84 && q_o <= 9'sd84 && q_o >= -9'sd84)
  else $error("wiped sample outside the table range");
`endif

endmodule
