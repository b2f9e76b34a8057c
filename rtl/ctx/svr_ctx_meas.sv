// Collector that drains the TIC snapshots of the enabled channels into measurement records.
module svr_ctx_meas #(
    parameter type snapshot_t = svr_pkg::svr_snapshot_t,
    parameter type rec_beat_t = svr_pkg::svr_rec_beat_t,
    parameter int unsigned Channels = svr_pkg::MaxChannels,
    parameter int unsigned SnapDelay = 48,
    localparam int unsigned DataW = svr_pkg::RegDataW,
    localparam int unsigned SampleW = svr_pkg::SampleW,
    localparam int unsigned ChannelW = svr_pkg::ChannelW,
    localparam int unsigned DropW = svr_pkg::RecDropW
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   tic_start_i,
    input  logic                    [ SampleW-1:0] tic_sample_i,
    input  logic                    [   DataW-1:0] tic_seq_i,
    input  logic                    [Channels-1:0] meas_en_i,
    input  svr_ctx_pkg::svr_epoch_t [Channels-1:0] tic_epoch_i,
    output logic                                   snap_rd_valid_o,
    output logic                    [ChannelW-1:0] snap_rd_channel_o,
    input  snapshot_t                              snap_rd_data_i,
    output logic                                   rec_valid_o,
    input  logic                                   rec_ready_i,
    output rec_beat_t                              rec_beat_o,
    output logic                    [   DropW-1:0] rec_drop_o
);

  import svr_pkg::*;
  import svr_ctx_pkg::*;

  localparam int unsigned ChanIndexW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned WaitW = $clog2(SnapDelay + 1);
  localparam int unsigned RecWords = MeasRecBeats * RecBeatW / DataW;
  localparam int unsigned WordsPerBeat = RecBeatW / DataW;
  localparam int unsigned BeatIndexW = $clog2(MeasRecBeats);
  localparam logic [BeatIndexW-1:0] LastBeat = BeatIndexW'(MeasRecBeats - 1);

  logic       [    Channels-1:0]               todo_q;
  logic       [       WaitW-1:0]               wait_q;
  logic       [     SampleW-1:0]               sample_q;
  logic       [       DataW-1:0]               seq_q;

  logic                                        fetch_q;  // a channel is being fetched
  logic       [    ChannelW-1:0]               channel_q;
  logic       [    Channels-1:0]               channel_sel_q;  // channel_q, one-hot
  logic       [             1:0]               snap_pipe_q;
  logic                                        have_snap_q;
  snapshot_t                                   snap_q;

  logic                                        rec_valid_q;
  logic       [  BeatIndexW-1:0]               beat_q;
  logic       [MeasRecBeats-1:0][RecBeatW-1:0] rec_q;
  logic       [       DropW-1:0]               drop_q;

  logic                                        select;
  logic                                        complete;
  logic                                        last_taken;
  logic       [    ChannelW-1:0]               next_channel;
  logic       [    Channels-1:0]               next_select;
  logic       [       DropW-1:0]               cut_short;
  logic       [       DataW-1:0]               words                                  [RecWords];
  logic       [MeasRecBeats-1:0][RecBeatW-1:0] record;
  svr_epoch_t                                  epoch;

  function automatic logic [ChannelW-1:0] index_of(logic [Channels-1:0] one_hot);
    logic [ChannelW-1:0] index;
    index = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (one_hot[channel]) begin
        index = index | ChannelW'(channel);
      end
    end
    return index;
  endfunction

  function automatic logic [DropW-1:0] count_ones(logic [Channels-1:0] bits);
    logic [DropW-1:0] count;
    count = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      count = count + DropW'(bits[channel]);
    end
    return count;
  endfunction

  // SCHEDULE
  // Snapshots are read SnapDelay clocks after the TIC starts, once the
  // engines have written every snapshot and delivered every event of the
  // TIC sample. The next channel is selected in the clock the previous one
  // completes.
  assign last_taken = rec_valid_q && rec_ready_i && beat_q == LastBeat;
  assign complete = fetch_q && have_snap_q && (!rec_valid_q || last_taken);
  assign select = !tic_start_i && wait_q == '0 && |todo_q && (!fetch_q || complete);
  assign next_select = todo_q & (~todo_q + 1'b1);
  assign next_channel = index_of(next_select);

  assign snap_rd_valid_o = select;
  assign snap_rd_channel_o = next_channel;

  // A TIC that finds the collector busy restarts it. The record on the port
  // is finished, and the channels still to be sent, with the one being
  // fetched, are reported as dropped.
  assign cut_short = count_ones(todo_q) + DropW'(fetch_q && !complete);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      todo_q      <= '0;
      wait_q      <= '0;
      sample_q    <= '0;
      seq_q       <= '0;
      fetch_q     <= 1'b0;
      channel_q   <= '0;
      channel_sel_q <= '0;
      snap_pipe_q <= '0;
      have_snap_q <= 1'b0;
      drop_q      <= '0;
    end else begin
      snap_pipe_q <= {snap_pipe_q[0], select};
      drop_q      <= tic_start_i ? cut_short : '0;

      if (snap_pipe_q[1]) begin
        have_snap_q <= 1'b1;
      end

      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      if (complete) begin
        fetch_q <= 1'b0;
      end

      if (select) begin
        fetch_q       <= 1'b1;
        channel_q     <= next_channel;
        channel_sel_q <= next_select;
        todo_q        <= todo_q & ~next_select;
        have_snap_q   <= 1'b0;
      end

      if (tic_start_i) begin
        todo_q   <= meas_en_i;
        wait_q   <= WaitW'(SnapDelay);
        sample_q <= tic_sample_i;
        seq_q    <= tic_seq_i;
        fetch_q  <= 1'b0;
      end
    end
  end

  // Fetched snapshot, valid with have_snap_q
  always_ff @(posedge clk) begin
    if (snap_pipe_q[1]) begin
      snap_q <= snap_rd_data_i;
    end
  end

  // RECORD
  always_comb begin
    epoch = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      epoch = epoch | (tic_epoch_i[channel] & {$bits(svr_epoch_t){channel_sel_q[channel]}});
    end
  end

  always_comb begin
    for (int word = 0; word < RecWords; word++) begin
      words[word] = '0;
    end
    words[0]  = {11'd0, snap_q.running, snap_q.gen, 8'(channel_q), 4'(RecTypeMeas)};
    words[1]  = {seq_q[15:0], 16'd0};
    words[2]  = sample_q[31:0];
    words[3]  = {epoch.secondary, epoch.primary, sample_q[47:32]};
    words[4]  = DataW'(snap_q.chip);
    words[5]  = snap_q.frac;
    words[6]  = snap_q.carr_phase;
    words[7]  = snap_q.carr_cycles;
    words[8]  = snap_q.carr_inc;
    words[9]  = snap_q.code_inc;
    words[10] = seq_q;
    for (int beat = 0; beat < MeasRecBeats; beat++) begin
      for (int lane = 0; lane < WordsPerBeat; lane++) begin
        record[beat][lane*DataW+:DataW] = words[beat*WordsPerBeat+lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      beat_q      <= '0;
    end else begin
      if (rec_valid_q && rec_ready_i) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == LastBeat) begin
          rec_valid_q <= 1'b0;
        end
      end
      if (complete) begin
        rec_valid_q <= 1'b1;
        beat_q      <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      rec_q <= record;
    end
  end

  always_comb begin
    rec_beat_o      = '0;
    rec_beat_o.data = rec_q[beat_q];
    rec_beat_o.last = beat_q == LastBeat;
  end
  assign rec_valid_o = rec_valid_q;
  assign rec_drop_o  = drop_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_beat_o
  ))
  else $error("measurement beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) select |-> todo_q[ChanIndexW'(next_channel)])
  else $error("collector selected a channel with nothing to send");
  /* verilator lint_on SYNCASYNCNET */
`endif

  if (SnapDelay < 3) begin : g_bad_delay
    $error("svr_ctx_meas needs a snapshot delay of at least three clocks");
  end
  if (Channels + 1 >= (1 << DropW)) begin : g_bad_drop
    $error("svr_ctx_meas drop count too narrow for the channels");
  end

endmodule
