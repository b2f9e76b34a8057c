// DC removal and pulse blanking of one band.
module svr_dfe_front
  import svr_pkg::*;
  import svr_dfe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_mid_i,
    input logic slot_last_i,

    input logic [Rails-1:0][RawW-1:0] raw_i,
    input logic                       absent_i,

    input logic                dc_enable_i,
    input logic [DcShiftW-1:0] dc_shift_i,
    input logic                blank_enable_i,
    input logic [   HoldW-1:0] blank_hold_i,
    input logic [ ThreshW-1:0] blank_thresh_i,

    output logic [Rails-1:0][FrontW-1:0] x_o,
    output logic                         blank_o,
    output logic                         pulse_o,  // decision clock of a pulse-blanked sample
    output logic [Rails-1:0][DcAccW-1:0] dc_o
);

  localparam int unsigned ErrorW = DcAccW + 1;
  localparam int unsigned RoundShift = DcFracW - FracW;
  localparam logic signed [ErrorW-1:0] RoundHalf = ErrorW'(1) <<< (RoundShift - 1);

  logic signed [  DcAccW-1:0] acc_q     [Rails];
  logic signed [DcRoundW-1:0] dc_round_q[Rails];
  logic signed [  FrontW-1:0] diff_q    [Rails];
  logic signed [  ErrorW-1:0] step_q    [Rails];  // integrator step
  logic                       absent_q;
  logic        [   HoldW-1:0] hold_q;

  // SUBTRACT
  logic signed [  FrontW-1:0] diff      [Rails];
  logic signed [  ErrorW-1:0] error     [Rails];
  logic signed [  ErrorW-1:0] step      [Rails];

  always_comb begin
    for (int rail = 0; rail < Rails; rail++) begin
      diff[rail]  = FrontW'($signed({raw_i[rail], FracW'(0)})) - FrontW'(dc_round_q[rail]);
      error[rail] = ErrorW'($signed({raw_i[rail], DcFracW'(0)})) - ErrorW'(acc_q[rail]);
      step[rail]  = error[rail] >>> dc_shift_i;
    end
  end

  // These are read only in slot 1, so they load in every clock. An enable
  // would hang some eighty flops of each band on the slot 0 flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q   <= '{default: '0};
      step_q   <= '{default: '0};
      absent_q <= 1'b1;
    end else begin
      diff_q   <= diff;
      step_q   <= step;
      absent_q <= absent_i;
    end
  end

  // BLANK DECISION
  logic [ Rails-1:0][FrontW-1:0] magnitude;
  logic [FrontW-1:0]             peak;
  logic                          over;
  logic                          pulse;
  logic                          blanked;
  logic [ HoldW-1:0]             hold_next;

  always_comb begin
    for (int rail = 0; rail < Rails; rail++) begin
      magnitude[rail] = diff_q[rail][FrontW-1] ? -diff_q[rail] : diff_q[rail];
    end
  end

  assign peak    = magnitude[0] > magnitude[1] ? magnitude[0] : magnitude[1];
  assign over    = !absent_q && peak > FrontW'(blank_thresh_i);
  assign pulse   = blank_enable_i && (over || hold_q != '0);
  assign blanked = pulse || absent_q;
  assign pulse_o = slot_mid_i && pulse;

  always_comb begin
    if (!blank_enable_i) begin
      hold_next = '0;
    end else if (over) begin
      hold_next = blank_hold_i;
    end else if (hold_q != '0) begin
      hold_next = hold_q - 1'b1;
    end else begin
      hold_next = '0;
    end
  end

  // INTEGRATOR
  // A blanked sample leaves the estimate alone, so pulses do not pull it.
  logic signed [ErrorW-1:0] acc_sum[Rails];

  always_comb begin
    for (int rail = 0; rail < Rails; rail++) begin
      acc_sum[rail] = ErrorW'(acc_q[rail]) + step_q[rail];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= '0;
      acc_q   <= '{default: '0};
      x_o     <= '0;
      blank_o <= 1'b1;
    end else if (slot_mid_i) begin
      hold_q  <= hold_next;
      blank_o <= blanked;
      for (int rail = 0; rail < Rails; rail++) begin
        x_o[rail] <= blanked ? '0 : diff_q[rail];
        if (!dc_enable_i) begin
          acc_q[rail] <= '0;
        end else if (!blanked) begin
          acc_q[rail] <= DcAccW'(acc_sum[rail]);
        end
      end
    end
  end

  // ROUNDED ESTIMATE
  logic signed [ErrorW-1:0] acc_half[Rails];

  always_comb begin
    for (int rail = 0; rail < Rails; rail++) begin
      acc_half[rail] = ErrorW'(acc_q[rail]) + RoundHalf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_round_q <= '{default: '0};
    end else if (slot_last_i) begin
      for (int rail = 0; rail < Rails; rail++) begin
        dc_round_q[rail] <= acc_half[rail][RoundShift+:DcRoundW];
      end
    end
  end

  for (genvar rail = 0; rail < Rails; rail++) begin : g_dc
    assign dc_o[rail] = acc_q[rail];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic signed [ErrorW-1:0] AccLow = -(ErrorW'(8) <<< DcFracW);
  localparam logic signed [ErrorW-1:0] AccHigh = ErrorW'(7) <<< DcFracW;

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  for (genvar rail = 0; rail < Rails; rail++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        ErrorW'(acc_q[rail]) >= AccLow && ErrorW'(acc_q[rail]) <= AccHigh)
    else $error("DC estimate outside the input range");

    assert property (@(posedge clk) disable iff (!rst_n) blank_o |-> x_o[rail] == '0)
    else $error("blanked sample is not zero");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_mid_i && !blank_enable_i |=> hold_q == '0)
  else $error("blank hold kept while blanking is off");

  assert property (@(posedge clk) disable iff (!rst_n) pulse_o |-> blank_enable_i)
  else $error("pulse blanked while blanking is off");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
