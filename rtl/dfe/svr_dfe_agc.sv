// Gain statistics and gain-code controller of one band.
module svr_dfe_agc
  import svr_pkg::*;
  import svr_dfe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_first_i,
    input logic slot_last_i,

    input logic                       valid_i,
    input logic [Rails-1:0][RawW-1:0] raw_i,
    input logic                       absent_i,

    input logic                  manual_i,
    input logic [      AgcW-1:0] manual_code_i,
    input logic [AgcThreshW-1:0] thresh_i,
    input logic [ AgcCountW-1:0] window_i,
    input logic [ AgcCountW-1:0] low_i,
    input logic [ AgcCountW-1:0] high_i,

    output logic [     AgcW-1:0] gain_o,
    output logic [AgcCountW-1:0] last_count_o  // over-threshold samples of the last window
);

  localparam int unsigned MagW = RawW;
  localparam logic [AgcW-1:0] CodeMax = '1;

  logic [AgcCountW-1:0]           count_q;
  logic [AgcCountW-1:0]           samples_q;
  logic                           window_end_q;
  logic                           wrap_q;  // the window ended in the clock before
  logic [     AgcW-1:0]           gain_q;

  // STATISTICS
  logic [    Rails-1:0][MagW-1:0] magnitude;
  logic [     MagW-1:0]           peak;
  logic                           over;
  logic [AgcCountW-1:0]           count_next;
  logic [AgcCountW-1:0]           samples_next;
  logic                           window_end;

  always_comb begin
    for (int rail = 0; rail < Rails; rail++) begin
      magnitude[rail] = raw_i[rail][RawW-1] ? -raw_i[rail] : raw_i[rail];
    end
  end

  assign peak         = magnitude[0] > magnitude[1] ? magnitude[0] : magnitude[1];
  assign over         = !absent_i && peak > MagW'(thresh_i);
  assign count_next   = count_q + AgcCountW'(over);
  assign samples_next = samples_q + 1'b1;
  assign window_end   = samples_next >= window_i;

  // A window that ends is closed in slot 1, from the registered end, so the
  // window compare drives two flops instead of the load of 72.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      samples_q    <= '0;
      window_end_q <= 1'b0;
      wrap_q       <= 1'b0;
      last_count_o <= '0;
    end else begin
      wrap_q <= slot_first_i && valid_i && window_end;
      if (wrap_q) begin
        count_q      <= '0;
        samples_q    <= '0;
        last_count_o <= count_q;
      end else if (slot_first_i && valid_i) begin
        window_end_q <= window_end;
        count_q      <= count_next;
        samples_q    <= samples_next;
      end
    end
  end

  // CONTROLLER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= AgcCodeReset;
    end else if (slot_last_i) begin
      if (manual_i) begin
        gain_q <= manual_code_i;
      end else if (window_end_q) begin
        if (last_count_o > high_i && gain_q != '0) begin
          gain_q <= gain_q - 1'b1;
        end else if (last_count_o < low_i && gain_q != CodeMax) begin
          gain_q <= gain_q + 1'b1;
        end
      end
    end
  end

  assign gain_o = gain_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !manual_i |=> gain_q == $past(
      gain_q
  ) || gain_q == $past(
      gain_q
  ) + 1'b1 || gain_q == $past(
      gain_q
  ) - 1'b1)
  else $error("automatic gain moved by more than one step");

  assert property (@(posedge clk) disable iff (!rst_n) gain_q != $past(
      gain_q
  ) |-> $past(
      slot_last_i
  ))
  else $error("gain code changed inside a period");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= samples_q)
  else $error("more samples over the threshold than in the window");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
