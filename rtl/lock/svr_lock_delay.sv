// Fixed delay line that keeps side results in step with the lock pipeline.
module svr_lock_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] line_q[Depth];

  always_ff @(posedge clk) begin
    line_q[0] <= data_i;
    for (int unsigned tap = 1; tap < Depth; tap++) begin
      line_q[tap] <= line_q[tap-1];
    end
  end

  assign data_o = line_q[Depth-1];

  // PARAMETER CHECKS
  if (Depth < 1) begin : g_bad_depth
    $error("svr_lock_delay needs a depth of at least one");
  end

endmodule
