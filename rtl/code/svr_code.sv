// Code memory, code slots, per-channel chip windows, secondary codes and replica chips.
module svr_code
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type time_t = svr_time_t,
    parameter type reg_req_t = svr_reg_req_t,
    parameter type reg_rsp_t = svr_reg_rsp_t,
    parameter type cmd_t = svr_chcmd_t,
    parameter type event_t = svr_eng_event_t,
    parameter type window_t = svr_window_t,
    parameter type sec_req_t = svr_sec_req_t,
    parameter type sec_rsp_t = svr_sec_rsp_t,
    parameter type rep_req_t = svr_replica_req_t,
    parameter type rep_rsp_t = svr_replica_rsp_t,
    parameter type sec_held_t = svr_sec_held_t,
    parameter int unsigned MissW = 16,
    localparam int unsigned Engines = Cfg.Engines,
    localparam int unsigned SecReaders = 2
) (
    input logic  clk,
    input logic  rst_n,
    input time_t time_i,

    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only the operation, channel and code slot matter here
    input  cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    /* verilator lint_off UNUSEDSIGNAL */  // epoch and dump flags are not needed here
    input  event_t  event_i [Engines],
    /* verilator lint_on UNUSEDSIGNAL */
    output window_t window_o[Engines],

    input sec_req_t sec_req_i[SecReaders],
    output sec_rsp_t sec_rsp_o[SecReaders],
    input sec_held_t sec_held_i,  // secondary slots in use by svr_lock

    input  logic     rep_req_valid_i,
    output logic     rep_req_ready_o,
    input  rep_req_t rep_req_i,
    output logic     rep_valid_o,
    input  logic     rep_ready_i,
    output rep_rsp_t rep_o,

    output logic [MissW-1:0] window_miss_o
);

  localparam int unsigned Channels = SlotsPerSample * Engines;
  localparam int unsigned TableUsers = 2 + Engines;
  localparam int unsigned UserLoader = 0;
  localparam int unsigned UserReplica = 1;
  localparam int unsigned UserGenerator = 2;
  localparam int unsigned HeadWords = 3;

  // TABLE PORT
  logic [TableUsers-1:0] tbl_req;
  logic [TableUsers-1:0] tbl_urgent;
  logic [TableAddrW-1:0] tbl_addr      [TableUsers];
  logic [TableUsers-1:0] tbl_gnt;
  logic [TableUsers-1:0] tbl_rsp_valid;
  logic [  RegDataW-1:0] tbl_rsp_data;

  // COMMAND LOADER
  // A start or arm reads the CODE word and both SOURCE words of its slot
  // and hands the result to the channel. Other operations are taken and
  // dropped.
  typedef enum logic [1:0] {
    LoaderIdle,
    LoaderRead,
    LoaderSend
  } loader_e;

  loader_e                       loader_q;
  logic                          alive_q;
  logic           [ChannelW-1:0] loader_channel_q;
  svr_code_load_e                loader_op_q;
  svr_code_desc_t                loader_desc_q;
  logic           [         1:0] loader_issued_q;
  logic           [         1:0] loader_received_q;
  logic                          cmd_take;
  logic                          cmd_known;

  logic                          reg_hold;

  assign cmd_ready_o = alive_q && loader_q == LoaderIdle && !reg_hold;
  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign cmd_known   = 32'(cmd_i.channel) < Channels;

  assign tbl_req[UserLoader] = loader_q == LoaderRead && loader_issued_q < 2'(HeadWords);
  assign tbl_urgent[UserLoader] = 1'b1;
  assign tbl_urgent[UserReplica] = 1'b0;
  always_comb begin
    unique case (loader_issued_q)
      2'd0:    tbl_addr[UserLoader] = TableAddrW'({loader_desc_q.slot, WordCode});
      2'd1:    tbl_addr[UserLoader] = TableAddrW'({loader_desc_q.slot, WordPilotSource});
      default: tbl_addr[UserLoader] = TableAddrW'({loader_desc_q.slot, WordDataSource});
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q           <= 1'b0;
      loader_q          <= LoaderIdle;
      loader_channel_q  <= '0;
      loader_op_q       <= LoadStop;
      loader_desc_q     <= '0;
      loader_issued_q   <= '0;
      loader_received_q <= '0;
    end else begin
      alive_q <= 1'b1;
      unique case (loader_q)
        LoaderIdle: begin
          if (cmd_take && cmd_known) begin
            loader_channel_q   <= cmd_i.channel;
            loader_desc_q      <= '0;
            loader_desc_q.slot <= cmd_i.words.code_slot;
            loader_issued_q    <= '0;
            loader_received_q  <= '0;
            if (cmd_i.op == CmdStart || cmd_i.op == CmdArm) begin
              loader_op_q <= (cmd_i.op == CmdStart) ? LoadStart : LoadArm;
              loader_q    <= LoaderRead;
            end else if (cmd_i.op == CmdStop) begin
              loader_op_q <= LoadStop;
              loader_q    <= LoaderSend;
            end
          end
        end
        LoaderRead: begin
          if (tbl_req[UserLoader] && tbl_gnt[UserLoader]) begin
            loader_issued_q <= loader_issued_q + 1'b1;
          end
          if (tbl_rsp_valid[UserLoader]) begin
            loader_received_q <= loader_received_q + 1'b1;
            unique case (loader_received_q)
              2'd0: begin
                loader_desc_q.length <= tbl_rsp_data[ChipW-1:0];
                loader_desc_q.single <= tbl_rsp_data[FlagBit];
              end
              2'd1: begin
                loader_desc_q.src[CompPilot] <= '{
                    lfsr: tbl_rsp_data[FlagBit],
                    base: tbl_rsp_data[CodeMemAddrW-1:0]
                };
              end
              default: begin
                loader_desc_q.src[CompData] <= '{
                    lfsr: tbl_rsp_data[FlagBit],
                    base: tbl_rsp_data[CodeMemAddrW-1:0]
                };
                loader_q <= LoaderSend;
              end
            endcase
          end
        end
        LoaderSend: loader_q <= LoaderIdle;
        default:    loader_q <= LoaderIdle;
      endcase
    end
  end

  // LOAD STROBES
  // Each channel has its own registered load strobe, set as the loader
  // enters LoaderSend, because the strobe enables the whole pending state of
  // the channel.
  logic                send_next;
  logic [ChannelW-1:0] send_channel;
  logic [Channels-1:0] chan_load_q;

  assign send_next = (loader_q == LoaderIdle && cmd_take && cmd_known && cmd_i.op == CmdStop)
      || (loader_q == LoaderRead && tbl_rsp_valid[UserLoader] && loader_received_q[1]);
  assign send_channel = (loader_q == LoaderIdle) ? cmd_i.channel : loader_channel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_load_q <= '0;
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        chan_load_q[channel] <= send_next && send_channel == ChannelW'(channel);
      end
    end
  end

  // ENGINE EVENTS AND SLOT
  // The slot of the clock before last is the slot after the current one,
  // which every view selects in advance. The event of every channel is
  // decoded into flops of its own, because its commit steers the whole
  // channel state.
  event_t                event_held_q   [Engines];
  logic   [Channels-1:0] event_valid_q;
  logic   [Channels-1:0] event_commit_q;
  logic   [   SlotW-1:0] slot_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ahead_q   <= '0;
      event_valid_q  <= '0;
      event_commit_q <= '0;
      for (int engine = 0; engine < Engines; engine++) begin
        event_held_q[engine] <= '0;
      end
    end else begin
      slot_ahead_q <= time_i.slot;
      event_held_q <= event_i;
      for (int channel = 0; channel < Channels; channel++) begin
        event_valid_q[channel] <= event_i[channel/SlotsPerSample].valid
            && event_i[channel/SlotsPerSample].slot == SlotW'(channel % SlotsPerSample);
        event_commit_q[channel] <= event_i[channel/SlotsPerSample].valid
            && event_i[channel/SlotsPerSample].slot == SlotW'(channel % SlotsPerSample)
            && event_i[channel/SlotsPerSample].committed;
      end
    end
  end

  // CHANNELS
  logic           [     Channels-1:0] mem_req_pend;
  logic           [     Channels-1:0] mem_req_fill;
  logic           [     Channels-1:0] mem_grant;
  logic           [ CodeMemAddrW-1:0] mem_addr          [Channels];
  svr_code_dest_t                     mem_dest          [Channels];
  svr_code_fill_t                     mem_fill          [ Engines];
  svr_code_sel_t                      mem_fill_sel      [Channels];

  logic           [     Channels-1:0] chan_running;
  logic           [     Channels-1:0] chan_pending;
  logic           [     Channels-1:0] chan_fresh;
  logic           [        ChipW-1:0] chan_chip         [Channels];
  svr_code_desc_t                     chan_cur_desc     [Channels];
  svr_code_desc_t                     chan_pend_desc    [Channels];
  logic           [     Channels-1:0] chan_committed;
  logic           [     Channels-1:0] chan_commit_miss;
  logic           [     Channels-1:0] chan_load;
  svr_window_t                        chan_cur_view     [Channels];
  svr_window_t                        chan_next_view    [Channels];
  logic           [        Comps-1:0] chan_gen_req_pend [Channels];
  logic           [        Comps-1:0] chan_gen_req_fill [Channels];
  svr_code_dest_t                     chan_gen_dest     [Channels];

  logic           [     Channels-1:0] gen_grant;
  logic                               gen_grant_pend    [ Engines];
  logic           [PrefetchWords-1:0] gen_grant_words   [ Engines];
  logic           [        Comps-1:0] chan_gen_req_first[Channels];
  svr_comp_e                          gen_grant_comp    [ Engines];
  svr_code_fill_t                     gen_fill          [ Engines];
  svr_code_sel_t                      gen_fill_sel      [Channels];

  for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
    localparam int unsigned Engine = channel / SlotsPerSample;

    /* verilator lint_off UNUSEDSIGNAL */  // the channel takes the chip
    event_t event_here;
    /* verilator lint_on UNUSEDSIGNAL */

    assign chan_load[channel] = chan_load_q[channel];
    assign event_here         = event_held_q[Engine];

    svr_code_chan u_chan (
        .clk              (clk),
        .rst_n            (rst_n),
        .load_valid_i     (chan_load[channel]),
        .load_op_i        (loader_op_q),
        .load_desc_i      (loader_desc_q),
        .event_valid_i    (event_valid_q[channel]),
        .event_commit_i   (event_commit_q[channel]),
        .event_chip_i     (event_here.chip),
        .mem_req_pend_o   (mem_req_pend[channel]),
        .mem_req_fill_o   (mem_req_fill[channel]),
        .mem_grant_i      (mem_grant[channel]),
        .mem_addr_o       (mem_addr[channel]),
        .mem_dest_o       (mem_dest[channel]),
        .mem_fill_i       (mem_fill[Engine]),
        .mem_sel_i        (mem_fill_sel[channel]),
        .gen_req_pend_o   (chan_gen_req_pend[channel]),
        .gen_req_first_o  (chan_gen_req_first[channel]),
        .gen_req_fill_o   (chan_gen_req_fill[channel]),
        .gen_grant_i      (gen_grant[channel]),
        .gen_grant_pend_i (gen_grant_pend[Engine]),
        .gen_grant_words_i(gen_grant_words[Engine]),
        .gen_grant_comp_i (gen_grant_comp[Engine]),
        .gen_dest_o       (chan_gen_dest[channel]),
        .gen_fill_i       (gen_fill[Engine]),
        .gen_sel_i        (gen_fill_sel[channel]),
        .running_o        (chan_running[channel]),
        .pending_o        (chan_pending[channel]),
        .fresh_o          (chan_fresh[channel]),
        .chip_o           (chan_chip[channel]),
        .cur_desc_o       (chan_cur_desc[channel]),
        .pend_desc_o      (chan_pend_desc[channel]),
        .committed_o      (chan_committed[channel]),
        .commit_miss_o    (chan_commit_miss[channel]),
        .cur_view_o       (chan_cur_view[channel]),
        .next_view_o      (chan_next_view[channel])
    );
  end

  // ENGINES
  logic [Engines-1:0] view_miss;

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    localparam int unsigned First = SlotsPerSample * engine;

    logic           [SlotsPerSample-1:0] running;
    logic           [SlotsPerSample-1:0] pending;
    logic           [SlotsPerSample-1:0] fresh;
    logic           [SlotsPerSample-1:0] cur_reset;
    logic           [SlotsPerSample-1:0] pend_reset;
    logic           [         ChipW-1:0] chip       [SlotsPerSample];
    svr_code_desc_t                      cur_desc   [SlotsPerSample];
    svr_code_desc_t                      pend_desc  [SlotsPerSample];
    logic           [         Comps-1:0] req_pend   [SlotsPerSample];
    logic           [         Comps-1:0] req_first  [SlotsPerSample];
    logic           [         Comps-1:0] req_fill   [SlotsPerSample];
    logic           [SlotsPerSample-1:0] commit;
    logic           [SlotsPerSample-1:0] kill;
    svr_window_t                         cur_view   [SlotsPerSample];
    svr_window_t                         next_view  [SlotsPerSample];
    svr_code_dest_t                      gen_dest   [SlotsPerSample];
    svr_code_sel_t                       fill_sel   [SlotsPerSample];

    always_comb begin
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        running[slot] = chan_running[First+slot];
        pending[slot] = chan_pending[First+slot];
        fresh[slot] = chan_fresh[First+slot];
        chip[slot] = chan_chip[First+slot];
        cur_desc[slot] = chan_cur_desc[First+slot];
        pend_desc[slot] = chan_pend_desc[First+slot];
        req_pend[slot] = chan_gen_req_pend[First+slot];
        req_first[slot] = chan_gen_req_first[First+slot];
        req_fill[slot] = chan_gen_req_fill[First+slot];
        commit[slot] = chan_committed[First+slot];
        kill[slot] = chan_load[First+slot] && loader_op_q != LoadArm;
        cur_view[slot] = chan_cur_view[First+slot];
        next_view[slot] = chan_next_view[First+slot];
        cur_reset[slot]  = chan_committed[First+slot]
            || (chan_load[First+slot] && loader_op_q != LoadArm);
        pend_reset[slot] = chan_committed[First+slot] || chan_load[First+slot];
        gen_dest[slot] = chan_gen_dest[First+slot];
        gen_fill_sel[First+slot] = fill_sel[slot];
      end
    end

    svr_code_lfsr u_lfsr (
        .clk            (clk),
        .rst_n          (rst_n),
        .running_i      (running),
        .cur_desc_i     (cur_desc),
        .pend_desc_i    (pend_desc),
        .req_pend_i     (req_pend),
        .req_first_i    (req_first),
        .req_fill_i     (req_fill),
        .commit_i       (commit),
        .kill_i         (kill),
        .cur_reset_i    (cur_reset),
        .pend_reset_i   (pend_reset),
        .grant_o        (gen_grant[First+:SlotsPerSample]),
        .grant_pend_o   (gen_grant_pend[engine]),
        .grant_words_o  (gen_grant_words[engine]),
        .grant_comp_o   (gen_grant_comp[engine]),
        .grant_dest_i   (gen_dest),
        .fill_o         (gen_fill[engine]),
        .fill_sel_o     (fill_sel),
        .tbl_req_o      (tbl_req[UserGenerator+engine]),
        .tbl_urgent_o   (tbl_urgent[UserGenerator+engine]),
        .tbl_addr_o     (tbl_addr[UserGenerator+engine]),
        .tbl_gnt_i      (tbl_gnt[UserGenerator+engine]),
        .tbl_rsp_valid_i(tbl_rsp_valid[UserGenerator+engine]),
        .tbl_rsp_data_i (tbl_rsp_data)
    );

    svr_code_view #(
        .event_t (event_t),
        .window_t(window_t)
    ) u_view (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot_ahead_i(slot_ahead_q),
        .event_i     (event_i[engine]),
        .event_held_i(event_held_q[engine]),
        .running_i   (running),
        .pending_i   (pending),
        .fresh_i     (fresh),
        .chip_i      (chip),
        .cur_view_i  (cur_view),
        .next_view_i (next_view),
        .window_o    (window_o[engine]),
        .miss_o      (view_miss[engine])
    );
  end

  // CODE SRAM
  logic                    rep_mem_req;
  logic [CodeMemAddrW-1:0] rep_mem_addr;
  logic                    rep_mem_gnt;
  logic                    rep_mem_rsp_valid;
  logic [   CodeWordW-1:0] rep_mem_rsp_data;
  logic                    host_mem_req;
  logic                    host_mem_write;
  logic [CodeMemAddrW-1:0] host_mem_addr;
  logic [    RegDataW-1:0] host_mem_wdata;
  logic [  RegDataW/8-1:0] host_mem_strb;
  logic                    host_mem_done;
  logic [    RegDataW-1:0] host_mem_rdata;

  svr_code_fetch #(
      .Engines(Engines)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_pend_i     (mem_req_pend),
      .req_fill_i     (mem_req_fill),
      .grant_o        (mem_grant),
      .addr_i         (mem_addr),
      .dest_i         (mem_dest),
      .fill_o         (mem_fill),
      .fill_sel_o     (mem_fill_sel),
      .rep_req_i      (rep_mem_req),
      .rep_addr_i     (rep_mem_addr),
      .rep_gnt_o      (rep_mem_gnt),
      .rep_rsp_valid_o(rep_mem_rsp_valid),
      .rep_rsp_data_o (rep_mem_rsp_data),
      .host_req_i     (host_mem_req),
      .host_write_i   (host_mem_write),
      .host_addr_i    (host_mem_addr),
      .host_wdata_i   (host_mem_wdata),
      .host_strb_i    (host_mem_strb),
      .host_done_o    (host_mem_done),
      .host_rdata_o   (host_mem_rdata)
  );

  // REGISTERS AND SLOT TABLE
  logic                    sec_we;
  logic [    SecWordW-1:0] sec_waddr;
  logic [    RegDataW-1:0] sec_wmask;
  logic [    RegDataW-1:0] sec_wdata;
  logic                    sec_len_we;
  logic [     CodeSlotW:0] sec_len_index;
  logic [     SecLenW-1:0] sec_len;
  logic                    guard_valid;
  logic                    guard_memory;
  logic                    guard_sec;
  logic [   CodeSlotW-1:0] guard_slot;
  logic [CodeMemAddrW-1:0] guard_word;
  logic                    guard_done;
  logic                    guard_hit;
  logic                    guard_hold;
  logic                    rep_busy;
  logic                    rep_known;
  logic [   CodeSlotW-1:0] rep_slot;
  logic                    rep_memory;
  logic [CodeMemAddrW-1:0] rep_base;
  logic [CodeWordIdxW-1:0] rep_last_word;

  svr_code_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .Users    (TableUsers)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_ready_i(reg_rsp_ready_i),
      .reg_rsp_o      (reg_rsp_o),
      .tbl_req_i      (tbl_req),
      .tbl_urgent_i   (tbl_urgent),
      .tbl_addr_i     (tbl_addr),
      .tbl_gnt_o      (tbl_gnt),
      .tbl_rsp_valid_o(tbl_rsp_valid),
      .tbl_rsp_data_o (tbl_rsp_data),
      .sec_we_o       (sec_we),
      .sec_waddr_o    (sec_waddr),
      .sec_wmask_o    (sec_wmask),
      .sec_wdata_o    (sec_wdata),
      .sec_len_we_o   (sec_len_we),
      .sec_len_index_o(sec_len_index),
      .sec_len_o      (sec_len),
      .guard_valid_o  (guard_valid),
      .guard_memory_o (guard_memory),
      .guard_sec_o    (guard_sec),
      .guard_slot_o   (guard_slot),
      .guard_word_o   (guard_word),
      .guard_done_i   (guard_done),
      .guard_hit_i    (guard_hit),
      .guard_hold_i   (guard_hold),
      .hold_o         (reg_hold),
      .mem_req_o      (host_mem_req),
      .mem_write_o    (host_mem_write),
      .mem_addr_o     (host_mem_addr),
      .mem_wdata_o    (host_mem_wdata),
      .mem_strb_o     (host_mem_strb),
      .mem_done_i     (host_mem_done),
      .mem_rdata_i    (host_mem_rdata)
  );

  // SECONDARY CODES
  svr_code_sec #(
      .sec_req_t(sec_req_t),
      .sec_rsp_t(sec_rsp_t),
      .Readers  (SecReaders)
  ) u_sec (
      .clk        (clk),
      .rst_n      (rst_n),
      .we_i       (sec_we),
      .waddr_i    (sec_waddr),
      .wmask_i    (sec_wmask),
      .wdata_i    (sec_wdata),
      .len_we_i   (sec_len_we),
      .len_index_i(sec_len_index),
      .len_i      (sec_len),
      .sec_req_i  (sec_req_i),
      .sec_rsp_o  (sec_rsp_o)
  );

  // IN-USE CHECK
  svr_code_guard #(
      .Channels  (Channels),
      .sec_held_t(sec_held_t)
  ) u_guard (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid_i  (guard_valid),
      .check_memory_i (guard_memory),
      .check_sec_i    (guard_sec),
      .check_slot_i   (guard_slot),
      .check_word_i   (guard_word),
      .check_done_o   (guard_done),
      .check_hit_o    (guard_hit),
      .hold_o         (guard_hold),
      .running_i      (chan_running),
      .pending_i      (chan_pending),
      .cur_desc_i     (chan_cur_desc),
      .pend_desc_i    (chan_pend_desc),
      .loader_busy_i  (loader_q != LoaderIdle && loader_op_q != LoadStop),
      .loader_send_i  (loader_q == LoaderSend && loader_op_q != LoadStop),
      .loader_desc_i  (loader_desc_q),
      .rep_busy_i     (rep_busy),
      .rep_known_i    (rep_known),
      .rep_slot_i     (rep_slot),
      .rep_memory_i   (rep_memory),
      .rep_base_i     (rep_base),
      .rep_last_word_i(rep_last_word),
      .sec_held_i     (sec_held_i)
  );

  // REPLICA
  svr_code_replica #(
      .rep_req_t(rep_req_t),
      .rep_rsp_t(rep_rsp_t)
  ) u_replica (
      .clk            (clk),
      .rst_n          (rst_n),
      .rep_req_valid_i(rep_req_valid_i),
      .rep_req_ready_o(rep_req_ready_o),
      .rep_req_i      (rep_req_i),
      .rep_valid_o    (rep_valid_o),
      .rep_ready_i    (rep_ready_i),
      .rep_o          (rep_o),
      .hold_i         (reg_hold),
      .busy_o         (rep_busy),
      .known_o        (rep_known),
      .slot_o         (rep_slot),
      .memory_o       (rep_memory),
      .base_o         (rep_base),
      .last_word_o    (rep_last_word),
      .tbl_req_o      (tbl_req[UserReplica]),
      .tbl_addr_o     (tbl_addr[UserReplica]),
      .tbl_gnt_i      (tbl_gnt[UserReplica]),
      .tbl_rsp_valid_i(tbl_rsp_valid[UserReplica]),
      .tbl_rsp_data_i (tbl_rsp_data),
      .mem_req_o      (rep_mem_req),
      .mem_addr_o     (rep_mem_addr),
      .mem_gnt_i      (rep_mem_gnt),
      .mem_rsp_valid_i(rep_mem_rsp_valid),
      .mem_rsp_data_i (rep_mem_rsp_data)
  );

  // MISS COUNTER
  // An engine has one event per clock, so it adds at most a view miss and a
  // commit miss. The two bits per engine are registered, summed in groups of
  // four and then in one adder chain, each step behind a register.
  localparam int unsigned MissBits = 2 * Engines;
  localparam int unsigned Groups = (MissBits + 3) / 4;
  localparam int unsigned GroupW = 3;
  localparam int unsigned MissSumW = $clog2(MissBits + 1);

  logic [MissBits-1:0] miss_bits_q;
  logic [  GroupW-1:0] miss_group_q[Groups];
  logic [MissSumW-1:0] miss_sum;
  logic [MissSumW-1:0] miss_sum_q;
  logic [   MissW-1:0] miss_q;
  logic [ Engines-1:0] commit_miss;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      commit_miss[engine] = |chan_commit_miss[SlotsPerSample*engine+:SlotsPerSample];
    end
    miss_sum = '0;
    for (int group = 0; group < Groups; group++) begin
      miss_sum = miss_sum + MissSumW'(miss_group_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_bits_q <= '0;
      miss_sum_q  <= '0;
      miss_q      <= '0;
      for (int group = 0; group < Groups; group++) begin
        miss_group_q[group] <= '0;
      end
    end else begin
      miss_bits_q <= {view_miss, commit_miss};
      for (int group = 0; group < Groups; group++) begin
        logic [GroupW-1:0] count;
        count = '0;
        for (int member = 4 * group; member < 4 * group + 4 && member < MissBits; member++) begin
          count = count + GroupW'(miss_bits_q[member]);
        end
        miss_group_q[group] <= count;
      end
      miss_sum_q <= miss_sum;
      if (miss_sum_q != '0) begin
        miss_q <= ({1'b0, miss_q} + (MissW + 1)'(miss_sum_q) > (MissW + 1)'({MissW{1'b1}}))
            ? '1 : miss_q + MissW'(miss_sum_q);
      end
    end
  end

  assign window_miss_o = miss_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */  // the lag needs the sample and slot only
  function automatic bit event_on_time(time_t now, event_t happened);
    longint lag;
    lag = 3 * (longint'(now.sample) - longint'(happened.sample))
        + longint'(now.slot) - longint'(happened.slot);
    return lag == 1 || lag == 2;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) view_miss == '0)
  else $error("chip window presented without a word an arm may read");

  assert property (@(posedge clk) disable iff (!rst_n) chan_commit_miss == '0)
  else $error("commit with an incomplete prefetch");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> cmd_known)
  else $error("command for channel %0d, which this build lacks", cmd_i.channel);

  // The lag is checked on registered copies so that both sides are sampled
  // in the same clock.
  time_t  time_seen_q;
  event_t event_seen_q[Engines];

  always_ff @(posedge clk) begin
    time_seen_q  <= time_i;
    event_seen_q <= event_i;
  end

  for (genvar channel = 0; channel < Channels; channel++) begin : g_strobe_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        chan_load_q[channel] == (loader_q == LoaderSend && loader_channel_q == ChannelW'(channel)))
    else $error("load strobe of channel %0d out of step with the loader", channel);

    assert property (@(posedge clk) disable iff (!rst_n)
        event_valid_q[channel] == (event_held_q[channel/SlotsPerSample].valid
        && event_held_q[channel/SlotsPerSample].slot == SlotW'(channel % SlotsPerSample)))
    else $error("event flag of channel %0d out of step with the engine event", channel);
  end

  // The views select the next slot from the slot of the clock before last
  logic time_primed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_primed_q <= 1'b0;
    end else begin
      time_primed_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) time_primed_q |->
      time_i.slot == ((time_seen_q.slot == SlotW'(SlotsPerSample - 1)) ? '0 : time_seen_q.slot + 1'b1))
  else $error("slot did not advance by one");

  for (genvar engine = 0; engine < Engines; engine++) begin : g_event_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        event_seen_q[engine].valid |-> event_on_time(
        time_seen_q, event_seen_q[engine]
    ))
    else $error("event of engine %0d not one or two clocks after its sample", engine);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
