// Reset synchronizer that asserts asynchronously and releases on the clock.
module svr_sync_rst #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_o
);

  /* verilator lint_off SYNCASYNCNET */  // the last stage is the reset of the logic downstream
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= Stages'({sync_q, 1'b1});
    end
  end

  assign rst_n_o = sync_q[Stages-1];

  // PARAMETER CHECKS
  if (Stages < 2) begin : g_bad_stages
    $error("svr_sync_rst needs at least two stages");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks compare rst_n with its synchronized copy
  assert property (@(posedge clk) !rst_n |-> !rst_n_o)
  else $error("synchronized reset released while the input reset is asserted");

  assert property (@(posedge clk) $rose(rst_n_o) |-> $past(rst_n, Stages))
  else $error("synchronized reset released early");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
