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
    input logic        [CodeLenW-1:0] length_i,
    input logic        [ SampleW-1:0] t_cap_i,
    input logic        [        15:0] t_cap_frac_i,

    output logic       start_valid_o,
    input  logic       start_ready_i,
    output start_req_t start_o,
    input  logic       start_rsp_valid_i,
    input  start_rsp_t start_rsp_i,

    output logic                  done_o,
    output logic                  accepted_o,
    output logic                  late_o,
    output logic [    RetryW-1:0] retries_o,
    output logic [      GenW-1:0] gen_o,
    output logic [   SampleW-1:0] start_sample_o,
    output logic [     ChipW-1:0] start_chip_o,
    output logic [ CodeFracW-1:0] start_frac_o,
    output logic [CarrPhaseW-1:0] carr_inc_o,
    output logic [ CodeFracW-1:0] code_inc_o
);

  localparam int unsigned MulAW = 49;  // signed
  localparam int unsigned MulBW = 32;  // unsigned
  localparam int unsigned MulPW = MulAW + MulBW;
  localparam int unsigned MulSlices = 3;
  localparam int unsigned MulLatency = 3;  // operand register and the two multiplier stages
  localparam int unsigned ElapsedW = 48;  // 2^-16 sample
  localparam int unsigned PhaseW = 65;  // 2^-32 chip
  localparam int unsigned HighW = PhaseW - CodeFracW;

  typedef enum logic [3:0] {
    HandIdle,
    HandCarr,
    HandCode,
    HandOffset,
    HandTime,
    HandSince,
    HandElapsed,
    HandChip,
    HandRemainder,
    HandSend,
    HandAnswer,
    HandDone
  } hand_state_e;

  hand_state_e                  state_q;
  logic                         alive_q;
  logic signed [CarrPhaseW-1:0] carr_dopp_q;
  logic        [ CodeFracW-1:0] rate_q;
  logic        [    PhaseW-1:0] offset_q;  // -tau L / N modulo L, 2^-32 chip
  logic        [    PhaseW-1:0] phase_q;
  logic        [   SampleW-1:0] now_q;
  logic        [   SampleW-1:0] start_sample_q;
  logic        [  ElapsedW-1:0] elapsed_q;

  // SHARED MULTIPLIER
  // The products are needed once per search, so one pipelined multiplier
  // serves them all in turn. Its operands are selected by state and
  // registered, and the product is taken MulLatency clocks into the state.
  logic signed [     MulAW-1:0] mul_a;
  logic        [     MulBW-1:0] mul_b;
  logic signed [     MulAW-1:0] mul_a_q;
  logic        [     MulBW-1:0] mul_b_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the product fits one bit fewer than the multiplier gives
  logic        [       MulPW:0] mul_p;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [     MulPW-1:0] product;
  logic                         mul_state;
  logic        [           1:0] mul_step_q;
  logic                         product_ready;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (state_q)
      HandCarr: begin
        mul_a = MulAW'(freq_i);
        mul_b = MulBW'(CarrPerBin);
      end
      HandCode: begin
        mul_a = MulAW'(carr_dopp_q);
        mul_b = search_i.aid;
      end
      HandOffset: begin
        mul_a = $signed(MulAW'((LagW + 1)'(1 << geom_i.code_log2) - (LagW + 1)'(lag_i)));
        mul_b = MulBW'(length_i);
      end
      HandElapsed: begin
        mul_a = $signed({1'b0, elapsed_q});
        mul_b = rate_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
  end

  // The second operand is unsigned, so it goes in with a zero sign bit.
  svr_mul #(
      .AW    (MulAW),
      .BW    (MulBW + 1),
      .Signed(1'b1),
      .Slices(MulSlices)
  ) u_mul (
      .clk(clk),
      .a_i(mul_a_q),
      .b_i({1'b0, mul_b_q}),
      .p_o(mul_p)
  );

  assign product = $signed(mul_p[MulPW-1:0]);
  assign mul_state = state_q inside {HandCarr, HandCode, HandOffset, HandElapsed};
  assign product_ready = mul_state && mul_step_q == 2'(MulLatency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_step_q <= '0;
    end else begin
      mul_step_q <= (mul_state && !product_ready) ? mul_step_q + 1'b1 : '0;
    end
  end

  // WORDS
  // carr = (f x 2^40 / 32,736 + 2^(19 + c)) >> (20 + c) with f in 2^-12 bin
  // and 2^c ms blocks, rounded by an increment after the first shift. The
  // code Doppler is carr x aid >> 32, floored.
  logic        [        4:0] carr_shift;
  logic signed [  MulPW-1:0] carr_half;
  logic        [SampleW-1:0] since_capture;
  logic        [  HighW-1:0] phase_high;

  assign carr_shift    = 5'd19 + 5'(search_i.coh_log2);
  assign carr_half     = product >>> carr_shift;
  assign since_capture = start_sample_q - t_cap_i;
  assign phase_high    = HighW'(phase_q >> CodeFracW);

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
      .dividend_i (phase_high),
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
      carr_dopp_q    <= '0;
      rate_q         <= '0;
      offset_q       <= '0;
      phase_q        <= '0;
      now_q          <= '0;
      start_sample_q <= '0;
      elapsed_q      <= '0;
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
          if (product_ready) begin
            carr_dopp_q <= CarrPhaseW'((carr_half + MulPW'(signed'(1))) >>> 1);
            state_q     <= HandCode;
          end
        end
        HandCode: begin
          if (product_ready) begin
            rate_q  <= search_i.rate_base + CodeFracW'(product >>> 32);
            state_q <= HandOffset;
          end
        end
        HandOffset: begin
          if (product_ready) begin
            offset_q <= PhaseW'(product) << (CodeFracW - 32'(geom_i.code_log2));
            state_q  <= HandTime;
          end
        end
        HandTime: begin
          start_sample_q <= now_q + SampleW'(search_i.margin);
          state_q        <= HandSince;
        end
        HandSince: begin
          elapsed_q <= {since_capture[31:0], 16'd0} - ElapsedW'(t_cap_frac_i);
          state_q   <= HandElapsed;
        end
        HandElapsed: begin
          if (product_ready) begin
            phase_q <= PhaseW'(product >> 16) + offset_q;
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
            carr_inc_o     <= search_i.carr_base + carr_dopp_q;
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
      state_q == HandSince |-> since_capture < (SampleW'(1) << 32) && since_capture != '0)
  else $error("handoff more than 2^32 samples after the capture");
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> length_i != '0)
  else $error("handoff without a code length");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
