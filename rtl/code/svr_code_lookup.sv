// Word request arbitration, assignment lookup and credits of the engines.
module svr_code_lookup
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter int unsigned Engines = 16,
    parameter int unsigned MemQueueDepth = 8,
    localparam int unsigned Channels = SlotsPerSample * Engines,
    localparam int unsigned JobGroups = (Engines + (1 << JobFanoutW) - 1) >> JobFanoutW
) (
    input logic clk,
    input logic rst_n,

    input  logic          [Engines-1:0] req_valid_i,
    output logic          [Engines-1:0] req_ready_o,
    input  svr_word_tag_t               req_i      [ Engines],
    input  logic          [Engines-1:0] credit_i,
    input  logic          [Engines-1:0] release_i,              // credit of a Gold word not made

    input  logic                         row_read_i,
    input  logic                         row_write_i,
    input  logic          [ChannelW-1:0] row_channel_i,
    input  svr_code_row_t                row_wdata_i,
    input  svr_code_row_t                row_wmask_i,
    output logic                         row_valid_o,
    output svr_code_row_t                row_o,

    output logic              mem_valid_o,
    input  logic              mem_ready_i,
    output svr_code_mem_req_t mem_o,

    input  logic          [Engines-1:0] job_free_i,
    output logic          [Engines-1:0] job_load_o,
    output svr_code_job_t               job_o     [JobGroups],

    input  logic          [Engines-1:0] ctx_write_i,
    input  logic          [Engines-1:0] ctx_entry_i,
    input  logic          [  SlotW-1:0] ctx_slot_i [Engines],
    input  svr_comp_e                   ctx_comp_i [Engines],
    input  svr_code_ctx_t               ctx_i      [Engines],
    output logic          [Engines-1:0] ctx_grant_o
);

  localparam int unsigned CreditW = $clog2(LandingWords + 1);
  localparam int unsigned ParkClocks = 15;
  localparam int unsigned ParkW = 4;
  localparam int unsigned Stages = 5;  // lookups in flight that may queue a read
  localparam int unsigned QueueLevelW = $clog2(MemQueueDepth + 1);
  localparam int unsigned CtxW = $bits(svr_code_ctx_t);
  localparam int unsigned RowAddrW = $clog2(Channels);
  localparam int unsigned CtxAddrW = $clog2(Channels * Comps);

  typedef enum logic [1:0] {
    OutMemory,
    OutGold,
    OutWait,
    OutDiscard
  } outcome_e;

  typedef struct packed {
    logic                valid;
    logic [EngineW-1:0]  engine;
    logic [ChannelW-1:0] channel;
    svr_word_tag_t       tag;
  } stage_t;

  // The component and length of one entry as a request of that row uses them
  typedef struct packed {
    svr_code_comp_t   comp;
    logic [ChipW-1:0] length;
  } pick_t;

  function automatic logic [ChannelW-1:0] channel_of(logic [EngineW-1:0] engine,
                                                     logic [SlotW-1:0] slot);
    return ChannelW'({engine, 1'b0}) + ChannelW'(engine) + ChannelW'(slot);
  endfunction

  // CREDITS AND ENGINE STATE
  logic [    CreditW-1:0] avail_q                                               [Engines];
  logic [    Engines-1:0] busy_q;  // a lookup of the engine's head or its job load is in flight
  logic [      ParkW-1:0] park_q                                                [Engines];
  logic [    Engines-1:0] taken;
  logic [    Engines-1:0] handed_back;

  // ARBITRATION
  // Pending-bank heads go first, round-robin within each class. The loader
  // has the assignment RAM in the clock after it asks, so no lookup starts
  // in the clock it asks.
  logic [    Engines-1:0] eligible;
  logic [    Engines-1:0] pend_req;
  logic [    Engines-1:0] other_req;
  logic [    Engines-1:0] pend_grant;
  logic [    Engines-1:0] other_grant;
  logic [    Engines-1:0] grant;
  logic                   pick_pend;
  logic                   queue_room;
  logic                   loader_claim;
  logic [QueueLevelW-1:0] queue_level;
  logic [    EngineW-1:0] grant_engine;

  assign loader_claim = row_read_i || row_write_i;
  assign queue_room   = 32'(queue_level) + Stages < MemQueueDepth;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      eligible[engine] = req_valid_i[engine] && avail_q[engine] != '0 && !busy_q[engine]
          && park_q[engine] == '0 && job_free_i[engine] && queue_room
          && !loader_claim;
      pend_req[engine] = eligible[engine] && req_i[engine].bank == BankPending;
      other_req[engine] = eligible[engine] && req_i[engine].bank != BankPending;
    end
    pick_pend = |pend_req;
  end

  svr_rr_arb #(
      .N(Engines)
  ) u_pend_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (pend_req),
      .accept_i(pick_pend),
      .grant_o (pend_grant)
  );

  svr_rr_arb #(
      .N(Engines)
  ) u_other_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (other_req),
      .accept_i(!pick_pend && |other_req),
      .grant_o (other_grant)
  );

  assign grant = pick_pend ? pend_grant : other_grant;
  assign taken = grant;

  svr_word_tag_t grant_tag;

  always_comb begin
    grant_engine = '0;
    grant_tag    = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      if (grant[engine]) begin
        grant_engine = EngineW'(engine);
        grant_tag    = grant_tag | req_i[engine];
      end
    end
    grant_tag.chan = '0;
  end

  // LOOKUP PIPELINE
  // s1 drives the assignment RAM, its data are registered at the end of s2,
  // and s3 decides from the stamps. The decision acts from registers in d,
  // where the entry is selected, and the read or job goes out in e. The
  // context RAM is read in s2, so its data arrive registered in d.
  stage_t                                 s1_q;
  stage_t                                 s2_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the channel is not used after s2
  stage_t                                 s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   l1_read_q;
  logic                                   l1_write_q;
  logic          [ChannelW-1:0]           l1_channel_q;
  svr_code_row_t                          l1_wdata_q;
  svr_code_row_t                          l1_wmask_q;
  logic                                   l2_read_q;
  logic                                   l3_read_q;
  svr_code_row_t                          row_rdata;
  svr_code_row_t                          row_q;
  logic          [ Entries-1:0][CtxW-1:0] ctx_rdata;
  logic          [ Entries-1:0][CtxW-1:0] ctx_row_q;
  logic          [ Entries-1:0]           s3_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q         <= '0;
      s2_q         <= '0;
      s3_q         <= '0;
      s3_live_q    <= '0;
      l1_read_q    <= 1'b0;
      l1_write_q   <= 1'b0;
      l1_channel_q <= '0;
      l1_wdata_q   <= '0;
      l1_wmask_q   <= '0;
      l2_read_q    <= 1'b0;
      l3_read_q    <= 1'b0;
    end else begin
      s1_q <= '{
          valid: |grant,
          engine: grant_engine,
          channel: channel_of(grant_engine, grant_tag.slot),
          tag: grant_tag
      };
      s2_q <= s1_q;
      s3_q <= s2_q;
      for (int engine = 0; engine < Engines; engine++) begin
        if (s2_q.engine == EngineW'(engine)) begin
          s3_live_q <= req_i[engine].chan.head_live;
        end
      end
      l1_read_q <= row_read_i;
      l1_write_q <= row_write_i;
      l1_channel_q <= row_channel_i;
      l1_wdata_q <= row_wdata_i;
      l1_wmask_q <= row_wmask_i;
      l2_read_q <= l1_read_q;
      l3_read_q <= l2_read_q;
    end
  end

  // The RAMs' read data arrive late in the clock, so they are registered
  // in every clock with no enable. Each read is used in the next clock only.
  always_ff @(posedge clk) begin
    row_q     <= row_rdata;
    ctx_row_q <= ctx_rdata;
  end

  svr_ram_1p #(
      .Depth   (Channels),
      .Width   ($bits(svr_code_row_t)),
      .MaskGran(1)
  ) u_rows (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (s1_q.valid || l1_read_q || l1_write_q),
      .we_i   (l1_write_q),
      .addr_i (RowAddrW'((l1_read_q || l1_write_q) ? l1_channel_q : s1_q.channel)),
      .wmask_i(l1_wmask_q),
      .wdata_i(l1_wdata_q),
      .rdata_o(row_rdata)
  );

  assign row_valid_o = l3_read_q;
  assign row_o       = row_q;

  // STREAM CONTEXTS
  // One row per channel and component holds the contexts of both entries.
  // The generators write back one at a time, round-robin.
  logic                          ctx_we_q;
  logic [CtxAddrW-1:0]           ctx_waddr_q;
  logic [ Entries-1:0][CtxW-1:0] ctx_wmask_q;
  logic [ Entries-1:0][CtxW-1:0] ctx_wdata_q;
  logic [ EngineW-1:0]           ctx_engine;

  svr_rr_arb #(
      .N(Engines)
  ) u_ctx_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (ctx_write_i),
      .accept_i(|ctx_write_i),
      .grant_o (ctx_grant_o)
  );

  logic          [SlotW-1:0] ctx_slot;
  svr_comp_e                 ctx_comp;
  logic                      ctx_entry;
  svr_code_ctx_t             ctx_data;

  always_comb begin
    ctx_engine = '0;
    ctx_slot   = '0;
    ctx_comp   = CompPilot;
    ctx_entry  = 1'b0;
    ctx_data   = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      if (ctx_grant_o[engine]) begin
        ctx_engine = EngineW'(engine);
        ctx_slot   = ctx_slot_i[engine];
        ctx_comp   = ctx_comp_i[engine];
        ctx_entry  = ctx_entry_i[engine];
        ctx_data   = ctx_i[engine];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_we_q    <= 1'b0;
      ctx_waddr_q <= '0;
      ctx_wmask_q <= '0;
      ctx_wdata_q <= '0;
    end else begin
      ctx_we_q    <= |ctx_write_i;
      ctx_waddr_q <= CtxAddrW'({channel_of(ctx_engine, ctx_slot), ctx_comp});
      ctx_wmask_q <= ctx_entry ? {{CtxW{1'b1}}, {CtxW{1'b0}}} : {{CtxW{1'b0}}, {CtxW{1'b1}}};
      ctx_wdata_q <= {ctx_data, ctx_data};
    end
  end

  svr_ram_2p #(
      .Depth   (Channels * Comps),
      .Width   (Entries * CtxW),
      .MaskGran(CtxW)
  ) u_contexts (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (ctx_we_q),
      .waddr_i(ctx_waddr_q),
      .wmask_i(ctx_wmask_q),
      .wdata_i(ctx_wdata_q),
      .re_i   (s2_q.valid),
      .raddr_i(CtxAddrW'({s2_q.channel, s2_q.tag.comp})),
      .rdata_o(ctx_rdata)
  );

  // DECISION
  // A request is served against the live entry that carries its stamp. A
  // stamp newer than the channel's latest waits, anything else is stale.
  // The live bits are those of the decision clock, as the engines' commits
  // of the clock before left them.
  logic     [Entries-1:0] match;
  logic     [Entries-1:0] entry_lfsr;
  pick_t    [Entries-1:0] pick;
  logic     [ StampW-1:0] stamp_lead;
  logic                   newer;
  outcome_e               outcome;

  always_comb begin
    for (int index = 0; index < Entries; index++) begin
      svr_comp_e comp_sel;
      comp_sel = row_q.entry[index].single ? CompPilot : s3_q.tag.comp;
      match[index] = s3_live_q[index] && row_q.entry[index].stamp == s3_q.tag.stamp;
      pick[index] = '{comp: row_q.entry[index].comp[comp_sel], length: row_q.entry[index].length};
      entry_lfsr[index] = pick[index].comp.src.lfsr;
    end
    stamp_lead = s3_q.tag.stamp - row_q.latest;
    newer      = stamp_lead != '0 && !stamp_lead[StampW-1];

    if (|match) begin
      outcome = entry_lfsr[match[1]] ? OutGold : OutMemory;
    end else if (newer) begin
      outcome = OutWait;
    end else begin
      outcome = OutDiscard;
    end
  end

  logic                            d_valid_q;
  outcome_e                        d_outcome_q;
  logic              [Engines-1:0] d_hot_q;
  logic              [EngineW-1:0] d_engine_q;
  svr_word_tag_t                   d_tag_q;
  pick_t             [Entries-1:0] d_pick_q;
  logic                            d_sel_mem_q;  // entry of a memory read
  logic                            d_sel_job_q;  // entry of a Gold job
  logic              [Engines-1:0] ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q   <= 1'b0;
      d_outcome_q <= OutDiscard;
      d_hot_q     <= '0;
      d_engine_q  <= '0;
      d_tag_q     <= '0;
      d_pick_q    <= '0;
      d_sel_mem_q <= 1'b0;
      d_sel_job_q <= 1'b0;
      ready_q     <= '0;
    end else begin
      d_valid_q   <= s3_q.valid;
      d_outcome_q <= outcome;
      for (int engine = 0; engine < Engines; engine++) begin
        d_hot_q[engine] <= s3_q.valid && s3_q.engine == EngineW'(engine);
        ready_q[engine] <= s3_q.valid && s3_q.engine == EngineW'(engine) && outcome != OutWait;
      end
      d_engine_q  <= s3_q.engine;
      d_tag_q     <= s3_q.tag;
      d_pick_q    <= pick;
      d_sel_mem_q <= match[1] && outcome == OutMemory;
      d_sel_job_q <= match[1] && outcome == OutGold;
    end
  end

  // ENTRY SELECT
  // The two selects are separate registers of different logic, so synthesis
  // keeps them apart and each drives its own part of the fanout.
  /* verilator lint_off UNUSEDSIGNAL */  // a read needs the base, a job the generator words
  pick_t                           mem_pick;
  pick_t                           job_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            e_push_q;
  svr_code_mem_req_t               e_mem_q;
  logic              [Engines-1:0] e_load_q;
  svr_code_job_t                   job_q      [JobGroups];

  assign mem_pick = d_pick_q[d_sel_mem_q];
  assign job_pick = d_pick_q[d_sel_job_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_push_q <= 1'b0;
      e_mem_q  <= '0;
      e_load_q <= '0;
    end else begin
      e_push_q <= d_valid_q && d_outcome_q == OutMemory;
      e_mem_q <= '{
          engine: d_engine_q,
          tag: d_tag_q,
          addr: mem_pick.comp.src.base + CodeMemAddrW'(d_tag_q.index)
      };
      for (int engine = 0; engine < Engines; engine++) begin
        e_load_q[engine] <= d_hot_q[engine] && d_outcome_q == OutGold;
      end
    end
  end

  // JOB COPIES
  // Each group of four generators has its own copy of the job, loaded only
  // for a lookup of one of its engines. The separate enables keep synthesis
  // from merging the copies back into one register of fanout 16.
  for (genvar group = 0; group < JobGroups; group++) begin : g_job
    logic load;

    assign load = d_valid_q && 32'(d_engine_q) >> JobFanoutW == group;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_q[group] <= '0;
      end else if (load) begin
        job_q[group] <= '{
            tag: d_tag_q,
            entry: d_sel_job_q,
            desc: job_pick.comp.gold,
            last_chip: job_pick.length - 1'b1,
            ctx: ctx_row_q[d_sel_job_q]
        };
      end
    end
  end

  assign req_ready_o = ready_q;
  assign job_o       = job_q;
  assign job_load_o  = e_load_q;

  always_comb begin
    for (int engine = 0; engine < Engines; engine++) begin
      handed_back[engine] = d_hot_q[engine]
          && (d_outcome_q == OutWait || d_outcome_q == OutDiscard);
    end
  end

  // READ QUEUE
  logic queue_in_ready;

  svr_fifo #(
      .data_t(svr_code_mem_req_t),
      .Depth (MemQueueDepth)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (e_push_q),
      .in_ready_o (queue_in_ready),
      .in_data_i  (e_mem_q),
      .out_valid_o(mem_valid_o),
      .out_ready_i(mem_ready_i),
      .out_data_o (mem_o),
      .level_o    (queue_level)
  );

  // ENGINE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      for (int engine = 0; engine < Engines; engine++) begin
        avail_q[engine] <= CreditW'(LandingWords);
        park_q[engine]  <= '0;
      end
    end else begin
      for (int engine = 0; engine < Engines; engine++) begin
        avail_q[engine] <= avail_q[engine] - CreditW'(taken[engine])
            + CreditW'(credit_i[engine]) + CreditW'(release_i[engine])
            + CreditW'(handed_back[engine]);
        // A Gold job keeps its engine busy through the clock of its load,
        // because the generator shows the job as taken only after it. The
        // load register is not read here, as it drives the job register of
        // its generator.
        if (taken[engine]) begin
          busy_q[engine] <= 1'b1;
        end else if (d_hot_q[engine] && d_outcome_q != OutGold || e_load_q[engine]) begin
          busy_q[engine] <= 1'b0;
        end
        if (d_hot_q[engine] && d_outcome_q == OutWait) begin
          park_q[engine] <= ParkW'(ParkClocks);
        end else if (park_q[engine] != '0) begin
          park_q[engine] <= park_q[engine] - 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(avail_q[engine]) + 32'(credit_i[engine]) + 32'(release_i[engine])
        + 32'(handed_back[engine]) <= LandingWords + 32'(taken[engine]))
    else $error("engine %0d returned more credits than it holds landing entries", engine);

    assert property (@(posedge clk) disable iff (!rst_n) ready_q[engine] |-> req_valid_i[engine])
    else $error("word request of engine %0d taken while not valid", engine);

    // The head is compared with a registered copy of its own, because the
    // simulator shares the history of $stable between generate instances.
    svr_word_tag_t head_q;
    logic          holding_q;

    svr_word_tag_t head;

    always_comb begin
      head      = req_i[engine];
      head.chan = '0;
    end

    always_ff @(posedge clk) begin
      head_q    <= head;
      holding_q <= rst_n && busy_q[engine] && !d_hot_q[engine] && !e_load_q[engine];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        holding_q |-> head == head_q && req_valid_i[engine])
    else $error("engine %0d changed or withdrew its request head before it was taken", engine);
  end

  assert property (@(posedge clk) disable iff (!rst_n) e_push_q |-> queue_in_ready)
  else $error("code SRAM read queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(row_read_i && row_write_i))
  else $error("loader reads and writes an assignment in one clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      s3_q.valid && |match |-> 32'(s3_q.tag.index) <= 32'(word_of(
      pick[match[1]].length - 1'b1
  )))
  else $error("word %0d requested beyond the code", s3_q.tag.index);

  for (genvar engine = 0; engine < Engines; engine++) begin : g_live_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_q.valid && s2_q.engine == EngineW'(engine)
        |-> req_valid_i[engine] && req_i[engine].slot == s2_q.tag.slot)
    else $error("live bits of engine %0d taken from another channel than the one looked up", engine);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
