// Settings, counters and read-back of one band of the sample front end.
module svr_dfe_regs
  import svr_pkg::*;
  import svr_dfe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  access_i,
    input  logic                  write_i,
    input  logic [RegOffsetW-1:0] offset_i,
    input  logic [  RegDataW-1:0] wdata_i,
    input  logic [RegDataW/8-1:0] strb_i,
    output logic [  RegDataW-1:0] rdata_o,
    output logic                  error_o,

    output svr_dfe_cfg_t cfg_o,

    input logic              missing_i,  // slip events, one sample at a time
    input logic [ExtraW-1:0] extra_i,
    input logic              pulse_i,

    input logic [Rails-1:0][DcAccW-1:0] dc_i,
    input logic [NumNotches-1:0][ZeroW-1:0] zero_re_i,
    input logic [NumNotches-1:0][ZeroW-1:0] zero_im_i,
    input logic [AgcW-1:0] gain_i,
    input logic [AgcCountW-1:0] last_count_i
);

  localparam int unsigned DcReadShift = DcFracW - 8;  // read back at 2^-8 LSB
  localparam int unsigned HalfW = RegDataW / 2;
  localparam int unsigned SlipSumW = SlipCountW + 1;

  svr_dfe_cfg_t                   cfg_q;
  logic         [PulseCountW-1:0] blank_count_q;
  logic         [ SlipCountW-1:0] missing_count_q;
  logic         [ SlipCountW-1:0] extra_count_q;

  // BYTE MERGE
  logic         [   RegDataW-1:0] byte_mask;
  logic         [   RegDataW-1:0] current;
  logic         [   RegDataW-1:0] merged;

  always_comb begin
    for (int lane = 0; lane < RegDataW / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{strb_i[lane]}};
    end
  end

  assign merged = (wdata_i & byte_mask) | (current & ~byte_mask);

  // READ AND DECODE
  logic known;

  // The fraction bits below 2^-8 LSB are not read back
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HalfW-1:0] dc_word(logic signed [DcAccW-1:0] acc);
    return HalfW'($signed(acc[DcAccW-1:DcReadShift]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    current = '0;
    known   = 1'b1;
    unique case (offset_i)
      RegDcCtrl: begin
        current[0]    = cfg_q.dc_enable;
        current[11:8] = cfg_q.dc_shift;
      end
      RegDcEst:       current = {dc_word(dc_i[1]), dc_word(dc_i[0])};
      RegBlankCtrl: begin
        current[0]     = cfg_q.blank_enable;
        current[31:16] = cfg_q.blank_hold;
      end
      RegBlankThresh: current[ThreshW-1:0] = cfg_q.blank_thresh;
      RegBlankCount:  current = blank_count_q;
      RegSlipCount:   current = {extra_count_q, missing_count_q};
      RegNotch0Ctrl: begin
        current[0]     = cfg_q.notch[0].enable;
        current[11:8]  = cfg_q.notch[0].step;
        current[18:16] = cfg_q.notch[0].pole;
      end
      RegNotch0Zero:  current = {zero_im_i[0], zero_re_i[0]};
      RegNotch1Ctrl: begin
        current[0]     = cfg_q.notch[1].enable;
        current[11:8]  = cfg_q.notch[1].step;
        current[18:16] = cfg_q.notch[1].pole;
      end
      RegNotch1Zero:  current = {zero_im_i[1], zero_re_i[1]};
      RegQuantScale:  current[ScaleW-1:0] = cfg_q.scale;
      RegAgcCtrl: begin
        current[0]     = cfg_q.agc_manual;
        current[13:8]  = cfg_q.agc_code;
        current[19:16] = cfg_q.agc_thresh;
      end
      RegAgcWindow:   current[AgcCountW-1:0] = cfg_q.agc_window;
      RegAgcLow:      current[AgcCountW-1:0] = cfg_q.agc_low;
      RegAgcHigh:     current[AgcCountW-1:0] = cfg_q.agc_high;
      RegAgcStatus: begin
        current[AgcW-1:0] = gain_i;
        current[31:8]     = last_count_i;
      end
      default:        known = 1'b0;
    endcase
  end

  assign rdata_o = (known && !write_i) ? current : '0;
  assign error_o = !known;

  // SETTINGS
  // Every offset that a write decodes below is known and writable, so the
  // write strobe leaves out the read decode and reaches the enables sooner.
  logic write;

  assign write = access_i && write_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q              <= '0;
      cfg_q.dc_enable    <= 1'b1;
      cfg_q.dc_shift     <= DcShiftReset;
      cfg_q.blank_thresh <= BlankThreshReset;
      for (int notch = 0; notch < NumNotches; notch++) begin
        cfg_q.notch[notch].step <= StepReset;
        cfg_q.notch[notch].pole <= PoleReset;
      end
      cfg_q.scale      <= ScaleReset;
      cfg_q.agc_code   <= AgcCodeReset;
      cfg_q.agc_thresh <= AgcThreshReset;
      cfg_q.agc_window <= AgcWindowReset;
      cfg_q.agc_low    <= AgcLowReset;
      cfg_q.agc_high   <= AgcHighReset;
    end else if (write) begin
      unique case (offset_i)
        RegDcCtrl: begin
          cfg_q.dc_enable <= merged[0];
          cfg_q.dc_shift  <= merged[11:8];
        end
        RegBlankCtrl: begin
          cfg_q.blank_enable <= merged[0];
          cfg_q.blank_hold   <= merged[31:16];
        end
        RegBlankThresh: cfg_q.blank_thresh <= merged[ThreshW-1:0];
        RegNotch0Ctrl: begin
          cfg_q.notch[0].enable <= merged[0];
          cfg_q.notch[0].step   <= merged[11:8];
          cfg_q.notch[0].pole   <= merged[18:16];
        end
        RegNotch1Ctrl: begin
          cfg_q.notch[1].enable <= merged[0];
          cfg_q.notch[1].step   <= merged[11:8];
          cfg_q.notch[1].pole   <= merged[18:16];
        end
        RegQuantScale:  cfg_q.scale <= merged[ScaleW-1:0];
        RegAgcCtrl: begin
          cfg_q.agc_manual <= merged[0];
          cfg_q.agc_code   <= merged[13:8];
          cfg_q.agc_thresh <= merged[19:16];
        end
        RegAgcWindow:   cfg_q.agc_window <= merged[AgcCountW-1:0];
        RegAgcLow:      cfg_q.agc_low <= merged[AgcCountW-1:0];
        RegAgcHigh:     cfg_q.agc_high <= merged[AgcCountW-1:0];
        default:        ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // COUNTERS
  // A write of any value clears a counter. Writes and events never share a
  // clock, because the port takes writes only in the last slot of a period.
  logic                clear_blank;
  logic                clear_slip;
  logic [SlipSumW-1:0] missing_sum;
  logic [SlipSumW-1:0] extra_sum;

  assign clear_blank = write && offset_i == RegBlankCount;
  assign clear_slip  = write && offset_i == RegSlipCount;
  assign missing_sum = SlipSumW'(missing_count_q) + SlipSumW'(missing_i);
  assign extra_sum   = SlipSumW'(extra_count_q) + SlipSumW'(extra_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_count_q   <= '0;
      missing_count_q <= '0;
      extra_count_q   <= '0;
    end else begin
      if (clear_blank) begin
        blank_count_q <= '0;
      end else if (pulse_i && blank_count_q != '1) begin
        blank_count_q <= blank_count_q + 1'b1;
      end
      if (clear_slip) begin
        missing_count_q <= '0;
        extra_count_q   <= '0;
      end else begin
        missing_count_q <= missing_sum[SlipCountW] ? '1 : missing_sum[SlipCountW-1:0];
        extra_count_q   <= extra_sum[SlipCountW] ? '1 : extra_sum[SlipCountW-1:0];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) clear_blank |-> !pulse_i)
  else $error("blank counter cleared in the clock of a blank event");

  assert property (@(posedge clk) disable iff (!rst_n) clear_slip |-> !missing_i && extra_i == '0)
  else $error("slip counter cleared in the clock of a slip event");

  assert property (@(posedge clk) disable iff (!rst_n)
      blank_count_q == '1 && !clear_blank |=> blank_count_q == '1)
  else $error("blank counter wrapped");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
