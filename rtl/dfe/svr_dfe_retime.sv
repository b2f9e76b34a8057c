// Retimes the strobed port samples of one band onto the sample period.
module svr_dfe_retime
  import svr_pkg::*;
  import svr_dfe_pkg::ExtraW;
(
    input logic clk,
    input logic rst_n,
    input logic slot_last_i, // last clock of the period

    input logic            valid_i,
    input logic [RawW-1:0] i_i,
    input logic [RawW-1:0] q_i,

    output logic              valid_o,    // a whole period has passed since reset
    output logic [  RawW-1:0] i_o,
    output logic [  RawW-1:0] q_o,
    output logic              absent_o,   // no strobe, the sample is a blanked zero
    output logic              missing_o,  // absent after the first strobe, a slip
    output logic [ExtraW-1:0] extra_o,    // strobes dropped in the period
    output logic              slip_o
);

  logic              started_q;  // a strobe was seen since reset
  logic              seen_q;  // a strobe was taken in this period
  logic [  RawW-1:0] hold_i_q;
  logic [  RawW-1:0] hold_q_q;
  logic [ExtraW-1:0] extra_q;

  logic              take;
  logic              drop;
  logic [ExtraW-1:0] extra_total;
  logic              absent;
  logic              missing;

  assign take        = valid_i && !seen_q;
  assign drop        = valid_i && seen_q;
  assign extra_total = extra_q + ExtraW'(drop);
  assign absent      = !seen_q && !valid_i;
  assign missing     = absent && started_q;

  // CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      seen_q    <= 1'b0;
      hold_i_q  <= '0;
      hold_q_q  <= '0;
      extra_q   <= '0;
    end else begin
      if (valid_i) begin
        started_q <= 1'b1;
      end
      if (take) begin
        hold_i_q <= i_i;
        hold_q_q <= q_i;
      end
      if (slot_last_i) begin
        seen_q  <= 1'b0;
        extra_q <= '0;
      end else begin
        seen_q  <= seen_q || valid_i;
        extra_q <= extra_total;
      end
    end
  end

  // PERIOD OUTPUT
  // A strobe in the last clock of the period goes straight to the output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o   <= 1'b0;
      i_o       <= '0;
      q_o       <= '0;
      absent_o  <= 1'b1;
      missing_o <= 1'b0;
      extra_o   <= '0;
      slip_o    <= 1'b0;
    end else begin
      slip_o <= slot_last_i && (missing || extra_total != '0);
      if (slot_last_i) begin
        valid_o   <= 1'b1;
        i_o       <= take ? i_i : (seen_q ? hold_i_q : '0);
        q_o       <= take ? q_i : (seen_q ? hold_q_q : '0);
        absent_o  <= absent;
        missing_o <= missing;
        extra_o   <= extra_total;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) slot_last_i |=> !slot_last_i)
  else $error("period shorter than two clocks");

  assert property (@(posedge clk) disable iff (!rst_n) slot_last_i |-> extra_total < ExtraW'(3))
  else $error("more than two strobes dropped in one period");

  assert property (@(posedge clk) disable iff (!rst_n) missing_o |-> absent_o)
  else $error("missing sample that was not absent");

  assert property (@(posedge clk) disable iff (!rst_n) absent_o |-> i_o == '0 && q_o == '0)
  else $error("absent sample is not zero");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
