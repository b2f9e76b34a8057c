// Valid/ready register slice with a skid entry, one transfer per clock.
module svr_reg_slice #(
    parameter type data_t = logic [31:0]
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  data_t main_q;
  data_t skid_q;
  logic  main_valid_q;
  logic  skid_valid_q;
  logic  push;
  logic  pop;

  // HANDSHAKES
  // Ready comes from the skid register alone, so neither side sees a path
  // through the slice.
  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = main_valid_q && out_ready_i;

  // VALID BITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (pop || !main_valid_q) begin
        main_valid_q <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (pop || !main_valid_q) begin
      main_q <= skid_valid_q ? skid_q : in_data_i;
    end
    if (push && main_valid_q && !pop) begin
      skid_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("slice input withdrawn or changed before it was taken");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("slice output withdrawn or changed before it was taken");

  a_skid_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q)
  else $error("slice skid entry held without a main entry");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
