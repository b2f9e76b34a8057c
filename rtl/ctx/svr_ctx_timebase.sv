// Sample counter, slot counter, TIC generator and the timebase registers.
module svr_ctx_timebase #(
    parameter type time_t = svr_pkg::svr_time_t,
    parameter int unsigned Channels = svr_pkg::MaxChannels,
    localparam int unsigned SampleW = svr_pkg::SampleW,
    localparam int unsigned DataW = svr_pkg::RegDataW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output time_t                time_o,
    output logic                 tic_next_o,    // a TIC sample starts in the next clock
    output logic                 tic_start_o,   // first clock of a TIC sample
    output logic                 tic_near_o,    // the next TIC sample is one of the next two
    output logic  [ SampleW-1:0] tic_sample_o,
    output logic  [   DataW-1:0] tic_seq_o,
    output logic  [Channels-1:0] meas_en_o,
    input  logic                 access_i,
    input  logic                 write_i,
    input  logic  [         3:0] index_i,
    input  logic  [   DataW-1:0] wdata_i,
    input  logic  [ DataW/8-1:0] strb_i,
    input  logic  [ SampleW-1:0] sample_i,      // sample of the access handshake
    input  logic  [   DataW-1:0] slew_drops_i,
    input  logic  [   DataW-1:0] overruns_i,
    output logic  [   DataW-1:0] rdata_o,
    output logic                 error_o
);

  import svr_ctx_pkg::MinTicPeriod;

  localparam logic [svr_pkg::SlotW-1:0] LastSlot = svr_pkg::SlotW'(svr_pkg::SlotsPerSample - 1);
  localparam logic [DataW-1:0] PeriodReset = DataW'(32736);
  localparam int unsigned EnableW = 64;

  typedef enum logic [3:0] {
    RegSampleLo  = 4'd0,
    RegSampleHi  = 4'd1,
    RegTicPeriod = 4'd2,
    RegTicCtrl   = 4'd3,
    RegTicSeq    = 4'd4,
    RegMeasEnLo  = 4'd5,
    RegMeasEnHi  = 4'd6,
    RegSlewDrops = 4'd7,
    RegOverruns  = 4'd10
  } reg_e;

  logic [svr_pkg::SlotW-1:0] slot_q;
  logic [       SampleW-1:0] sample_q;
  logic [       SampleW-1:0] sample_next;
  logic                      tic_q;
  logic                      tic_start_q;
  logic                      tic_fire;
  logic                      enable_q;
  logic [         DataW-1:0] period_q;
  logic [         DataW-1:0] countdown_q;  // sample ends before the one that leads into the TIC
  logic [         DataW-1:0] reload_q;  // period less one
  logic [         DataW-1:0] reload_late_q;  // period less two
  logic [       SampleW-1:0] tic_sample_q;
  logic [         DataW-1:0] seq_q;
  logic [      Channels-1:0] meas_en_q;
  logic [              15:0] sample_hi_q;
  logic [       EnableW-1:0] meas_en_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // bits above the last channel are dropped
  logic [       EnableW-1:0] meas_en_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [         DataW-1:0] period_merged;
  logic                      period_short;
  reg_e                      index;
  logic                      write_period;
  logic                      write_ctrl;
  logic                      write_en_lo;
  logic                      write_en_hi;
  logic                      enable_rise;

  function automatic logic [DataW-1:0] merge_bytes(
      logic [DataW-1:0] old_word, logic [DataW-1:0] new_word, logic [DataW/8-1:0] strb);
    logic [DataW-1:0] merged;
    for (int unsigned lane = 0; lane < DataW / 8; lane++) begin
      merged[lane*8+:8] = strb[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
    end
    return merged;
  endfunction

  // REGISTER DECODE
  assign index         = reg_e'(index_i);
  assign meas_en_wide  = EnableW'(meas_en_q);
  assign period_merged = merge_bytes(period_q, wdata_i, strb_i);
  assign period_short  = period_merged < DataW'(MinTicPeriod);
  assign write_period  = access_i && write_i && index == RegTicPeriod && !period_short;
  assign write_ctrl    = access_i && write_i && index == RegTicCtrl && strb_i[0];
  assign write_en_lo   = access_i && write_i && index == RegMeasEnLo;
  assign write_en_hi   = access_i && write_i && index == RegMeasEnHi;
  assign enable_rise   = write_ctrl && wdata_i[0] && !enable_q;

  always_comb begin
    meas_en_merged = meas_en_wide;
    if (write_en_lo) begin
      meas_en_merged[31:0] = merge_bytes(meas_en_wide[31:0], wdata_i, strb_i);
    end else if (write_en_hi) begin
      meas_en_merged[63:32] = merge_bytes(meas_en_wide[63:32], {16'd0, wdata_i[15:0]}, strb_i);
    end
  end

  always_comb begin
    rdata_o = '0;
    error_o = 1'b0;
    case (index)
      RegSampleLo:  rdata_o = sample_i[31:0];
      RegSampleHi:  rdata_o = {16'd0, sample_hi_q};
      RegTicPeriod: begin
        rdata_o = period_q;
        error_o = write_i && period_short;
      end
      RegTicCtrl:   rdata_o = {31'd0, enable_q};
      RegTicSeq:    rdata_o = seq_q;
      RegMeasEnLo:  rdata_o = meas_en_wide[31:0];
      RegMeasEnHi:  rdata_o = {16'd0, meas_en_wide[47:32]};
      RegSlewDrops: rdata_o = slew_drops_i;
      RegOverruns:  rdata_o = overruns_i;
      default:      ;
    endcase
  end

  // TIME
  assign sample_next = sample_q + 1'b1;
  assign tic_fire    = enable_q && slot_q == LastSlot && countdown_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q   <= '0;
      sample_q <= '0;
    end else if (slot_q == LastSlot) begin
      slot_q   <= '0;
      sample_q <= sample_next;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // TIC GENERATOR
  // A countdown of sample ends replaces a compare against an absolute TIC
  // sample, so no wide adder sits in front of the schedule. An enabling
  // write lands in the clock after its handshake. In slot 1 that is still
  // the handshake sample with its end to come, in slot 2 or 0 that end is
  // already counted, hence the two reload values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tic_q         <= 1'b0;
      tic_start_q   <= 1'b0;
      enable_q      <= 1'b0;
      countdown_q   <= '0;
      reload_q      <= '0;
      reload_late_q <= '0;
      tic_sample_q  <= '0;
      seq_q         <= '0;
    end else begin
      reload_q      <= period_q - 1'b1;
      reload_late_q <= period_q - DataW'(2);
      tic_start_q   <= tic_fire;

      if (enable_q && slot_q == LastSlot) begin
        countdown_q <= (countdown_q == '0) ? reload_q : countdown_q - 1'b1;
      end

      if (tic_fire) begin
        tic_q        <= 1'b1;
        tic_sample_q <= sample_next;
        seq_q        <= seq_q + 1'b1;
      end else if (slot_q == LastSlot) begin
        tic_q <= 1'b0;
      end

      if (write_ctrl) begin
        enable_q <= wdata_i[0];
      end
      if (enable_rise) begin
        countdown_q <= (slot_q == svr_pkg::SlotW'(1)) ? reload_q : reload_late_q;
        seq_q       <= '0;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q    <= PeriodReset;
      meas_en_q   <= '0;
      sample_hi_q <= '0;
    end else begin
      if (write_period) begin
        period_q <= period_merged;
      end
      if (write_en_lo || write_en_hi) begin
        meas_en_q <= meas_en_merged[Channels-1:0];
      end
      if (access_i && !write_i && index == RegSampleLo) begin
        sample_hi_q <= sample_i[47:32];
      end
    end
  end

  // OUTPUTS
  always_comb begin
    time_o        = '0;
    time_o.sample = sample_q;
    time_o.slot   = slot_q;
    time_o.tic    = tic_q;
  end

  assign tic_next_o   = tic_fire;
  assign tic_start_o  = tic_start_q;
  assign tic_near_o   = enable_q && countdown_q[DataW-1:1] == '0;
  assign tic_sample_o = tic_sample_q;
  assign tic_seq_o    = seq_q;
  assign meas_en_o    = meas_en_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_q < svr_pkg::SlotW'(svr_pkg::SlotsPerSample))
  else $error("slot counter out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      tic_start_o |-> time_o.tic && time_o.slot == '0)
  else $error("TIC start pulse outside the first clock of a TIC sample");

  assert property (@(posedge clk) disable iff (!rst_n)
      tic_start_o |-> time_o.sample == tic_sample_o)
  else $error("TIC sample register disagrees with the timebase");

  assert property (@(posedge clk) disable iff (!rst_n) time_o.tic && time_o.slot != '0 |-> $past(
      time_o.tic
  ))
  else $error("TIC flag not held for the whole sample period");

  assert property (@(posedge clk) disable iff (!rst_n)
      enable_q |-> period_q >= DataW'(MinTicPeriod))
  else $error("TIC period below the supported minimum");

  assert property (@(posedge clk) disable iff (!rst_n) access_i |-> sample_i == $past(sample_q))
  else $error("timebase access more than a clock after its handshake");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
