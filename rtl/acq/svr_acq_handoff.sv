// Handoff words from the found code phase and Doppler, and the fenced start.
module svr_acq_handoff
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter type time_t = svr_time_t,
    parameter type start_req_t = svr_start_req_t,
    parameter type start_rsp_t = svr_start_rsp_t,
    parameter type search_t = acq_search_t,
    parameter type geom_t = acq_geom_t
) (
    input logic  clk,
    input logic  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                       start_i,
    input logic                       attempt_i,    // send the start, else compute the words only
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input search_t                    search_i,
    input geom_t                      geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [   FreqW-1:0] freq_i,
    input logic        [    LagW-1:0] lag_i,
    input logic        [  ValueW-1:0] peak_i,       // row value at the lag
    input logic        [  ValueW-1:0] below_i,      // one sample below it
    input logic        [  ValueW-1:0] above_i,      // one sample above it
    input logic        [CodeLenW-1:0] length_i,
    input logic        [ SampleW-1:0] t_cap_i,
    input logic        [        15:0] t_cap_frac_i,

    output logic       start_valid_o,
    input  logic       start_ready_i,
    output start_req_t start_o,
    input  logic       start_rsp_valid_i,
    input  start_rsp_t start_rsp_i,

    output logic                         done_o,
    output logic                         accepted_o,
    output logic                         late_o,
    output logic        [    RetryW-1:0] retries_o,
    output logic        [      GenW-1:0] gen_o,
    output logic        [   SampleW-1:0] start_sample_o,
    output logic        [     ChipW-1:0] start_chip_o,
    output logic        [ CodeFracW-1:0] start_frac_o,
    output logic        [CarrPhaseW-1:0] carr_inc_o,
    output logic        [ CodeFracW-1:0] code_inc_o,
    output logic signed [    LagFracW:0] lag_frac_o
);

  localparam int unsigned MacAW = 49;
  localparam int unsigned MacBW = 32;
  localparam int unsigned MacRW = 96;
  localparam int unsigned ElapsedW = 48;  // 2^-16 sample
  localparam int unsigned PhaseW = 65;  // 2^-32 chip
  localparam int unsigned HighW = PhaseW - CodeFracW;
  localparam int unsigned LagDivW = ValueW + LagFracW - 1;
  localparam int unsigned FineLagW = LagW + LagFracW + 2;  // signed, 2^-7 sample
  localparam logic signed [LagFracW:0] HalfSample = (LagFracW + 1)'(1 << (LagFracW - 1));

  typedef enum logic [4:0] {
    HandIdle,
    HandCarr,
    HandBase,
    HandCode,
    HandLag,
    HandLagDivide,
    HandLagWait,
    HandOffset,
    HandTime,
    HandSince,
    HandElapsed,
    HandPhase,
    HandChip,
    HandRemainder,
    HandSend,
    HandAnswer,
    HandDone
  } hand_state_e;

  hand_state_e                  state_q;
  logic                         alive_q;
  logic signed [CarrPhaseW-1:0] carr_dopp_q;
  logic        [CarrPhaseW-1:0] carr_inc_q;
  logic        [ CodeFracW-1:0] rate_q;
  logic        [    PhaseW-1:0] offset_q;  // -tau L / N modulo L, 2^-32 chip
  logic        [    PhaseW-1:0] phase_q;
  logic        [   SampleW-1:0] now_q;
  logic        [   SampleW-1:0] start_sample_q;
  logic        [          31:0] since_q;  // samples from T_cap to the start
  logic        [  ElapsedW-1:0] elapsed_q;
  logic        [    ValueW-1:0] lag_diff_q;  // |above - below|
  logic        [    ValueW-1:0] lag_span_q;  // peak over the lower neighbour
  logic                         lag_up_q;  // above over below
  logic                         lag_flat_q;  // peak not above the lower neighbour

  // CODE PHASE FRACTION
  // The vertex of a triangle lies (above - below) / 2 (peak - lower) samples
  // from the lag. Powers stand in for amplitudes, which costs under 0.01
  // sample on a chip eight samples wide. A neighbour at or above the peak
  // puts the vertex half a sample towards that neighbour.
  logic        [    ValueW-1:0] lower;
  logic                         lag_divide_start;
  logic                         lag_divide_done;
  /* verilator lint_off UNUSEDSIGNAL */  // the quotient stays below 2^6 and the remainder is not needed
  logic        [   LagDivW-1:0] lag_quotient;
  logic        [    ValueW-1:0] lag_remainder;
  logic                         lag_divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  FineLagW-1:0] fine_lag;

  assign lower = (above_i > below_i) ? below_i : above_i;
  assign lag_divide_start = state_q == HandLagDivide && lag_diff_q != '0
      && !lag_flat_q && lag_span_q > lag_diff_q;

  svr_acq_divide #(
      .DW(LagDivW),
      .VW(ValueW)
  ) u_lag_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (lag_divide_start),
      .dividend_i (LagDivW'(lag_diff_q) << (LagFracW - 1)),
      .divisor_i  (lag_span_q),
      .busy_o     (lag_divide_busy),
      .done_o     (lag_divide_done),
      .quotient_o (lag_quotient),
      .remainder_o(lag_remainder)
  );

  assign fine_lag = (FineLagW'(1) <<< (32'(geom_i.code_log2) + LagFracW))
      - (FineLagW'({1'b0, lag_i}) <<< LagFracW) - FineLagW'(lag_frac_o);

  // MULTIPLY-ADD
  // Every wide step is one a x b + c on the shared digit multiplier, with
  // its operands chosen by state. Sums and differences use b = 1.
  //   carr     (f x 2^40 / 32,736 + 2^(19 + c)) >> (20 + c), f in 2^-12 bin
  //   carr_inc carr + carrier base
  //   rate     (carr x aid + base x 2^32) >> 32
  //   offset   (2^(n+7) - 2^7 tau - lag fraction) x L << (25 - n)
  //   start    now + margin
  //   since    start - T_cap
  //   elapsed  since x 2^16 + 2^16 - T_cap fraction
  //   phase    (elapsed x rate + offset x 2^16) >> 16
  // The elapsed time runs to Ts + 1, because a start loads its phase in Ts
  // and the channel correlates with it from the next sample.
  logic signed [MacAW-1:0] mac_a;
  logic        [MacBW-1:0] mac_b;
  logic signed [MacRW-1:0] mac_c;
  logic                    mac_state;
  logic                    mac_issued_q;
  logic                    mac_start;
  /* verilator lint_off UNUSEDSIGNAL */  // each step keeps only the bits it needs
  logic                    mac_busy;
  logic        [MacRW-1:0] mac_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    mac_done;
  logic        [      4:0] carr_shift;

  assign carr_shift = 5'd20 + 5'(search_i.coh_log2);

  always_comb begin
    mac_a = '0;
    mac_b = 32'd1;
    mac_c = '0;
    unique case (state_q)
      HandCarr: begin
        mac_a = MacAW'(freq_i);
        mac_b = MacBW'(CarrPerBin);
        mac_c = MacRW'(1) << (carr_shift - 1'b1);
      end
      HandBase: begin
        mac_a = MacAW'(carr_dopp_q);
        mac_c = MacRW'(search_i.carr_base);
      end
      HandCode: begin
        mac_a = MacAW'(carr_dopp_q);
        mac_b = search_i.aid;
        mac_c = MacRW'(search_i.rate_base) << 32;
      end
      HandOffset: begin
        mac_a = MacAW'(fine_lag);
        mac_b = MacBW'(length_i);
      end
      HandTime: begin
        mac_a = $signed({1'b0, now_q});
        mac_c = MacRW'(search_i.margin);
      end
      HandSince: begin
        mac_a = $signed({1'b0, start_sample_q});
        mac_c = -MacRW'(t_cap_i);
      end
      HandElapsed: begin
        mac_a = MacAW'(since_q);
        mac_b = 32'd1 << 16;
        mac_c = MacRW'(17'h10000 - 17'(t_cap_frac_i));
      end
      HandPhase: begin
        mac_a = $signed({1'b0, elapsed_q});
        mac_b = rate_q;
        mac_c = MacRW'(offset_q) << 16;
      end
      default: ;
    endcase
  end

  assign mac_state = state_q inside {HandCarr, HandBase, HandCode, HandOffset, HandTime, HandSince,
      HandElapsed, HandPhase};
  assign mac_start = mac_state && !mac_issued_q;

  svr_acq_mac u_mac (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (mac_start),
      .a_i     (mac_a),
      .b_i     (mac_b),
      .c_i     (mac_c),
      .busy_o  (mac_busy),
      .done_o  (mac_done),
      .result_o(mac_result)
  );

  // REMAINDER
  logic             divide_start;
  logic             divide_done;
  /* verilator lint_off UNUSEDSIGNAL */  // whole code periods and the remainder's top bit are not needed
  logic [  ChipW:0] remainder;
  logic [HighW-1:0] quotient;
  logic             divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign divide_start = state_q == HandChip;

  svr_acq_divide #(
      .DW(HighW),
      .VW(ChipW + 1)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (divide_start),
      .dividend_i (HighW'(phase_q >> CodeFracW)),
      .divisor_i  (length_i),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= HandIdle;
      alive_q        <= 1'b0;
      mac_issued_q   <= 1'b0;
      carr_dopp_q    <= '0;
      carr_inc_q     <= '0;
      rate_q         <= '0;
      offset_q       <= '0;
      phase_q        <= '0;
      now_q          <= '0;
      start_sample_q <= '0;
      since_q        <= '0;
      elapsed_q      <= '0;
      lag_diff_q     <= '0;
      lag_span_q     <= '0;
      lag_up_q       <= 1'b0;
      lag_flat_q     <= 1'b0;
      lag_frac_o     <= '0;
      done_o         <= 1'b0;
      accepted_o     <= 1'b0;
      late_o         <= 1'b0;
      retries_o      <= '0;
      gen_o          <= '0;
      start_sample_o <= '0;
      start_chip_o   <= '0;
      start_frac_o   <= '0;
      carr_inc_o     <= '0;
      code_inc_o     <= '0;
    end else begin
      alive_q <= 1'b1;
      done_o  <= 1'b0;
      if (mac_start) begin
        mac_issued_q <= 1'b1;
      end
      if (mac_done) begin
        mac_issued_q <= 1'b0;
      end
      unique case (state_q)
        HandIdle: begin
          if (start_i) begin
            accepted_o <= 1'b0;
            late_o     <= 1'b0;
            retries_o  <= '0;
            gen_o      <= '0;
            now_q      <= time_i.sample;
            state_q    <= HandCarr;
          end
        end
        HandCarr: begin
          if (mac_done) begin
            carr_dopp_q <= CarrPhaseW'(mac_result >> carr_shift);
            state_q     <= HandBase;
          end
        end
        HandBase: begin
          if (mac_done) begin
            carr_inc_q <= mac_result[CarrPhaseW-1:0];
            state_q    <= HandCode;
          end
        end
        HandCode: begin
          if (mac_done) begin
            rate_q  <= mac_result[32+:CodeFracW];
            state_q <= HandLag;
          end
        end
        HandLag: begin
          lag_up_q   <= above_i > below_i;
          lag_diff_q <= (above_i > below_i) ? above_i - below_i : below_i - above_i;
          lag_span_q <= peak_i - lower;
          lag_flat_q <= peak_i <= lower;
          state_q    <= HandLagDivide;
        end
        HandLagDivide: begin
          if (lag_divide_start) begin
            state_q <= HandLagWait;
          end else begin
            if (lag_diff_q == '0) begin
              lag_frac_o <= '0;
            end else begin
              lag_frac_o <= lag_up_q ? HalfSample : -HalfSample;
            end
            state_q <= HandOffset;
          end
        end
        HandLagWait: begin
          if (lag_divide_done) begin
            lag_frac_o <= lag_up_q ? (LagFracW + 1)'(lag_quotient) : -(LagFracW + 1)'(lag_quotient);
            state_q <= HandOffset;
          end
        end
        HandOffset: begin
          if (mac_done) begin
            offset_q <= PhaseW'(mac_result) << (CodeFracW - LagFracW - 32'(geom_i.code_log2));
            state_q  <= HandTime;
          end
        end
        HandTime: begin
          if (mac_done) begin
            start_sample_q <= mac_result[SampleW-1:0];
            state_q        <= HandSince;
          end
        end
        HandSince: begin
          if (mac_done) begin
            since_q <= mac_result[31:0];
            state_q <= HandElapsed;
          end
        end
        HandElapsed: begin
          if (mac_done) begin
            elapsed_q <= mac_result[ElapsedW-1:0];
            state_q   <= HandPhase;
          end
        end
        HandPhase: begin
          if (mac_done) begin
            phase_q <= mac_result[16+:PhaseW];
            state_q <= HandChip;
          end
        end
        HandChip: begin
          state_q <= HandRemainder;
        end
        HandRemainder: begin
          if (divide_done) begin
            start_sample_o <= start_sample_q;
            start_chip_o   <= ChipW'(remainder);
            start_frac_o   <= phase_q[CodeFracW-1:0];
            carr_inc_o     <= carr_inc_q;
            code_inc_o     <= rate_q;
            state_q        <= attempt_i ? HandSend : HandDone;
          end
        end
        HandSend: begin
          if (start_ready_i) begin
            state_q <= HandAnswer;
          end
        end
        HandAnswer: begin
          if (start_rsp_valid_i) begin
            if (start_rsp_i.accepted) begin
              accepted_o <= 1'b1;
              gen_o      <= start_rsp_i.gen;
              state_q    <= HandDone;
            end else begin
              late_o <= 1'b1;
              if (32'(retries_o) < MaxRetries) begin
                retries_o <= retries_o + 1'b1;
                now_q     <= start_rsp_i.now;
                state_q   <= HandTime;
              end else begin
                state_q <= HandDone;
              end
            end
          end
        end
        HandDone: begin
          done_o  <= 1'b1;
          state_q <= HandIdle;
        end
        default: state_q <= HandIdle;
      endcase
    end
  end

  // START REQUEST
  assign start_valid_o = alive_q && state_q == HandSend;

  always_comb begin
    start_o                      = '0;
    start_o.channel              = search_i.channel;
    start_o.words.code_slot      = search_i.slot;
    start_o.words.modulation     = search_i.modulation;
    start_o.words.band           = search_i.band;
    start_o.words.sinboc_replica = search_i.sinboc;
    start_o.words.carr_inc       = carr_inc_o;
    start_o.words.code_inc       = code_inc_o;
    start_o.words.offsets        = search_i.offsets;
    start_o.start_sample         = start_sample_o;
    start_o.start_chip           = start_chip_o;
    start_o.start_frac           = start_frac_o;
    start_o.loops.channel        = search_i.channel;
    start_o.loops.hardware       = search_i.hardware;
    start_o.loops.coef_set       = search_i.coef_set;
    start_o.loops.lock_set       = search_i.lock_set;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid_o && !start_ready_i |=> start_valid_o && $stable(
      start_o
  ))
  else $error("handoff start withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == HandSince && mac_done |-> mac_result[MacRW-1:32] == '0 && mac_result[31:0] != '1)
  else $error("handoff start not within 2^32 samples after the capture");
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> length_i != '0)
  else $error("handoff without a code length");
  assert property (@(posedge clk) disable iff (!rst_n)
      lag_divide_done |-> lag_quotient < LagDivW'(HalfSample))
  else $error("code phase fraction of half a sample or more from the divider");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
