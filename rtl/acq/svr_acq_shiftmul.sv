// Sequential shift-and-add multiplier of a signed and an unsigned operand.
module svr_acq_shiftmul #(
    parameter int unsigned AW = 49,  // signed
    parameter int unsigned BW = 32,  // unsigned
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start_i,
    input  logic signed [AW-1:0] a_i,
    input  logic        [BW-1:0] b_i,
    output logic                 done_o,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned CountW = $clog2(BW + 1);

  logic signed [    AW-1:0] a_q;
  logic signed [      AW:0] high_q;  // running sum above the bits already shifted out
  logic        [    BW-1:0] low_q;  // multiplier bits still to use, then product bits
  logic        [CountW-1:0] count_q;
  logic                     busy_q;
  logic signed [      AW:0] high_next;

  // STEP
  // One multiplier bit per clock: add a when it is set, then shift the
  // pair right by one with the sign of the sum.
  assign high_next = low_q[0] ? high_q + (AW + 1)'(a_q) : high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_q     <= '0;
      high_q  <= '0;
      low_q   <= '0;
      count_q <= '0;
      busy_q  <= 1'b0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i && !busy_q) begin
        a_q     <= a_i;
        high_q  <= '0;
        low_q   <= b_i;
        count_q <= CountW'(BW);
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        high_q  <= high_next >>> 1;
        low_q   <= {high_next[0], low_q[BW-1:1]};
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  assign p_o = PW'({high_q, low_q});

endmodule
