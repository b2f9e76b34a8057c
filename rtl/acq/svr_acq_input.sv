// Input FIFO of the transform, playback intake and the frame guard.
module svr_acq_input
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter type fft_in_t = svr_fft_in_t,
    parameter type beat_t = svr_play_beat_t,
    parameter int unsigned Depth = 16,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                 smp_valid_i,
    input  fft_in_t              smp_i,
    output logic    [LevelW-1:0] level_o,

    input  logic              play_start_i,
    input  logic  [Log2W-1:0] play_log2_i,
    input  logic  [MaskW-1:0] play_mask_i,
    input  logic              beat_valid_i,
    output logic              beat_ready_o,
    input  beat_t             beat_i,
    output logic              play_first_o,  // first beat of the request taken
    output logic              play_done_o,

    output logic    fft_valid_o,
    input  logic    fft_ready_i,
    output fft_in_t fft_o,

    output logic gap_o
);

  // PLAYBACK INTAKE
  logic                alive_q;
  logic                playing_q;
  logic    [ LagW-1:0] beat_count_q;
  logic    [Log2W-1:0] play_log2_q;
  logic    [MaskW-1:0] play_mask_q;
  logic    [ LagW-1:0] play_last;
  logic                beat_take;
  logic                fifo_ready;
  fft_in_t             beat_smp;
  logic                push;
  fft_in_t             push_smp;

  assign play_last    = LagW'((1 << play_log2_q) - 1);
  // The level, not the FIFO's ready, keeps the output handshake out of this path.
  assign beat_ready_o = alive_q && playing_q && 32'(level_o) < Depth;
  assign beat_take    = beat_valid_i && beat_ready_o;
  assign play_first_o = beat_take && beat_count_q == '0;

  always_comb begin
    beat_smp           = '0;
    beat_smp.first     = beat_count_q == '0;
    beat_smp.inverse   = 1'b0;
    beat_smp.log2_size = play_log2_q;
    beat_smp.scale     = play_mask_q;
    beat_smp.re        = beat_i.re;
    beat_smp.im        = beat_i.im;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q      <= 1'b0;
      playing_q    <= 1'b0;
      beat_count_q <= '0;
      play_log2_q  <= '0;
      play_mask_q  <= '0;
      play_done_o  <= 1'b0;
    end else begin
      alive_q     <= 1'b1;
      play_done_o <= 1'b0;
      if (play_start_i) begin
        playing_q    <= 1'b1;
        beat_count_q <= '0;
        play_log2_q  <= play_log2_i;
        play_mask_q  <= play_mask_i;
      end else if (beat_take) begin
        beat_count_q <= beat_count_q + 1'b1;
        if (beat_count_q == play_last) begin
          playing_q   <= 1'b0;
          play_done_o <= 1'b1;
        end
      end
    end
  end

  // FIFO
  assign push     = smp_valid_i || beat_take;
  assign push_smp = beat_take ? beat_smp : smp_i;

  logic    head_valid;
  logic    head_ready;
  fft_in_t head;

  svr_fifo #(
      .data_t     (fft_in_t),
      .Depth      (Depth),
      .FallThrough(1'b0)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_smp),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head),
      .level_o    (level_o)
  );

  // FRAME GUARD
  // The transform needs every frame on consecutive clocks. A source that
  // falls behind inside a frame gets zeros in its place, and its late
  // samples are dropped up to the next first sample. Both are flagged. The
  // guard feeds an output register, which is free in every clock except
  // while the transform holds a first sample that changes its mode. No
  // zero is filled then, because the register still holds a real sample.
  logic               in_frame_q;
  logic    [LagW-1:0] fed_q;
  logic    [LagW-1:0] frame_last_q;
  logic               load_ok;
  logic               fill;
  logic               drop;
  logic               guard_valid;
  logic               accept;
  fft_in_t            guard_smp;
  logic               out_valid_q;
  logic               out_second_q;  // the register holds a frame's second sample
  fft_in_t            out_q;

  assign load_ok     = !out_valid_q || fft_ready_i;
  assign fill        = in_frame_q && load_ok && (!head_valid || head.first);
  assign drop        = !in_frame_q && head_valid && !head.first;
  assign guard_valid = fill || (head_valid && !drop);
  assign accept      = guard_valid && load_ok;
  assign head_ready  = drop || (accept && !fill);

  always_comb begin
    guard_smp = head;
    if (fill) begin
      guard_smp.first = 1'b0;
      guard_smp.re    = '0;
      guard_smp.im    = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      fed_q        <= '0;
      frame_last_q <= '0;
      gap_o        <= 1'b0;
      out_valid_q  <= 1'b0;
      out_second_q <= 1'b0;
    end else begin
      gap_o <= fill || drop;
      if (load_ok) begin
        out_valid_q  <= guard_valid;
        out_second_q <= accept && in_frame_q && fed_q == LagW'(1);
      end
      if (accept) begin
        if (!in_frame_q) begin
          in_frame_q   <= 1'b1;
          fed_q        <= LagW'(1);
          frame_last_q <= LagW'((1 << head.log2_size) - 1);
        end else begin
          fed_q <= fed_q + 1'b1;
          if (fed_q == frame_last_q) begin
            in_frame_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_ok) begin
      out_q <= guard_smp;
    end
  end

  assign fft_valid_o = out_valid_q;
  assign fft_o       = out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(smp_valid_i && beat_take))
  else $error("feed and playback pushed in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready)
  else $error("sample lost at a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> beat_i.last == (beat_count_q == play_last))
  else $error("playback last flag does not close the frame");
  assert property (@(posedge clk) disable iff (!rst_n) fft_valid_o && !fft_ready_i |-> out_second_q)
  else $error("transform refused a sample other than a frame's second");
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid_o && !fft_ready_i |=> fft_valid_o && $stable(
      fft_o
  ))
  else $error("transform input changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
