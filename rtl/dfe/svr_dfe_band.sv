// Front-end chain of one band, from the port strobe to the requantized sample.
module svr_dfe_band
  import svr_pkg::*;
  import svr_dfe_pkg::*;
#(
    parameter type smp_t = svr_smp_t
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SlotW-1:0] slot_i,

    input  logic            smp_valid_i,
    input  logic [RawW-1:0] smp_i_i,
    input  logic [RawW-1:0] smp_q_i,
    output logic [AgcW-1:0] agc_gain_o,
    output smp_t            smp_o,
    output logic            slip_o,

    input  logic                  reg_access_i,
    input  logic                  reg_write_i,
    input  logic [RegOffsetW-1:0] reg_offset_i,
    input  logic [  RegDataW-1:0] reg_wdata_i,
    input  logic [RegDataW/8-1:0] reg_strb_i,
    output logic [  RegDataW-1:0] reg_rdata_o,
    output logic                  reg_error_o
);

  localparam int unsigned QuantSumW = ProdW - ScaleShift;
  localparam logic signed [QuantSumW-1:0] CodeHigh = QuantSumW'(3);
  localparam logic signed [QuantSumW-1:0] CodeLow = -QuantSumW'(4);
  localparam logic signed [BiasW-1:0] NotchBias = BiasW'(1) <<< (ZeroFracW - 1);
  localparam int unsigned ResidueW = ScaleShift;  // requantization error, one step wide

  // SLOTS
  // Each stage owns one clock of the period. The shared multiplier takes the
  // first notch in slot 0, the second in slot 1 and the requantizer in slot 2.
  // The slot is decoded a clock early into local flops, because it selects
  // most of the band and would otherwise fan out straight from the timebase.
  logic [SlotsPerSample-1:0] slot_q;  // one-hot slot of this clock
  logic                      slot_first;
  logic                      slot_mid;
  logic                      slot_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= SlotsPerSample'(1);
    end else begin
      slot_q[0] <= slot_i == SlotW'(2);
      slot_q[1] <= slot_i == SlotW'(0);
      slot_q[2] <= slot_i == SlotW'(1);
    end
  end

  assign slot_first = slot_q[0];
  assign slot_mid   = slot_q[1];
  assign slot_last  = slot_q[2];

  // SETTINGS
  svr_dfe_cfg_t                              cfg;
  logic                                      missing;
  logic         [    ExtraW-1:0]             extra;
  logic                                      pulse;
  logic         [     Rails-1:0][DcAccW-1:0] dc;
  logic         [NumNotches-1:0][ ZeroW-1:0] zero_re;
  logic         [NumNotches-1:0][ ZeroW-1:0] zero_im;
  logic         [ AgcCountW-1:0]             last_count;

  svr_dfe_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .access_i    (reg_access_i),
      .write_i     (reg_write_i),
      .offset_i    (reg_offset_i),
      .wdata_i     (reg_wdata_i),
      .strb_i      (reg_strb_i),
      .rdata_o     (reg_rdata_o),
      .error_o     (reg_error_o),
      .cfg_o       (cfg),
      .missing_i   (slot_first && missing),
      .extra_i     (slot_first ? extra : '0),
      .pulse_i     (pulse),
      .dc_i        (dc),
      .zero_re_i   (zero_re),
      .zero_im_i   (zero_im),
      .gain_i      (agc_gain_o),
      .last_count_i(last_count)
  );

  // RETIMING
  logic [Rails-1:0][RawW-1:0] raw;
  logic                       raw_valid;
  logic                       absent;

  svr_dfe_retime u_retime (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_last_i(slot_last),
      .valid_i    (smp_valid_i),
      .valid_o    (raw_valid),
      .i_i        (smp_i_i),
      .q_i        (smp_q_i),
      .i_o        (raw[0]),
      .q_o        (raw[1]),
      .absent_o   (absent),
      .missing_o  (missing),
      .extra_o    (extra),
      .slip_o     (slip_o)
  );

  // GAIN CONTROL
  svr_dfe_agc u_agc (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_first_i (slot_first),
      .slot_last_i  (slot_last),
      .valid_i      (raw_valid),
      .raw_i        (raw),
      .absent_i     (absent),
      .manual_i     (cfg.agc_manual),
      .manual_code_i(cfg.agc_code),
      .thresh_i     (cfg.agc_thresh),
      .window_i     (cfg.agc_window),
      .low_i        (cfg.agc_low),
      .high_i       (cfg.agc_high),
      .gain_o       (agc_gain_o),
      .last_count_o (last_count)
  );

  // DC REMOVAL AND BLANKING
  logic [Rails-1:0][FrontW-1:0] front;
  logic                         front_blank;

  svr_dfe_front u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_mid_i    (slot_mid),
      .slot_last_i   (slot_last),
      .raw_i         (raw),
      .absent_i      (absent),
      .dc_enable_i   (cfg.dc_enable),
      .dc_shift_i    (cfg.dc_shift),
      .blank_enable_i(cfg.blank_enable),
      .blank_hold_i  (cfg.blank_hold),
      .blank_thresh_i(cfg.blank_thresh),
      .x_o           (front),
      .blank_o       (front_blank),
      .pulse_o       (pulse),
      .dc_o          (dc)
  );

  // NOTCHES
  // The cascade output is the error of both notches. It holds the sample that
  // left the second notch in slot 0, so both gradients are taken in slot 1,
  // and the first notch's zero lags its own output by one more sample.
  logic [NumNotches-1:0][FilterW-1:0] state_next_re;
  logic [NumNotches-1:0][FilterW-1:0] state_next_im;
  logic [NumNotches:0][NotchW-1:0] chain_re;  // index 0 is the notch input
  logic [NumNotches:0][NotchW-1:0] chain_im;
  logic [NumNotches:0] chain_blank;
  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;
  logic signed [ProdW-1:0] pole_re;
  logic signed [ProdW-1:0] pole_im;
  logic [NumNotches-1:0] operand;
  logic [NumNotches-1:0] finish;

  assign chain_re[0]    = NotchW'($signed(front[0]));
  assign chain_im[0]    = NotchW'($signed(front[1]));
  assign chain_blank[0] = front_blank;
  assign operand        = {slot_mid, slot_first};
  assign finish         = {slot_first, slot_last};

  for (genvar notch = 0; notch < NumNotches; notch++) begin : g_notch
    svr_dfe_notch u_notch (
        .clk            (clk),
        .rst_n          (rst_n),
        .operand_i      (operand[notch]),
        .finish_i       (finish[notch]),
        .enable_i       (cfg.notch[notch].enable),
        .step_i         (cfg.notch[notch].step),
        .zero_re_o      (zero_re[notch]),
        .zero_im_o      (zero_im[notch]),
        .state_next_re_o(state_next_re[notch]),
        .state_next_im_o(state_next_im[notch]),
        .prod_re_i      (prod_re),
        .prod_im_i      (prod_im),
        .pole_re_i      (pole_re),
        .pole_im_i      (pole_im),
        .x_re_i         (chain_re[notch]),
        .x_im_i         (chain_im[notch]),
        .blank_i        (chain_blank[notch]),
        .y_re_o         (chain_re[notch+1]),
        .y_im_o         (chain_im[notch+1]),
        .blank_o        (chain_blank[notch+1]),
        .error_valid_i  (slot_mid),
        .error_re_i     (chain_re[NumNotches]),
        .error_im_i     (chain_im[NumNotches])
    );
  end

  // SHARED MULTIPLIER
  // The data operands are registered in the clock before the multiplier takes
  // them, from the pole state as it is loaded, so the slot select does not sit
  // in front of the partial products. Pole and bias are picked in the operand
  // clock, because a register write taken in slot 2 must apply to the sample
  // that the first notch takes next.
  logic        [   ScaleW-1:0] scale_q;  // scale of the sample at the multiplier
  logic signed [   NotchW-1:0] quant_re;
  logic signed [   NotchW-1:0] quant_im;
  logic signed [OperandAW-1:0] mul_a_re_q;
  logic signed [OperandAW-1:0] mul_a_im_q;
  logic signed [OperandBW-1:0] mul_b_re_q;
  logic signed [OperandBW-1:0] mul_b_im_q;
  logic signed [    BiasW-1:0] mul_bias_re;
  logic signed [    BiasW-1:0] mul_bias_im;
  logic        [    PoleW-1:0] mul_pole;

  // Requantization error of the last unblanked sample, per rail
  logic signed [ ResidueW-1:0] residue_q                                         [Rails];

  assign quant_re = chain_re[NumNotches];
  assign quant_im = chain_im[NumNotches];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_re_q <= '0;
      mul_a_im_q <= '0;
      mul_b_re_q <= '0;
      mul_b_im_q <= '0;
    end else if (slot_last) begin
      mul_a_re_q <= zero_re[0];
      mul_a_im_q <= zero_im[0];
      mul_b_re_q <= state_next_re[0];
      mul_b_im_q <= state_next_im[0];
    end else if (slot_first) begin
      mul_a_re_q <= zero_re[1];
      mul_a_im_q <= zero_im[1];
      mul_b_re_q <= state_next_re[1];
      mul_b_im_q <= state_next_im[1];
    end else begin
      mul_a_re_q <= OperandAW'(scale_q);
      mul_a_im_q <= '0;
      mul_b_re_q <= OperandBW'(quant_re);
      mul_b_im_q <= OperandBW'(quant_im);
    end
  end

  always_comb begin
    if (slot_first) begin
      mul_bias_re = NotchBias;
      mul_bias_im = NotchBias;
      mul_pole    = cfg.notch[0].pole;
    end else if (slot_mid) begin
      mul_bias_re = NotchBias;
      mul_bias_im = NotchBias;
      mul_pole    = cfg.notch[1].pole;
    end else begin
      mul_bias_re = BiasW'(residue_q[0]);
      mul_bias_im = BiasW'(residue_q[1]);
      mul_pole    = '0;
    end
  end

  svr_dfe_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .a_re_i   (mul_a_re_q),
      .a_im_i   (mul_a_im_q),
      .b_re_i   (mul_b_re_q),
      .b_im_i   (mul_b_im_q),
      .bias_re_i(mul_bias_re),
      .bias_im_i(mul_bias_im),
      .pole_i   (mul_pole),
      .prod_re_o(prod_re),
      .prod_im_o(prod_im),
      .pole_re_o(pole_re),
      .pole_im_o(pole_im)
  );

  // REQUANTIZATION
  // The scale is delayed by one period, so a sample meets the scale that was
  // in force when it entered the notches, as every other setting does.
  // The error of each sample is added to the next product through the
  // multiplier's bias. A port that delivers only a few levels otherwise
  // leaves a DC on the bus that the DC removal in front cannot see.
  typedef struct packed {
    logic [QuantW-1:0]   code;
    logic                clipped;
    logic [ResidueW-1:0] residue;
  } quant_t;

  function automatic quant_t requantize(logic signed [ProdW-1:0] product);
    logic signed [QuantSumW-1:0] level;
    quant_t result;
    level          = QuantSumW'(product >>> ScaleShift);
    result.code    = QuantW'(level);
    result.clipped = 1'b0;
    result.residue = {~product[ScaleShift-1], product[ScaleShift-2:0]};
    if (level > CodeHigh) begin
      result.code    = QuantW'(CodeHigh);
      result.clipped = 1'b1;
    end else if (level < CodeLow) begin
      result.code    = QuantW'(CodeLow);
      result.clipped = 1'b1;
    end
    return result;
  endfunction

  quant_t quant_re_d;
  quant_t quant_im_d;
  logic   quant_blank_q;
  smp_t   quant_q;

  assign quant_re_d = requantize(prod_re);
  assign quant_im_d = requantize(prod_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q       <= ScaleReset;
      quant_blank_q <= 1'b1;
      residue_q     <= '{default: '0};
      quant_q       <= '0;
      quant_q.blank <= 1'b1;
      smp_o         <= '0;
      smp_o.blank   <= 1'b1;
    end else begin
      if (slot_last) begin
        scale_q       <= cfg.scale;
        quant_blank_q <= chain_blank[NumNotches];
        smp_o         <= quant_q;
      end
      if (slot_mid) begin
        quant_q.blank <= quant_blank_q;
        quant_q.i     <= quant_blank_q ? '0 : quant_re_d.code;
        quant_q.q     <= quant_blank_q ? '0 : quant_im_d.code;
        if (!quant_blank_q) begin
          residue_q[0] <= quant_re_d.clipped ? '0 : quant_re_d.residue;
          residue_q[1] <= quant_im_d.clipped ? '0 : quant_im_d.residue;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) slot_i < SlotW'(SlotsPerSample))
  else $error("slot out of range");

  // The local slot is decoded from the slot of the clock before, so this also
  // checks that the timebase advances one slot per clock.
  assert property (@(posedge clk) disable iff (!rst_n) slot_q == SlotsPerSample'(1) << slot_i)
  else $error("local slot out of step with the timebase");

  assert property (@(posedge clk) disable iff (!rst_n) !$past(slot_last) |-> $stable(smp_o))
  else $error("output sample changed inside a period");

  assert property (@(posedge clk) disable iff (!rst_n)
      smp_o.blank |-> smp_o.i == '0 && smp_o.q == '0)
  else $error("blanked output sample is not zero");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
