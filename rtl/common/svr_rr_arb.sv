// Round-robin arbiter with a combinational one-hot grant.
module svr_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req_i,
    input  logic         accept_i,
    output logic [N-1:0] grant_o
);

  logic [N-1:0] after_last_q;  // requesters behind the last one accepted
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // GRANT
  // The lowest set bit is x & -x. Requesters behind the last accepted one
  // come first, and the plain lowest request wins when none of them asks.
  assign masked_req   = req_i & after_last_q;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req_i & (~req_i + 1'b1);
  assign grant_o      = (|masked_req) ? masked_grant : plain_grant;

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last_q <= '0;
    end else if (accept_i && |grant_o) begin
      after_last_q <= ~(grant_o | (grant_o - 1'b1));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  localparam int unsigned WaitBits = $clog2(N + 1);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_o))
  else $error("grant is not one-hot");

  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~req_i) == '0)
  else $error("grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n) |req_i |-> |grant_o)
  else $error("requests pending and nothing granted");

  assert property (@(posedge clk) disable iff (!rst_n) accept_i |-> |req_i)
  else $error("accept without a request");

  // Accepts seen by each requester while it kept requesting without a grant
  for (genvar requester = 0; requester < N && N > 1; requester++) begin : g_fairness
    logic [WaitBits-1:0] waited_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited_q <= '0;
      end else if (!req_i[requester] || (accept_i && grant_o[requester])) begin
        waited_q <= '0;
      end else if (accept_i) begin
        waited_q <= waited_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        accept_i && req_i[requester] && !grant_o[requester] |-> waited_q < WaitBits'(N - 1))
    else $error("requester %0d passed over more than N - 1 times", requester);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
