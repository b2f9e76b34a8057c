// Capture side of the resampler: step reciprocal, input history, output schedule and buffer writes.
module svr_rsmp_capture
  import svr_rsmp_pkg::*;
#(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter type time_t = svr_pkg::svr_time_t,
    parameter type smp_t = svr_pkg::svr_smp_t,
    parameter type cap_req_t = svr_pkg::svr_cap_req_t,
    parameter type cap_rsp_t = svr_pkg::svr_cap_rsp_t,
    localparam int unsigned WordAddrW = Cfg.FftLog2Max - 1,
    localparam int unsigned WordW = 4 * 2 * StoreW
) (
    input  logic                     clk,
    input  logic                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the TIC flag is not needed here
    input  time_t                    time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  smp_t                     smp_i       [Cfg.Bands],
    input  logic                     start_i,                  // request taken
    input  cap_req_t                 cap_i,
    output logic                     idle_o,
    output logic                     done_o,
    output cap_rsp_t                 rsp_o,
    output logic                     write_o,
    output logic     [WordAddrW-1:0] write_addr_o,
    output logic     [    WordW-1:0] write_data_o
);

  localparam int unsigned SampleW = svr_pkg::SampleW;
  localparam int unsigned CountW = svr_pkg::CapIndexW;
  localparam int unsigned SlotW = svr_pkg::SlotW;
  localparam int unsigned Bands = Cfg.Bands;
  localparam int unsigned BandW = svr_pkg::BandW;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = 2 * StoreW;
  localparam int unsigned DivCountW = $clog2(StepW + 1);
  localparam logic [CountW-1:0] CountMax = CountW'(2 << Cfg.FftLog2Max);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(svr_pkg::SlotsPerSample - 1);
  localparam logic [DivisorW-1:0] DivisorMin = DivisorW'(1) << 30;
  localparam logic [DivisorW-1:0] RemainderStart = DivisorW'(1) << 29;  // 2^64 >> StepW
  localparam logic [TimeW-1:0] OneSample = TimeW'(1) << FracW;
  localparam logic [TimeW-1:0] PhaseStart = TimeW'(1) << (FracW - PhaseBits - 1);
  localparam logic [SampleW-1:0] LeadW = SampleW'(LeadSamples);
  localparam logic [SampleW-1:0] CapOffset = SampleW'(LeadSamples - GroupDelay);

  typedef enum logic [1:0] {
    CapIdle  = 2'd0,
    CapLead  = 2'd1,  // reciprocal and history fill
    CapRun   = 2'd2,
    CapDrain = 2'd3
  } state_e;

  // REQUEST
  state_e                   state_q;
  logic     [    BandW-1:0] band_q;
  logic     [          1:0] rate_q;
  logic     [   CountW-1:0] count_q;
  logic     [   CountW-1:0] issued_q;
  logic     [   CountW-1:0] stored_q;
  logic     [  SampleW-1:0] reset_sample_q;
  cap_rsp_t                 rsp_q;
  logic                     done_q;
  logic     [          1:0] rate_in;
  logic     [ DivisorW-1:0] divisor_in;
  logic     [   CountW-1:0] count_in;
  logic                     filter_valid;
  stored_t                  filter_out;
  logic                     filter_busy;
  logic                     write_q;
  logic     [WordAddrW-1:0] write_addr_q;
  logic     [    WordW-1:0] write_data_q;

  // Rate 3 runs as rate 2. From rate 2 up the ratio field holds the fraction
  // of a ratio between one and two, so the integer one is put back here.
  assign rate_in    = (cap_i.rate == 2'd3) ? 2'd2 : cap_i.rate;
  assign divisor_in = {rate_in == 2'd2, cap_i.ratio};
  assign count_in   = (cap_i.count > CountMax) ? CountMax : cap_i.count;

  // STEP RECIPROCAL
  // step = floor(2^64 / divisor) by restoring division, one bit per clock.
  // The divisor is held at 2^30 or more, so the quotient fits 35 bits.
  logic [ DivisorW-1:0] divisor_q;
  logic [ DivisorW-1:0] remainder_q;
  logic [    StepW-1:0] step_q;
  logic [DivCountW-1:0] div_count_q;
  logic [   DivisorW:0] shifted;
  logic                 fits;

  assign shifted = {remainder_q, 1'b0};
  assign fits    = shifted >= {1'b0, divisor_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divisor_q   <= DivisorMin;
      remainder_q <= '0;
      step_q      <= '0;
      div_count_q <= '0;
    end else if (start_i) begin
      divisor_q   <= (divisor_in < DivisorMin) ? DivisorMin : divisor_in;
      remainder_q <= RemainderStart;
      step_q      <= '0;
      div_count_q <= DivCountW'(StepW);
    end else if (div_count_q != '0) begin
      remainder_q <= DivisorW'(fits ? shifted - {1'b0, divisor_q} : shifted);
      step_q      <= {step_q[StepW-2:0], fits};
      div_count_q <= div_count_q - 1'b1;
    end
  end

  // INPUT HISTORY
  // Shifted in the last clock of each period, so issues in slots 0 and 1
  // see x[n] on top during period n + 1.
  level_t [ Taps-1:0] history_q;
  logic   [BandW-1:0] band_used;
  smp_t               picked;
  level_t             level;
  logic               period_end;

  assign band_used  = (Bands > 1) ? band_q : '0;
  assign picked     = smp_i[band_used];
  assign period_end = time_i.slot == LastSlot;

  always_comb begin
    level = '0;
    if (!picked.blank) begin
      level.re = {picked.i, 1'b1};
      level.im = {picked.q, 1'b1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (period_end && state_q != CapIdle) begin
      history_q <= {history_q[Taps-2:0], level};
    end
  end

  // OUTPUT SCHEDULE
  // time_q is u of the next output, rounding half included, less the time
  // of the sample on top of the history, in 2^-32 input samples.
  logic [TimeW-1:0] time_q;
  logic             run_start;
  logic             due;
  logic             issue;
  logic             last_issue;

  assign run_start  = state_q == CapLead && period_end && time_i.sample == reset_sample_q;
  assign due        = time_q[TimeW-1:FracW] == '0;
  assign issue      = state_q == CapRun && !period_end && due;
  assign last_issue = issue && issued_q + 1'b1 == count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= CapIdle;
      band_q         <= '0;
      rate_q         <= '0;
      count_q        <= '0;
      issued_q       <= '0;
      reset_sample_q <= '0;
      rsp_q          <= '0;
      time_q         <= '0;
    end else begin
      unique case (state_q)
        CapIdle: begin
          if (start_i) begin
            state_q          <= CapLead;
            band_q           <= cap_i.band;
            rate_q           <= rate_in;
            count_q          <= count_in;
            issued_q         <= '0;
            reset_sample_q   <= time_i.sample + LeadW;
            rsp_q.t_cap      <= time_i.sample + CapOffset;
            rsp_q.t_cap_frac <= '0;
          end
        end
        CapLead: begin
          if (run_start) begin
            state_q <= (count_q == '0) ? CapDrain : CapRun;
            time_q  <= PhaseStart;
          end
        end
        CapRun: begin
          if (period_end) begin
            time_q <= time_q - OneSample;
          end else if (issue) begin
            time_q   <= time_q + TimeW'(step_q);
            issued_q <= issued_q + 1'b1;
            if (last_issue) begin
              state_q <= CapDrain;
            end
          end
        end
        CapDrain: begin
          if (!filter_busy && !write_q) begin
            state_q <= CapIdle;
          end
        end
        default: state_q <= CapIdle;
      endcase
    end
  end

  // FILTER
  svr_rsmp_filter u_filter (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (issue),
      .rate_i     (rate_q),
      .phase_i    (time_q[FracW-1-:PhaseBits]),
      .history_i  (history_q),
      .out_valid_o(filter_valid),
      .out_o      (filter_out),
      .busy_o     (filter_busy)
  );

  // PACKING
  // Four samples share a word, so every write covers the whole word. The
  // lanes above the last sample of a capture are written as zero.
  logic [      1:0] lane;
  logic             word_end;
  logic [WordW-1:0] word_q;
  logic [WordW-1:0] word_next;

  assign lane     = stored_q[1:0];
  assign word_end = lane == 2'd3 || stored_q + 1'b1 == count_q;

  always_comb begin
    for (int unsigned position = 0; position < Lanes; position++) begin
      if (32'(lane) == position) begin
        word_next[position*LaneW+:LaneW] = filter_out;
      end else if (32'(lane) > position) begin
        word_next[position*LaneW+:LaneW] = word_q[position*LaneW+:LaneW];
      end else begin
        word_next[position*LaneW+:LaneW] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q     <= '0;
      word_q       <= '0;
      write_q      <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
      done_q       <= 1'b0;
    end else begin
      write_q <= 1'b0;
      done_q  <= state_q == CapDrain && !filter_busy && !write_q;
      if (start_i) begin
        stored_q <= '0;
      end else if (filter_valid) begin
        stored_q <= stored_q + 1'b1;
        word_q   <= word_next;
        if (word_end) begin
          write_q      <= 1'b1;
          write_addr_q <= WordAddrW'(stored_q >> 2);
          write_data_q <= word_next;
        end
      end
    end
  end

  assign idle_o       = state_q == CapIdle;
  assign done_o       = done_q;
  assign rsp_o        = rsp_q;
  assign write_o      = write_q;
  assign write_addr_o = write_addr_q;
  assign write_data_o = write_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == CapIdle)
  else $error("capture taken while busy");
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> div_count_q == '0)
  else $error("phase reset before the step reciprocal was ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapRun && period_end |-> time_q >= OneSample)
  else $error("an output of this period was not issued");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issued_q < count_q)
  else $error("more outputs issued than requested");
  assert property (@(posedge clk) disable iff (!rst_n) filter_valid |-> stored_q < count_q)
  else $error("more outputs stored than requested");
  assert property (@(posedge clk) disable iff (!rst_n) done_q |=> !done_q)
  else $error("capture done held for more than one clock");
  assert property (@(posedge clk) disable iff (!rst_n) done_q |-> stored_q == count_q)
  else $error("capture done before every sample was stored");
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CapRun |-> step_q > (1 << 31))
  else $error("step below half an input sample");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
