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
  assign beat_ready_o = alive_q && playing_q && fifo_ready;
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
  // The oldest sample waits in a head register, and only the samples behind
  // it go to the store. A push into an empty store goes straight to the head
  // when it is free, so the latency is that of a FIFO with registered reads.
  // The store slots are one-hot, so no slot register drives more than one
  // sample's width of the read select.
  localparam int unsigned StoreDepth = Depth - 1;

  fft_in_t                  store_q     [StoreDepth];
  logic    [StoreDepth-1:0] write_slot_q;
  logic    [StoreDepth-1:0] read_slot_q;
  logic    [    LevelW-1:0] level_q;
  logic                     head_valid_q;
  fft_in_t                  head_q;
  fft_in_t                  stored_head;
  logic                     stored_empty;
  logic                     head_ready;
  logic                     take;
  logic                     pop;
  logic                     head_load;
  logic                     store;
  logic                     fetch;

  assign push         = smp_valid_i || beat_take;
  assign push_smp     = beat_take ? beat_smp : smp_i;
  assign fifo_ready   = 32'(level_q) < Depth;
  assign take         = push && fifo_ready;
  assign stored_empty = level_q <= LevelW'(1);
  assign pop          = head_valid_q && head_ready;
  assign head_load    = !head_valid_q || pop;
  assign fetch        = head_load && !stored_empty;
  assign store        = take && !(head_load && stored_empty);
  assign level_o      = level_q;

  always_comb begin
    stored_head = '0;
    for (int slot = 0; slot < StoreDepth; slot++) begin
      stored_head |= read_slot_q[slot] ? store_q[slot] : '0;
    end
  end

  // A sample that goes to the head also lands in the free write slot, which
  // keeps the head decision out of the store's write enables.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < StoreDepth; slot++) begin
      if (take && write_slot_q[slot]) begin
        store_q[slot] <= push_smp;
      end
    end
    if (head_load) begin
      head_q <= stored_empty ? push_smp : stored_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= StoreDepth'(1);
      read_slot_q  <= StoreDepth'(1);
      level_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (store) begin
        write_slot_q <= {write_slot_q[StoreDepth-2:0], write_slot_q[StoreDepth-1]};
      end
      if (fetch) begin
        read_slot_q <= {read_slot_q[StoreDepth-2:0], read_slot_q[StoreDepth-1]};
      end
      if (head_load) begin
        head_valid_q <= take || !stored_empty;
      end
      level_q <= level_q + LevelW'(take) - LevelW'(pop);
    end
  end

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
  assign fill        = in_frame_q && load_ok && (!head_valid_q || head_q.first);
  assign drop        = !in_frame_q && head_valid_q && !head_q.first;
  assign guard_valid = fill || (head_valid_q && !drop);
  assign accept      = guard_valid && load_ok;
  assign head_ready  = drop || (accept && !fill);

  always_comb begin
    guard_smp = head_q;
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
          frame_last_q <= LagW'((1 << head_q.log2_size) - 1);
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

  // PARAMETER CHECKS
  if (Depth < 3) begin : g_bad_depth
    $error("svr_acq_input needs a FIFO depth of at least three");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned write_index;
  int unsigned read_index;

  always_comb begin
    write_index = 0;
    read_index  = 0;
    for (int unsigned slot = 0; slot < StoreDepth; slot++) begin
      if (write_slot_q[slot]) write_index = slot;
      if (read_slot_q[slot]) read_index = slot;
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(smp_valid_i && beat_take))
  else $error("feed and playback pushed in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready)
  else $error("sample lost at a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level_q) <= Depth)
  else $error("FIFO level above its depth");
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q == (level_q != '0))
  else $error("FIFO head disagrees with its level");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(write_slot_q) && $onehot(read_slot_q))
  else $error("FIFO slot pointer not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(level_q) == Depth || 32'(level_q) - 32'(head_valid_q) ==
      (write_index + StoreDepth - read_index) % StoreDepth)
  else $error("FIFO level disagrees with its pointers");
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q && !head_ready |=> head_valid_q && $stable(head_q))
  else $error("FIFO head changed before it was taken");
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
