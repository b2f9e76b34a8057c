// Code memory, code slots and the code word service of the correlator engines.
module svr_code
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type reg_req_t = svr_reg_req_t,
    parameter type reg_rsp_t = svr_reg_rsp_t,
    parameter type cmd_t = svr_chcmd_t,
    parameter type event_t = svr_eng_event_t,
    parameter type word_req_t = svr_word_tag_t,
    parameter type word_t = svr_word_t,
    parameter type armed_t = svr_code_armed_t,
    parameter type sec_req_t = svr_sec_req_t,
    parameter type sec_rsp_t = svr_sec_rsp_t,
    parameter type rep_req_t = svr_replica_req_t,
    parameter type rep_rsp_t = svr_replica_rsp_t,
    parameter type sec_held_t = svr_sec_held_t,
    parameter int unsigned MissW = 16,
    localparam int unsigned Engines = Cfg.Engines
) (
    input logic clk,
    input logic rst_n,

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

    /* verilator lint_off UNUSEDSIGNAL */  // only the commit flag and the slot are needed here
    input event_t event_i[Engines],
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      [Engines-1:0] word_req_valid_i,
    output logic      [Engines-1:0] word_req_ready_o,
    input  word_req_t               word_req_i      [Engines],
    output logic      [Engines-1:0] word_valid_o,
    output word_t                   word_o          [Engines],
    input  logic      [Engines-1:0] word_credit_i,
    output logic      [Engines-1:0] armed_valid_o,
    output armed_t                  armed_o         [Engines],

    input  sec_req_t  sec_req_i,
    output sec_rsp_t  sec_rsp_o,
    input  sec_held_t sec_held_i, // secondary slots in use by svr_lock

    input  logic     rep_req_valid_i,
    output logic     rep_req_ready_o,
    input  rep_req_t rep_req_i,
    output logic     rep_valid_o,
    input  logic     rep_ready_i,
    output rep_rsp_t rep_o,

    output logic [MissW-1:0] gold_miss_o
);

  localparam int unsigned Channels = SlotsPerSample * Engines;
  localparam int unsigned TableUsers = 2;
  localparam int unsigned UserLoader = 0;
  localparam int unsigned UserReplica = 1;
  localparam int unsigned HeadWords = 3;
  localparam int unsigned GoldWords = 2 * CompWords - 2;  // generator words of both components
  localparam int unsigned ReadW = 4;

  function automatic logic [EngineW-1:0] engine_of(logic [ChannelW-1:0] channel);
    logic [EngineW-1:0] engine;
    engine = '0;
    for (int index = 1; index < MaxEngines; index++) begin
      if (32'(channel) >= SlotsPerSample * index) begin
        engine = EngineW'(index);
      end
    end
    return engine;
  endfunction

  // TABLE PORT
  logic [TableUsers-1:0] tbl_req;
  logic [TableUsers-1:0] tbl_urgent;
  logic [TableAddrW-1:0] tbl_addr      [TableUsers];
  logic [TableUsers-1:0] tbl_gnt;
  logic [TableUsers-1:0] tbl_rsp_valid;
  logic [  RegDataW-1:0] tbl_rsp_data;

  assign tbl_urgent = 2'b01;

  // COMMAND LOADER
  // A start or arm reads CODE and both SOURCE words of its slot, then the
  // generator words of each Gold component, and the channel's assignment
  // row beside them. It writes the slot entry into the entry that is not
  // current and tells the engine. A stop only releases the channel.
  typedef enum logic [2:0] {
    LoaderIdle,
    LoaderHead,
    LoaderGold,
    LoaderWrite
  } loader_e;

  loader_e                             loader_q;
  logic                                alive_q;
  logic                                loader_start_q;
  logic                [ ChannelW-1:0] loader_channel_q;
  logic                [  EngineW-1:0] loader_engine_q;
  logic                [    SlotW-1:0] loader_slot_q;
  logic                [CodeSlotW-1:0] loader_code_slot_q;
  logic                [    ReadW-1:0] issued_q;
  logic                [    ReadW-1:0] received_q;
  logic                [    ReadW-1:0] gold_end_q;
  logic                [    ChipW-1:0] length_q;
  logic                                single_q;
  svr_code_src_t       [    Comps-1:0] src_q;
  logic                [ RegDataW-1:0] taps_word_q;
  svr_code_lfsr_desc_t [    Comps-1:0] gold_q;
  logic                                row_seen_q;
  logic                                row_asked_q;
  logic                [   StampW-1:0] latest_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the loader needs the latest stamp only
  svr_code_row_t                       row_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                row_valid;
  logic                                cmd_take;
  logic                                cmd_known;
  logic                                reg_hold;
  logic                                row_read;
  logic                                row_write;
  logic                [  Engines-1:0] load_cur;  // current bit of the loaded slot after this clock
  logic                                target;
  svr_code_entry_t                     new_entry;
  svr_code_row_t                       row_wdata;
  svr_code_row_t                       row_wmask;
  logic                [   StampW-1:0] new_stamp;
  logic                                head_done;
  logic                [    ReadW-1:0] gold_begin;
  logic                [    ReadW-1:0] gold_end;

  // Strobes of the clock after the row write or stop
  logic                 load_q;
  logic                 load_start_q;
  logic [ ChannelW-1:0] load_channel_q;
  logic [  EngineW-1:0] load_engine_q;
  logic [    SlotW-1:0] load_slot_q;
  logic [CodeSlotW-1:0] load_code_slot_q;
  logic                 stop_q;
  logic [ ChannelW-1:0] stop_channel_q;

  assign cmd_ready_o = alive_q && loader_q == LoaderIdle && !reg_hold;
  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign cmd_known   = 32'(cmd_i.channel) < Channels;

  // Generator words 0 to 3 belong to the pilot, 4 to 7 to the data component
  always_comb begin
    tbl_req[UserLoader]  = 1'b0;
    tbl_addr[UserLoader] = TableAddrW'({loader_code_slot_q, WordCode});
    if (loader_q == LoaderHead && issued_q < ReadW'(HeadWords)) begin
      tbl_req[UserLoader] = 1'b1;
      unique case (issued_q)
        4'd0:    tbl_addr[UserLoader] = TableAddrW'({loader_code_slot_q, WordCode});
        4'd1:    tbl_addr[UserLoader] = TableAddrW'({loader_code_slot_q, WordPilotSource});
        default: tbl_addr[UserLoader] = TableAddrW'({loader_code_slot_q, WordDataSource});
      endcase
    end else if (loader_q == LoaderGold && issued_q < gold_end_q) begin
      tbl_req[UserLoader] = 1'b1;
      tbl_addr[UserLoader] = TableAddrW'({loader_code_slot_q, WordPilotSource})
          + TableAddrW'(1) + TableAddrW'(issued_q) + TableAddrW'(issued_q[2]);
    end
  end

  assign head_done = loader_q == LoaderHead && tbl_rsp_valid[UserLoader]
      && received_q == ReadW'(HeadWords - 1);

  // Both sources are known once the last head word arrives
  always_comb begin
    gold_begin = src_q[CompPilot].lfsr ? ReadW'(0) : ReadW'(GoldWords / 2);
    gold_end   = (tbl_rsp_data[FlagBit] && !single_q) ? ReadW'(GoldWords) : ReadW'(GoldWords / 2);
  end

  // ASSIGNMENT WRITE
  // The entry is chosen in the clock after row_write, in which the channel
  // state is updated, as the one that is not current after that clock's
  // commit. A commit arriving between the two clocks would otherwise make
  // the rewritten entry current. The row RAM write follows one clock later.
  // The row is formed from the loader's registers in the clock of the
  // choice, which a command taken then changes only at its end. Both entry
  // fields carry the new entry, so only the mask depends on the late choice.
  always_comb begin
    target = 1'b1;
    for (int engine = 0; engine < Engines; engine++) begin
      if (load_engine_q == EngineW'(engine)) begin
        target = !load_cur[engine];
      end
    end
    new_stamp        = latest_q + 1'b1;
    new_entry.stamp  = new_stamp;
    new_entry.slot   = loader_code_slot_q;
    new_entry.length = length_q;
    new_entry.single = single_q;
    for (int comp = 0; comp < Comps; comp++) begin
      new_entry.comp[comp].src  = src_q[comp];
      new_entry.comp[comp].gold = gold_q[comp];
    end
    row_wdata               = '0;
    row_wmask               = '0;
    row_wdata.latest        = new_stamp;
    row_wmask.latest        = '1;
    row_wdata.entry         = {Entries{new_entry}};
    row_wmask.entry[target] = '1;
  end

  assign row_read  = loader_q == LoaderHead && !row_asked_q;
  assign row_write = loader_q == LoaderWrite && row_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q            <= 1'b0;
      loader_q           <= LoaderIdle;
      loader_start_q     <= 1'b0;
      loader_channel_q   <= '0;
      loader_engine_q    <= '0;
      loader_slot_q      <= '0;
      loader_code_slot_q <= '0;
      issued_q           <= '0;
      received_q         <= '0;
      gold_end_q         <= '0;
      length_q           <= '0;
      single_q           <= 1'b0;
      src_q              <= '0;
      taps_word_q        <= '0;
      gold_q             <= '0;
      row_seen_q         <= 1'b0;
      latest_q           <= '0;
    end else begin
      alive_q <= 1'b1;
      if (row_valid) begin
        row_seen_q <= 1'b1;
        latest_q   <= row_seen.latest;
      end

      unique case (loader_q)
        LoaderIdle: begin
          if (cmd_take && cmd_known && (cmd_i.op == CmdStart || cmd_i.op == CmdArm)) begin
            loader_start_q     <= cmd_i.op == CmdStart;
            loader_channel_q   <= cmd_i.channel;
            loader_engine_q    <= engine_of(cmd_i.channel);
            loader_slot_q      <= SlotW'(cmd_i.channel - SlotsPerSample * engine_of(cmd_i.channel));
            loader_code_slot_q <= cmd_i.words.code_slot;
            issued_q           <= '0;
            received_q         <= '0;
            gold_q             <= '0;
            row_seen_q         <= 1'b0;
            loader_q           <= LoaderHead;
          end
        end

        LoaderHead: begin
          if (tbl_req[UserLoader] && tbl_gnt[UserLoader]) begin
            issued_q <= issued_q + 1'b1;
          end
          if (tbl_rsp_valid[UserLoader]) begin
            received_q <= received_q + 1'b1;
            unique case (received_q)
              4'd0: begin
                length_q <= tbl_rsp_data[ChipW-1:0];
                single_q <= tbl_rsp_data[FlagBit];
              end
              4'd1: begin
                src_q[CompPilot] <= '{
                    lfsr: tbl_rsp_data[FlagBit],
                    base: tbl_rsp_data[CodeMemAddrW-1:0]
                };
              end
              default: begin
                src_q[CompData] <= '{
                    lfsr: tbl_rsp_data[FlagBit],
                    base: tbl_rsp_data[CodeMemAddrW-1:0]
                };
              end
            endcase
          end
          if (head_done) begin
            issued_q   <= gold_begin;
            received_q <= gold_begin;
            gold_end_q <= gold_end;
            loader_q   <= (gold_begin == gold_end) ? LoaderWrite : LoaderGold;
          end
        end

        LoaderGold: begin
          if (tbl_req[UserLoader] && tbl_gnt[UserLoader]) begin
            issued_q <= issued_q + 1'b1;
          end
          if (tbl_rsp_valid[UserLoader]) begin
            received_q <= received_q + 1'b1;
            if (!received_q[0]) begin
              taps_word_q <= tbl_rsp_data;
            end else if (!received_q[1]) begin
              gold_q[received_q[2]].a <= lfsr_reg_decode(taps_word_q, tbl_rsp_data);
            end else begin
              gold_q[received_q[2]].b <= lfsr_reg_decode(taps_word_q, tbl_rsp_data);
            end
            if (received_q + 1'b1 == gold_end_q) begin
              loader_q <= LoaderWrite;
            end
          end
        end

        LoaderWrite: begin
          if (row_write) begin
            loader_q <= LoaderIdle;
          end
        end

        default: loader_q <= LoaderIdle;
      endcase
    end
  end

  // Row request flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_asked_q <= 1'b0;
    end else if (loader_q == LoaderIdle) begin
      row_asked_q <= 1'b0;
    end else if (row_read) begin
      row_asked_q <= 1'b1;
    end
  end

  // COMMAND STROBES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q           <= 1'b0;
      load_start_q     <= 1'b0;
      load_channel_q   <= '0;
      load_engine_q    <= '0;
      load_slot_q      <= '0;
      load_code_slot_q <= '0;
      stop_q           <= 1'b0;
      stop_channel_q   <= '0;
    end else begin
      load_q           <= row_write;
      load_start_q     <= loader_start_q;
      load_channel_q   <= loader_channel_q;
      load_engine_q    <= loader_engine_q;
      load_slot_q      <= loader_slot_q;
      load_code_slot_q <= loader_code_slot_q;
      stop_q           <= loader_q == LoaderIdle && cmd_take && cmd_known && cmd_i.op == CmdStop;
      stop_channel_q   <= cmd_i.channel;
    end
  end

  // ARMED NOTICES
  // Sent in the clock the entry is chosen, a clock before the assignment RAM
  // is written and two before an engine request can read it.
  logic   [Engines-1:0] armed_valid_q;
  armed_t               armed_q       [Engines];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_valid_q <= '0;
      for (int engine = 0; engine < Engines; engine++) begin
        armed_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < Engines; engine++) begin
        armed_valid_q[engine] <= row_write && loader_engine_q == EngineW'(engine);
        if (row_write && loader_engine_q == EngineW'(engine)) begin
          armed_q[engine] <= '{
              slot: loader_slot_q,
              stamp: new_stamp,
              length: length_q,
              single: single_q
          };
        end
      end
    end
  end

  assign armed_valid_o = armed_valid_q;
  assign armed_o       = armed_q;

  // CHANNEL STATE
  // Which entry is current, which entries are live and the slots they name,
  // kept by each engine for its own three channels. A commit releases the
  // entry it leaves, a start releases the current entry, a stop both. The
  // lookup and the loader read these bits through a 3-way select inside the
  // engine and then a select by engine.
  logic [  Entries-1:0] head_live       [Engines];  // live bits after this clock, request head
  logic [          2:0] scan_step;
  logic [CodeSlotW-1:0] check_slot;
  logic [CodeSlots-1:0] covers;
  logic [  Engines-1:0] scan_slot_hit_q;
  logic [  Engines-1:0] scan_word_hit_q;

  for (genvar engine = 0; engine < Engines; engine++) begin : g_channels
    logic [SlotsPerSample-1:0] cur_q;
    logic [Entries-1:0] live_q[SlotsPerSample];
    logic [CodeSlotW-1:0] entry_slot_q[SlotsPerSample][Entries];
    logic [SlotsPerSample-1:0] commit_now;
    logic [SlotsPerSample-1:0] cur_next;
    logic [Entries-1:0] live_next[SlotsPerSample];
    logic [SlotsPerSample-1:0] load_hit;
    logic [SlotsPerSample-1:0] stop_hit;

    always_comb begin
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        localparam int unsigned Channel = SlotsPerSample * engine;
        commit_now[slot] = event_i[engine].valid && event_i[engine].committed
            && event_i[engine].slot == SlotW'(slot);
        cur_next[slot] = cur_q[slot] ^ commit_now[slot];
        load_hit[slot] = load_q && load_channel_q == ChannelW'(Channel + slot);
        stop_hit[slot] = stop_q && stop_channel_q == ChannelW'(Channel + slot);

        // The loaded entry is the one not current after this clock's commit
        live_next[slot] = live_q[slot];
        if (commit_now[slot]) begin
          live_next[slot][cur_q[slot]] = 1'b0;
        end
        if (load_hit[slot]) begin
          live_next[slot][!cur_next[slot]] = 1'b1;
          if (load_start_q) begin
            live_next[slot][cur_next[slot]] = 1'b0;
          end
        end
        if (stop_hit[slot]) begin
          live_next[slot] = '0;
        end
      end

      load_cur[engine] = 1'b0;
      head_live[engine] = '0;
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        if (load_slot_q == SlotW'(slot)) begin
          load_cur[engine] = cur_next[slot];
        end
        if (word_req_i[engine].slot == SlotW'(slot)) begin
          head_live[engine] = live_next[slot];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cur_q <= '0;
        for (int slot = 0; slot < SlotsPerSample; slot++) begin
          live_q[slot] <= '0;
          for (int index = 0; index < Entries; index++) begin
            entry_slot_q[slot][index] <= '0;
          end
        end
      end else begin
        cur_q <= cur_next;
        for (int slot = 0; slot < SlotsPerSample; slot++) begin
          live_q[slot] <= live_next[slot];
          if (load_hit[slot]) begin
            entry_slot_q[slot][!cur_next[slot]] <= load_code_slot_q;
          end
        end
      end
    end

    // In-use scan: the entry named by the guard's step is compared with
    // the slot checked, or looked up in the map of slots whose memory code
    // holds the word checked.
    logic                 scan_live;
    logic [CodeSlotW-1:0] scan_slot;

    always_comb begin
      scan_live = live_q[scan_step[2:1]][scan_step[0]];
      scan_slot = entry_slot_q[scan_step[2:1]][scan_step[0]];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_slot_hit_q[engine] <= 1'b0;
        scan_word_hit_q[engine] <= 1'b0;
      end else begin
        scan_slot_hit_q[engine] <= scan_live && scan_slot == check_slot;
        scan_word_hit_q[engine] <= scan_live && covers[scan_slot];
      end
    end
  end

  // The step runs over the six entries of an engine, which slot 3 does not
  // reach.
  logic scan_slot_any_q;
  logic scan_word_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_slot_any_q <= 1'b0;
      scan_word_any_q <= 1'b0;
    end else begin
      scan_slot_any_q <= |scan_slot_hit_q;
      scan_word_any_q <= |scan_word_hit_q;
    end
  end

  // LOOKUP
  localparam int unsigned JobGroups = (Engines + (1 << JobFanoutW) - 1) >> JobFanoutW;

  logic                            mem_valid;
  logic                            mem_ready;
  svr_code_mem_req_t               mem_req;
  logic              [Engines-1:0] job_free;
  logic              [Engines-1:0] job_load;
  svr_code_job_t                   job       [JobGroups];
  logic              [Engines-1:0] ctx_write;
  logic              [Engines-1:0] ctx_entry;
  logic              [  SlotW-1:0] ctx_slot  [  Engines];
  svr_comp_e                       ctx_comp  [  Engines];
  svr_code_ctx_t                   ctx       [  Engines];
  logic              [Engines-1:0] ctx_grant;
  logic              [Engines-1:0] gen_miss;
  svr_word_tag_t                   word_req  [  Engines];

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      word_req[engine] = word_req_i[engine];
    end
  end

  svr_code_lookup #(
      .Engines(Engines)
  ) u_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid_i  (word_req_valid_i),
      .req_ready_o  (word_req_ready_o),
      .req_i        (word_req),
      .credit_i     (word_credit_i),
      .release_i    (gen_miss),
      .head_live_i  (head_live),
      .row_read_i   (row_read),
      .row_write_i  (load_q),
      .row_channel_i(loader_channel_q),
      .row_wdata_i  (row_wdata),
      .row_wmask_i  (row_wmask),
      .row_valid_o  (row_valid),
      .row_o        (row_seen),
      .mem_valid_o  (mem_valid),
      .mem_ready_i  (mem_ready),
      .mem_o        (mem_req),
      .job_free_i   (job_free),
      .job_load_o   (job_load),
      .job_o        (job),
      .ctx_write_i  (ctx_write),
      .ctx_entry_i  (ctx_entry),
      .ctx_slot_i   (ctx_slot),
      .ctx_comp_i   (ctx_comp),
      .ctx_i        (ctx),
      .ctx_grant_o  (ctx_grant)
  );

  // GOLD GENERATORS AND RETURNED WORDS
  // A code SRAM word goes out in the clock after its read register is
  // loaded, and a finished Gold word waits for a clock without one.
  logic          [  Engines-1:0] fill_hot;
  svr_word_tag_t                 fill_tag;
  logic          [CodeWordW-1:0] fill_chips;
  logic          [  Engines-1:0] word_valid_q;
  word_t                         word_q       [Engines];

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    logic      gen_valid;
    svr_word_t gen_word;
    logic      gen_take;

    assign gen_take = gen_valid && !fill_hot[engine];

    svr_code_gold u_gold (
        .clk         (clk),
        .rst_n       (rst_n),
        .job_load_i  (job_load[engine]),
        .job_i       (job[engine>>JobFanoutW]),
        .job_free_o  (job_free[engine]),
        .ctx_write_o (ctx_write[engine]),
        .ctx_entry_o (ctx_entry[engine]),
        .ctx_slot_o  (ctx_slot[engine]),
        .ctx_comp_o  (ctx_comp[engine]),
        .ctx_o       (ctx[engine]),
        .ctx_grant_i (ctx_grant[engine]),
        .word_valid_o(gen_valid),
        .word_o      (gen_word),
        .word_take_i (gen_take),
        .miss_o      (gen_miss[engine])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_valid_q[engine] <= 1'b0;
      end else begin
        word_valid_q[engine] <= fill_hot[engine] || gen_take;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_hot[engine]) begin
        word_q[engine] <= '{tag: fill_tag, chips: fill_chips};
      end else if (gen_take) begin
        word_q[engine] <= gen_word;
      end
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o       = word_q;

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
      .mem_valid_i    (mem_valid),
      .mem_ready_o    (mem_ready),
      .mem_i          (mem_req),
      .fill_hot_o     (fill_hot),
      .fill_tag_o     (fill_tag),
      .fill_chips_o   (fill_chips),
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
  logic                         sec_we;
  logic      [    SecWordW-1:0] sec_waddr;
  logic      [    RegDataW-1:0] sec_wmask;
  logic      [    RegDataW-1:0] sec_wdata;
  logic                         sec_len_we;
  logic      [     CodeSlotW:0] sec_len_index;
  logic      [     SecLenW-1:0] sec_len;
  logic                         slot_write;
  logic      [   CodeSlotW-1:0] slot_write_slot;
  logic      [   SlotWordW-1:0] slot_write_word;
  logic      [    RegDataW-1:0] slot_write_data;
  logic      [    RegDataW-1:0] slot_write_mask;
  logic                         guard_valid;
  logic                         guard_memory;
  logic                         guard_sec;
  logic      [   CodeSlotW-1:0] guard_slot;
  logic      [CodeMemAddrW-1:0] guard_word;
  logic                         guard_done;
  logic                         guard_hit;
  logic                         guard_hold;
  logic                         rep_busy;
  logic                         rep_known;
  logic      [   CodeSlotW-1:0] rep_slot;
  svr_comp_e                    rep_comp;

  svr_code_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .Users    (TableUsers)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_req_valid_i  (reg_req_valid_i),
      .reg_req_ready_o  (reg_req_ready_o),
      .reg_req_i        (reg_req_i),
      .reg_rsp_valid_o  (reg_rsp_valid_o),
      .reg_rsp_ready_i  (reg_rsp_ready_i),
      .reg_rsp_o        (reg_rsp_o),
      .tbl_req_i        (tbl_req),
      .tbl_urgent_i     (tbl_urgent),
      .tbl_addr_i       (tbl_addr),
      .tbl_gnt_o        (tbl_gnt),
      .tbl_rsp_valid_o  (tbl_rsp_valid),
      .tbl_rsp_data_o   (tbl_rsp_data),
      .sec_we_o         (sec_we),
      .sec_waddr_o      (sec_waddr),
      .sec_wmask_o      (sec_wmask),
      .sec_wdata_o      (sec_wdata),
      .sec_len_we_o     (sec_len_we),
      .sec_len_index_o  (sec_len_index),
      .sec_len_o        (sec_len),
      .slot_write_o     (slot_write),
      .slot_write_slot_o(slot_write_slot),
      .slot_write_word_o(slot_write_word),
      .slot_write_data_o(slot_write_data),
      .slot_write_mask_o(slot_write_mask),
      .guard_valid_o    (guard_valid),
      .guard_memory_o   (guard_memory),
      .guard_sec_o      (guard_sec),
      .guard_slot_o     (guard_slot),
      .guard_word_o     (guard_word),
      .guard_done_i     (guard_done),
      .guard_hit_i      (guard_hit),
      .guard_hold_i     (guard_hold),
      .hold_o           (reg_hold),
      .mem_req_o        (host_mem_req),
      .mem_write_o      (host_mem_write),
      .mem_addr_o       (host_mem_addr),
      .mem_wdata_o      (host_mem_wdata),
      .mem_strb_o       (host_mem_strb),
      .mem_done_i       (host_mem_done),
      .mem_rdata_i      (host_mem_rdata)
  );

  // SECONDARY CODES
  sec_req_t sec_reqs[1];
  sec_rsp_t sec_rsps[1];

  assign sec_reqs[0] = sec_req_i;
  assign sec_rsp_o   = sec_rsps[0];

  svr_code_sec #(
      .sec_req_t(sec_req_t),
      .sec_rsp_t(sec_rsp_t),
      .Readers  (1)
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
      .sec_req_i  (sec_reqs),
      .sec_rsp_o  (sec_rsps)
  );

  // IN-USE CHECK
  logic [CodeSlots-1:0] rep_use_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_use_q <= '0;
    end else begin
      rep_use_q <= rep_busy ? CodeSlots'(1) << rep_slot : '0;
    end
  end

  svr_code_guard #(
      .sec_held_t(sec_held_t)
  ) u_guard (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_valid_i    (guard_valid),
      .check_memory_i   (guard_memory),
      .check_sec_i      (guard_sec),
      .check_slot_i     (guard_slot),
      .check_word_i     (guard_word),
      .check_done_o     (guard_done),
      .check_hit_o      (guard_hit),
      .hold_o           (guard_hold),
      .slot_write_i     (slot_write),
      .slot_write_slot_i(slot_write_slot),
      .slot_write_word_i(slot_write_word),
      .slot_write_data_i(slot_write_data),
      .slot_write_mask_i(slot_write_mask),
      .scan_step_o      (scan_step),
      .scan_slot_o      (check_slot),
      .covers_o         (covers),
      .slot_hit_i       (scan_slot_any_q),
      .word_hit_i       (scan_word_any_q),
      .rep_use_i        (rep_use_q),
      .rep_known_i      (rep_known),
      .rep_comp_i       (rep_comp),
      .loader_busy_i    (loader_q != LoaderIdle || load_q),
      .sec_held_i       (sec_held_i)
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
      .comp_o         (rep_comp),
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
  // The miss bits of the generators are registered, counted in groups of
  // four and the groups summed, each step behind a register.
  localparam int unsigned Groups = (Engines + 3) / 4;
  localparam int unsigned GroupW = 3;
  localparam int unsigned MissSumW = $clog2(Engines + 1);

  logic [ Engines-1:0] miss_bits_q;
  logic [  GroupW-1:0] miss_group_q[Groups];
  logic [MissSumW-1:0] miss_sum;
  logic [MissSumW-1:0] miss_sum_q;
  logic [   MissW-1:0] miss_q;

  always_comb begin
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
      miss_bits_q <= gen_miss;
      for (int group = 0; group < Groups; group++) begin
        logic [GroupW-1:0] count;
        count = '0;
        for (int member = 4 * group; member < 4 * group + 4 && member < Engines; member++) begin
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

  assign gold_miss_o = miss_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> cmd_known)
  else $error("command for channel %0d, which this build lacks", cmd_i.channel);

  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> loader_q != LoaderIdle)
  else $error("assignment row returned to an idle loader");

  assert property (@(posedge clk) disable iff (!rst_n)
      loader_q == LoaderWrite && !row_seen_q |-> row_asked_q)
  else $error("loader waits for an assignment row it never asked for");

  // Words handed to an engine and not yet credited back
  for (genvar engine = 0; engine < Engines; engine++) begin : g_credit_checks
    logic [$clog2(LandingWords+2)-1:0] held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + word_valid_q[engine] - word_credit_i[engine];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) <= LandingWords)
    else $error("engine %0d holds more words than it has landing entries", engine);

    assert property (@(posedge clk) disable iff (!rst_n)
        word_credit_i[engine] |-> held_q != '0 || word_valid_q[engine])
    else $error("engine %0d returned a credit for no word", engine);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
