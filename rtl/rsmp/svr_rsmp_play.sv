// Playback of stored samples through the offset NCO into the 16-bit rails of the transform.
module svr_rsmp_play
  import svr_rsmp_pkg::*;
#(
    parameter svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgDefault,
    parameter type play_req_t = svr_pkg::svr_play_req_t,
    parameter type play_beat_t = svr_pkg::svr_play_beat_t,
    localparam int unsigned WordAddrW = Cfg.FftLog2Max - 1,
    localparam int unsigned WordW = 4 * 2 * StoreW
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       allow_i,       // no capture running or being taken
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  play_req_t                  req_i,
    output logic                       beat_valid_o,
    input  logic                       beat_ready_i,
    output play_beat_t                 beat_o,
    output logic                       busy_o,        // a request is held or issuing
    output logic                       read_o,
    output logic       [WordAddrW-1:0] read_addr_o,
    input  logic       [    WordW-1:0] read_data_i
);

  localparam int unsigned AddrW = Cfg.FftLog2Max + 1;
  localparam int unsigned CountW = svr_pkg::CapIndexW;
  localparam int unsigned RailW = svr_pkg::FftSampleW;
  localparam int unsigned LaneW = 2 * StoreW;
  localparam int unsigned ProductW = StoreW + TurnW;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoLevelW = $clog2(FifoDepth + 1);
  localparam int unsigned Flight = 4;  // issue to FIFO push
  localparam int unsigned QuarterSteps = 1 << (TurnBits - 2);

  typedef logic signed [TurnW-1:0] turn_t;
  typedef logic signed [ProductW-1:0] product_t;

  // round(2^11 cos(2 pi i / 64)) for i = 0 to 16
  localparam turn_t Quarter[QuarterSteps+1] = '{
      13'sd2048,
      13'sd2038,
      13'sd2009,
      13'sd1960,
      13'sd1892,
      13'sd1806,
      13'sd1703,
      13'sd1583,
      13'sd1448,
      13'sd1299,
      13'sd1138,
      13'sd965,
      13'sd784,
      13'sd595,
      13'sd400,
      13'sd201,
      13'sd0
  };

  // REQUESTS
  // One request issues while the next one waits, and the waiting request
  // takes over in the clock after the last sample of the current one issues.
  logic                       active_q;
  logic      [     AddrW-1:0] addr_q;
  logic      [    CountW-1:0] left_q;
  logic      [          31:0] inc_q;
  logic      [          31:0] phase_q;
  logic                       pending_q;
  play_req_t                  pending_req_q;
  play_req_t                  source;
  logic                       take;
  logic                       credit;
  logic                       issue;
  logic                       last;
  logic                       ending;
  logic                       load;
  logic      [FifoLevelW-1:0] fifo_level;
  logic      [    Flight-1:0] flight_valid;

  assign req_ready_o = allow_i && !pending_q;
  assign take        = req_valid_i && req_ready_o;
  assign credit      = 32'(fifo_level) + 32'($countones(flight_valid)) < FifoDepth;
  assign issue       = active_q && credit;
  assign last        = left_q == CountW'(1);
  assign ending      = !active_q || (issue && last);
  assign source      = pending_q ? pending_req_q : req_i;
  assign load        = ending && (pending_q || take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      addr_q        <= '0;
      left_q        <= '0;
      inc_q         <= '0;
      phase_q       <= '0;
      pending_q     <= 1'b0;
      pending_req_q <= '0;
    end else begin
      if (load) begin
        active_q <= source.count != '0;
        addr_q   <= AddrW'(source.start);
        left_q   <= source.count;
        inc_q    <= source.offset_inc;
        phase_q  <= '0;
      end else if (ending) begin
        active_q <= 1'b0;
      end else if (issue) begin
        addr_q  <= addr_q + 1'b1;
        left_q  <= left_q - 1'b1;
        phase_q <= phase_q + inc_q;
      end

      if (load && pending_q) begin
        pending_q <= 1'b0;
      end else if (take && !load) begin
        pending_q     <= 1'b1;
        pending_req_q <= req_i;
      end
    end
  end

  // Every sample reads its word, although four samples share one. The macro
  // output then goes straight into a flop, because its clock-to-output
  // leaves too little of the cycle for a hold mux and the lane select.
  assign read_o      = issue;
  assign read_addr_o = WordAddrW'(addr_q >> 2);
  assign busy_o      = active_q || pending_q;

  // WORD AND LANE
  logic                   valid_q1;
  logic    [         1:0] lane_q1;
  logic    [TurnBits-1:0] turn_q1;
  logic                   last_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      lane_q1  <= '0;
      turn_q1  <= '0;
      last_q1  <= 1'b0;
    end else begin
      valid_q1 <= issue;
      if (issue) begin
        lane_q1  <= addr_q[1:0];
        turn_q1  <= phase_q[31-:TurnBits] + TurnBits'(phase_q[31-TurnBits]);
        last_q1  <= last;
      end
    end
  end

  // ROTATION TABLE
  logic  [TurnBits-3:0] step;
  turn_t                near;
  turn_t                far;
  turn_t                cos_v;
  turn_t                sin_v;

  assign step = turn_q1[TurnBits-3:0];
  assign near = Quarter[{1'b0, step}];
  assign far  = Quarter[QuarterSteps-32'(step)];

  always_comb begin
    unique case (turn_q1[TurnBits-1-:2])
      2'd0: begin
        cos_v = near;
        sin_v = far;
      end
      2'd1: begin
        cos_v = -far;
        sin_v = near;
      end
      2'd2: begin
        cos_v = -near;
        sin_v = -far;
      end
      default: begin
        cos_v = far;
        sin_v = -near;
      end
    endcase
  end

  // WORD
  // The word is taken every clock, with no enable, and the lane is picked
  // from the flop in the next stage.
  logic                valid_q2;
  logic                last_q2;
  logic    [WordW-1:0] word_q2;
  logic    [      1:0] lane_q2;
  turn_t               cos_q2;
  turn_t               sin_q2;
  stored_t             picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
      last_q2  <= 1'b0;
      word_q2  <= '0;
      lane_q2  <= '0;
      cos_q2   <= '0;
      sin_q2   <= '0;
    end else begin
      valid_q2 <= valid_q1;
      word_q2  <= read_data_i;
      if (valid_q1) begin
        last_q2 <= last_q1;
        lane_q2 <= lane_q1;
        cos_q2  <= cos_v;
        sin_q2  <= sin_v;
      end
    end
  end

  assign picked = word_q2[32'(lane_q2)*LaneW+:LaneW];

  // PRODUCTS
  logic     valid_q3;
  logic     last_q3;
  product_t re_cos_q3;
  product_t im_sin_q3;
  product_t im_cos_q3;
  product_t re_sin_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3  <= 1'b0;
      last_q3   <= 1'b0;
      re_cos_q3 <= '0;
      im_sin_q3 <= '0;
      im_cos_q3 <= '0;
      re_sin_q3 <= '0;
    end else begin
      valid_q3 <= valid_q2;
      if (valid_q2) begin
        last_q3   <= last_q2;
        re_cos_q3 <= picked.re * cos_q2;
        im_sin_q3 <= picked.im * sin_q2;
        im_cos_q3 <= picked.im * cos_q2;
        re_sin_q3 <= picked.re * sin_q2;
      end
    end
  end

  // RAILS
  // The turn is exp(-j theta) at 2^11 per stored unit. That needs no
  // rounding and keeps the largest magnitude, 8 x 2896, inside 16 bits.
  logic       valid_q4;
  play_beat_t beat_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q4 <= 1'b0;
      beat_q4  <= '0;
    end else begin
      valid_q4 <= valid_q3;
      if (valid_q3) begin
        beat_q4.re   <= RailW'(re_cos_q3 + im_sin_q3);
        beat_q4.im   <= RailW'(im_cos_q3 - re_sin_q3);
        beat_q4.last <= last_q3;
      end
    end
  end

  assign flight_valid = {valid_q4, valid_q3, valid_q2, valid_q1};

  // OUTPUT FIFO
  // Issue holds back while the FIFO and the pipeline together hold its
  // depth, so a push always finds room and a stall of the transform never
  // reaches the RAM side.
  logic fifo_in_ready;

  svr_fifo #(
      .data_t(play_beat_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (valid_q4),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (beat_q4),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .level_o    (fifo_level)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) valid_q4 |-> fifo_in_ready)
  else $error("playback FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !pending_q)
  else $error("request taken over a waiting one");
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> left_q != '0)
  else $error("active request with nothing left");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
