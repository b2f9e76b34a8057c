// Collector that drains the TIC snapshots of the enabled channels into measurement records.
module svr_ctx_meas #(
    parameter type snapshot_t = svr_pkg::svr_snapshot_t,
    parameter type rec_beat_t = svr_pkg::svr_rec_beat_t,
    parameter int unsigned Channels = svr_pkg::MaxChannels,
    parameter int unsigned SnapDelay = 48,
    localparam int unsigned RamAddrW = $clog2(Channels * svr_ctx_pkg::WordsPerChannel),
    localparam int unsigned DataW = svr_pkg::RegDataW,
    localparam int unsigned SampleW = svr_pkg::SampleW,
    localparam int unsigned ChannelW = svr_pkg::ChannelW
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   tic_start_i,
    input  logic                    [ SampleW-1:0] tic_sample_i,
    input  logic                    [   DataW-1:0] tic_seq_i,
    input  logic                    [Channels-1:0] meas_en_i,
    input  svr_ctx_pkg::svr_epoch_t [Channels-1:0] tic_epoch_i,
    input  logic                    [Channels-1:0] force_bank_i,
    output logic                                   ram_req_o,
    output logic                    [RamAddrW-1:0] ram_addr_o,
    input  logic                                   ram_grant_i,
    input  logic                    [   DataW-1:0] ram_rdata_i,
    output logic                                   snap_rd_valid_o,
    output logic                    [ChannelW-1:0] snap_rd_channel_o,
    input  snapshot_t                              snap_rd_data_i,
    output logic                                   rec_valid_o,
    input  logic                                   rec_ready_i,
    output rec_beat_t                              rec_beat_o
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
  logic                                        need_carr_q;
  logic                                        need_rate_q;
  logic       [             1:0]               snap_pipe_q;
  logic                                        carr_pipe_q;
  logic                                        rate_pipe_q;
  logic                                        have_snap_q;
  logic                                        have_carr_q;
  logic                                        have_rate_q;
  snapshot_t                                   snap_q;
  logic       [       DataW-1:0]               carr_q;
  logic       [       DataW-1:0]               rate_q;

  logic                                        rec_valid_q;
  logic       [  BeatIndexW-1:0]               beat_q;
  logic       [MeasRecBeats-1:0][RecBeatW-1:0] rec_q;

  logic                                        select;
  logic                                        complete;
  logic                                        last_taken;
  logic       [    ChannelW-1:0]               next_channel;
  logic       [       DataW-1:0]               words                                  [RecWords];
  logic       [MeasRecBeats-1:0][RecBeatW-1:0] record;
  svr_epoch_t                                  epoch;
  logic                                        bank;
  logic                                        busy;

  // Index of the lowest set bit, from its one-hot isolation x & -x
  function automatic logic [ChannelW-1:0] lowest_set(logic [Channels-1:0] bits);
    logic [Channels-1:0] lowest;
    logic [ChannelW-1:0] index;
    lowest = bits & (~bits + 1'b1);
    index  = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (lowest[channel]) begin
        index = index | ChannelW'(channel);
      end
    end
    return index;
  endfunction

  // SCHEDULE
  // Snapshots are read SnapDelay clocks after the TIC starts, once the
  // engines have written every snapshot and delivered every event of the
  // TIC sample. The next channel is selected in the clock the previous one
  // completes.
  assign last_taken = rec_valid_q && rec_ready_i && beat_q == LastBeat;
  assign complete     = fetch_q && have_snap_q && have_carr_q && have_rate_q &&
                        (!rec_valid_q || last_taken);
  assign select = !tic_start_i && wait_q == '0 && |todo_q && (!fetch_q || complete);
  assign next_channel = lowest_set(todo_q);

  assign snap_rd_valid_o = select;
  assign snap_rd_channel_o = next_channel;

  // RAM READS
  assign bank = force_bank_i[ChanIndexW'(channel_q)];
  assign ram_req_o = fetch_q && (need_carr_q || need_rate_q);
  assign ram_addr_o = RamAddrW'({
    channel_q, (need_carr_q ? WordForceCarr : WordForceRate) + WordIndexW'({bank, 1'b0})
  });

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      todo_q      <= '0;
      wait_q      <= '0;
      sample_q    <= '0;
      seq_q       <= '0;
      fetch_q     <= 1'b0;
      channel_q   <= '0;
      need_carr_q <= 1'b0;
      need_rate_q <= 1'b0;
      snap_pipe_q <= '0;
      carr_pipe_q <= 1'b0;
      rate_pipe_q <= 1'b0;
      have_snap_q <= 1'b0;
      have_carr_q <= 1'b0;
      have_rate_q <= 1'b0;
    end else begin
      snap_pipe_q <= {snap_pipe_q[0], select};
      carr_pipe_q <= ram_req_o && ram_grant_i && need_carr_q;
      rate_pipe_q <= ram_req_o && ram_grant_i && !need_carr_q;

      if (snap_pipe_q[1]) begin
        have_snap_q <= 1'b1;
      end
      if (carr_pipe_q) begin
        have_carr_q <= 1'b1;
      end
      if (rate_pipe_q) begin
        have_rate_q <= 1'b1;
      end

      if (ram_req_o && ram_grant_i) begin
        if (need_carr_q) begin
          need_carr_q <= 1'b0;
        end else begin
          need_rate_q <= 1'b0;
        end
      end

      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      if (complete) begin
        fetch_q <= 1'b0;
      end

      if (select) begin
        fetch_q                           <= 1'b1;
        channel_q                         <= next_channel;
        todo_q[ChanIndexW'(next_channel)] <= 1'b0;
        need_carr_q                       <= 1'b1;
        need_rate_q                       <= 1'b1;
        have_snap_q                       <= 1'b0;
        have_carr_q                       <= 1'b0;
        have_rate_q                       <= 1'b0;
      end

      // A TIC that finds the collector busy restarts it. The record on the
      // port is finished, and the rest of the old TIC is not sent.
      if (tic_start_i) begin
        todo_q   <= meas_en_i;
        wait_q   <= WaitW'(SnapDelay);
        sample_q <= tic_sample_i;
        seq_q    <= tic_seq_i;
        fetch_q  <= 1'b0;
      end
    end
  end

  // Fetched data, valid with the have flags
  always_ff @(posedge clk) begin
    if (snap_pipe_q[1]) begin
      snap_q <= snap_rd_data_i;
    end
    if (carr_pipe_q) begin
      carr_q <= ram_rdata_i;
    end
    if (rate_pipe_q) begin
      rate_q <= ram_rdata_i;
    end
  end

  // RECORD
  assign epoch = tic_epoch_i[ChanIndexW'(channel_q)];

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
    words[8]  = carr_q;
    words[9]  = rate_q;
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
  assign busy        = |todo_q || wait_q != '0 || fetch_q || rec_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) tic_start_i |-> !busy)
  else $error("TIC while the previous TIC was still being drained");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_beat_o
  ))
  else $error("measurement beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      ram_req_o && !ram_grant_i |=> ram_req_o && $stable(
      ram_addr_o
  ))
  else $error("staging RAM read withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) select |-> todo_q[ChanIndexW'(next_channel)])
  else $error("collector selected a channel with nothing to send");
  /* verilator lint_on SYNCASYNCNET */
`endif

  if (SnapDelay < 3) begin : g_bad_delay
    $error("svr_ctx_meas needs a snapshot delay of at least three clocks");
  end

endmodule
