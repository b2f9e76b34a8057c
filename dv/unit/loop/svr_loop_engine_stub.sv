// Behavioral correlator stub: holding registers, dump events, dump reads and slot-timed NCO updates.
module svr_loop_engine_stub
  import svr_pkg::*;
#(
    parameter  int unsigned Engines  = 1,
    localparam int unsigned Channels = SlotsPerSample * Engines
) (
    input  logic           clk,
    input  logic           rst_n,
    input  svr_time_t      time_i,
    output svr_eng_event_t event_o[Engines],

    input  logic                          dump_rd_valid_i,
    input  logic           [ChannelW-1:0] dump_rd_channel_i,
    output svr_dump_t                     dump_rd_data_o,
    output svr_dump_info_t                dump_info_o,

    input  logic         upd_valid_i,
    output logic         upd_ready_o,
    input  svr_upd_req_t upd_i,
    output logic         upd_rsp_valid_o,
    output svr_upd_rsp_t upd_rsp_o
);

  // CHANNEL STATE, DRIVEN BY THE TESTBENCH
  logic        [GenW-1:0] gen             [Channels];  // generation the NCO is running under
  bit                     full            [Channels];
  svr_dump_t              hold            [Channels];
  svr_dump_info_t         hold_info       [Channels];
  svr_dump_t              pending         [Channels]                                         [$];
  svr_dump_info_t         pending_info    [Channels]                                         [$];
  int unsigned            updates_written;

  // Queue a dump; it is written in the channel's next slot clock with the
  // holding register free.
  function automatic void post(int unsigned channel, svr_dump_t dump, svr_dump_info_t info);
    pending[channel].push_back(dump);
    pending_info[channel].push_back(info);
  endfunction

  initial begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      gen[channel]  = '0;
      full[channel] = 0;
    end
    updates_written = 0;
  end

  // DUMP READS AND EVENTS
  // A read takes the held dump and frees the register before a new dump of
  // the same edge is written. The data appears two clocks after the request.
  svr_dump_t      read_q     [2];
  svr_dump_info_t read_info_q[2];

  always @(posedge clk) begin
    read_q[1]      <= read_q[0];
    read_q[0]      <= '0;
    read_info_q[1] <= read_info_q[0];
    read_info_q[0] <= '0;
    if (dump_rd_valid_i) begin
      if (!full[dump_rd_channel_i]) begin
        $error("engine stub: dump read of channel %0d with an empty holding register",
               dump_rd_channel_i);
      end
      read_q[0]      <= hold[dump_rd_channel_i];
      read_info_q[0] <= hold_info[dump_rd_channel_i];
      full[dump_rd_channel_i] = 0;
    end
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      event_o[engine] <= '0;
    end
    if (rst_n) begin
      for (int unsigned engine = 0; engine < Engines; engine++) begin
        int unsigned channel;
        // The event is seen in the clock after this edge, which is the next slot.
        channel = SlotsPerSample * engine + 32'(time_i.slot + 2'd1) % SlotsPerSample;
        if (pending[channel].size() != 0) begin
          if (!full[channel]) begin
            hold[channel] = pending[channel].pop_front();
            hold_info[channel] = pending_info[channel].pop_front();
            full[channel] = 1;
            event_o[engine].valid  <= 1'b1;
            event_o[engine].slot   <= SlotW'(channel % SlotsPerSample);
            event_o[engine].dump   <= 1'b1;
            event_o[engine].epoch  <= 1'b1;
            event_o[engine].sample <= hold[channel].sample;
          end
        end
      end
    end
  end

  assign dump_rd_data_o = read_q[1];
  assign dump_info_o    = read_info_q[1];

  // UPDATES
  // Taken only in the channel's slot clock; answered three clocks later.
  logic         rsp_valid_q[3];
  svr_upd_rsp_t rsp_q      [3];

  assign upd_ready_o = rst_n && 32'(upd_i.channel) % SlotsPerSample == 32'(time_i.slot);

  always @(posedge clk) begin
    rsp_valid_q[1] <= rsp_valid_q[0];
    rsp_valid_q[2] <= rsp_valid_q[1];
    rsp_q[1]       <= rsp_q[0];
    rsp_q[2]       <= rsp_q[1];
    rsp_valid_q[0] <= rst_n && upd_valid_i && upd_ready_o;
    rsp_q[0]       <= '0;
    if (rst_n && upd_valid_i && upd_ready_o) begin
      rsp_q[0].channel <= upd_i.channel;
      rsp_q[0].written <= upd_i.gen == gen[upd_i.channel];
      rsp_q[0].sample  <= time_i.sample + 1'b1;
      if (upd_i.gen == gen[upd_i.channel]) begin
        updates_written++;
      end
    end
  end

  assign upd_rsp_valid_o = rsp_valid_q[2];
  assign upd_rsp_o       = rsp_q[2];

endmodule
