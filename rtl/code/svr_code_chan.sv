// Chip windows of one channel: the current rings, the pending prefetch and the refill bookkeeping.
module svr_code_chan
  import svr_pkg::*;
  import svr_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           load_valid_i,
    input svr_code_load_e load_op_i,
    input svr_code_desc_t load_desc_i,

    input logic             event_valid_i,
    input logic             event_commit_i,
    input logic [ChipW-1:0] event_chip_i,

    output logic                              mem_req_pend_o,
    output logic                              mem_req_fill_o,
    input  logic                              mem_grant_i,
    output logic           [CodeMemAddrW-1:0] mem_addr_o,
    output svr_code_dest_t                    mem_dest_o,
    input  svr_code_fill_t                    mem_fill_i,
    input  svr_code_sel_t                     mem_sel_i,

    output logic           [        Comps-1:0] gen_req_pend_o,
    output logic           [        Comps-1:0] gen_req_first_o,
    output logic           [        Comps-1:0] gen_req_fill_o,
    input  logic                               gen_grant_i,
    input  logic                               gen_grant_pend_i,
    input  logic           [PrefetchWords-1:0] gen_grant_words_i,
    input  svr_comp_e                          gen_grant_comp_i,
    output svr_code_dest_t                     gen_dest_o,
    input  svr_code_fill_t                     gen_fill_i,
    input  svr_code_sel_t                      gen_sel_i,

    output logic                       running_o,
    output logic                       pending_o,
    output logic                       fresh_o,
    output logic           [ChipW-1:0] chip_o,
    output svr_code_desc_t             cur_desc_o,
    output svr_code_desc_t             pend_desc_o,
    output logic                       committed_o,
    output logic                       commit_miss_o,
    output svr_window_t                cur_view_o,
    output svr_window_t                next_view_o
);

  // CURRENT CODE
  logic run_q;
  logic fresh_q;  // no wrap behind chip 0 yet
  logic [ChipW-1:0] chip_q;
  logic epoch_q;
  svr_code_desc_t cur_q;
  logic [CodeWordIdxW-1:0] last_word_q;
  logic [CodeWordIdxW-1:0] ref_word_q;  // word of the chip behind the prompt
  logic [CodeWordIdxW-1:0] fetch_word_q[Comps];
  logic [RingW-1:0] place_q[Comps];
  logic [LeadW-1:0] lead_q[Comps];
  logic [WinWords-1:0] ring_valid_q[Comps];
  logic [CodeWordIdxW-1:0] ring_index_q[Comps][WinWords];
  logic [CodeWordW-1:0] ring_chips_q[Comps][WinWords];

  // PENDING CODE
  logic pend_q;
  logic [1:0] pend_epoch_q;
  svr_code_desc_t pend_desc_q;
  logic [PrefetchWords-1:0] pend_need_q[Comps];
  logic [PrefetchWords-1:0] pend_ready_q[Comps];
  logic [CodeWordW-1:0] pend_chips_q[Comps][PrefetchWords];

  logic [Comps-1:0] used;
  logic [Comps-1:0] pend_used;
  logic [Comps-1:0] fill_need;
  logic [Comps-1:0] mem_fill_need;
  logic [Comps-1:0] mem_pend_need;
  logic mem_pick_pend;
  svr_comp_e mem_pick_comp;
  logic mem_pick_word;
  logic mem_take;
  logic mem_issue;
  logic mem_req_stale;
  logic mem_req_valid_q;
  logic [CodeMemAddrW-1:0] mem_req_addr_q;
  svr_code_dest_t mem_req_dest_q;
  logic [CodeMemAddrW-1:0] mem_pick_addr;
  svr_code_dest_t mem_pick_dest;
  logic [Comps-1:0] advance_by_grant;
  logic event_move;
  logic [ChipW-1:0] behind_chip;
  logic [CodeWordIdxW-1:0] behind_word;
  logic word_moved;
  logic commit;
  logic [Comps-1:0] pend_complete;
  logic [PrefetchWords-1:0] pend_ready_now[Comps];

  // DEMAND
  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      used[comp] = comp == 0 || !cur_q.single;
      pend_used[comp] = comp == 0 || !pend_desc_q.single;
      fill_need[comp] = run_q && used[comp] && lead_q[comp] < LeadW'(LeadFull);
      mem_fill_need[comp] = fill_need[comp] && !cur_q.src[comp].lfsr;
      gen_req_fill_o[comp] = fill_need[comp] && cur_q.src[comp].lfsr;
      mem_pend_need[comp] = pend_q && pend_used[comp] && !pend_desc_q.src[comp].lfsr
          && |pend_need_q[comp];
      gen_req_pend_o[comp] = pend_q && pend_used[comp] && pend_desc_q.src[comp].lfsr
          && |pend_need_q[comp];
      gen_req_first_o[comp] = pend_need_q[comp][0];
      // A Gold code after a start may commit with word 1 still on its way
      pend_complete[comp] = !pend_used[comp] || (pend_ready_now[comp][0]
          && (pend_ready_now[comp][1] || (!run_q && pend_desc_q.src[comp].lfsr)));
    end
  end

  // CODE SRAM CHOICE
  // Prefetch words go first, pilot before data. The word is counted as taken
  // when it enters the request register, so the grant of the port only
  // empties the register and never reaches the counts.
  always_comb begin
    mem_pick_pend = |mem_pend_need;
    mem_pick_comp = CompPilot;
    if (mem_pick_pend) begin
      mem_pick_comp = mem_pend_need[CompPilot] ? CompPilot : CompData;
    end else if (!mem_fill_need[CompPilot]) begin
      mem_pick_comp = CompData;
    end
    mem_pick_word = !pend_need_q[mem_pick_comp][0];
    mem_take    = mem_pick_pend || |mem_fill_need;

    mem_pick_dest.pend = mem_pick_pend;
    mem_pick_dest.comp = mem_pick_comp;
    if (mem_pick_pend) begin
      mem_pick_addr       = pend_desc_q.src[mem_pick_comp].base + CodeMemAddrW'(mem_pick_word);
      mem_pick_dest.place = RingW'(mem_pick_word);
      mem_pick_dest.index = CodeWordIdxW'(mem_pick_word);
      mem_pick_dest.epoch = pend_epoch_q;
    end else begin
      mem_pick_addr = cur_q.src[mem_pick_comp].base + CodeMemAddrW'(fetch_word_q[mem_pick_comp]);
      mem_pick_dest.place = place_q[mem_pick_comp];
      mem_pick_dest.index = fetch_word_q[mem_pick_comp];
      mem_pick_dest.epoch = {1'b0, epoch_q};
    end
  end

  // No word is taken in the clock of a commit or command, which resets the
  // counts. A request left from before them is dropped, because its word
  // would be discarded by its epoch. An arm leaves a current request alone.
  assign mem_issue = !mem_req_valid_q && mem_take && !commit && !load_valid_i;
  assign mem_req_stale = commit || (load_valid_i && (mem_req_dest_q.pend || load_op_i != LoadArm));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_req_valid_q <= 1'b0;
      mem_req_addr_q  <= '0;
      mem_req_dest_q  <= '0;
    end else if (mem_issue) begin
      mem_req_valid_q <= 1'b1;
      mem_req_addr_q  <= mem_pick_addr;
      mem_req_dest_q  <= mem_pick_dest;
    end else if (mem_grant_i || mem_req_stale) begin
      mem_req_valid_q <= 1'b0;
    end
  end

  assign mem_req_pend_o = mem_req_valid_q && mem_req_dest_q.pend;
  assign mem_req_fill_o = mem_req_valid_q && !mem_req_dest_q.pend;
  assign mem_addr_o     = mem_req_addr_q;
  assign mem_dest_o     = mem_req_dest_q;

  // GENERATOR DESTINATION
  always_comb begin
    gen_dest_o.pend = gen_grant_pend_i;
    gen_dest_o.comp = gen_grant_comp_i;
    if (gen_grant_pend_i) begin
      gen_dest_o.place = '0;
      gen_dest_o.index = '0;
      gen_dest_o.epoch = pend_epoch_q;
    end else begin
      gen_dest_o.place = place_q[gen_grant_comp_i];
      gen_dest_o.index = fetch_word_q[gen_grant_comp_i];
      gen_dest_o.epoch = {1'b0, epoch_q};
    end
  end

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      advance_by_grant[comp] =
          (mem_issue && !mem_pick_pend && mem_pick_comp == svr_comp_e'(comp))
          || (gen_grant_i && !gen_grant_pend_i && gen_grant_comp_i == svr_comp_e'(comp));
    end
  end

  // PROMPT PROGRESS
  // The reference is the chip one behind the prompt, so a ring keeps the
  // word of the latest arm and the one before it. Right after a commit the
  // chip behind chip 0 belongs to the old code and is not counted.
  assign commit = event_valid_i && event_commit_i;
  assign event_move = event_valid_i && !event_commit_i && run_q && !(fresh_q && event_chip_i == '0);
  assign behind_chip = chip_before(event_chip_i, cur_q.length);
  assign behind_word = fresh_q ? '0 : word_of(behind_chip);
  assign word_moved = event_move && behind_word != ref_word_q;

  // LEAD
  // Words fetched from the reference word on, and the prefetched head that
  // a commit starts from.
  logic [LeadW-1:0] lead_granted[Comps];
  logic [LeadW-1:0] lead_next   [Comps];
  logic [LeadW-1:0] commit_head [Comps];

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      lead_granted[comp] = lead_q[comp] + LeadW'(advance_by_grant[comp]);
      lead_next[comp] = (word_moved && lead_granted[comp] != '0) ?
          lead_granted[comp] - 1'b1 : lead_granted[comp];
      commit_head[comp] = pend_ready_now[comp][0] ?
          (pend_ready_now[comp][1] ? LeadW'(2) : LeadW'(1)) : '0;
    end
  end

  // WORD WRITES
  // A commit overrides a fill of the same clock, which then belongs to the
  // old code.
  logic [     WinWords-1:0] ring_write      [Comps];
  logic [ CodeWordIdxW-1:0] ring_write_index[Comps] [     WinWords];
  logic [    CodeWordW-1:0] ring_write_chips[Comps] [     WinWords];
  logic [PrefetchWords-1:0] pend_write      [Comps];
  logic [    CodeWordW-1:0] pend_write_chips[Comps] [PrefetchWords];

  always_comb begin
    for (int comp = 0; comp < Comps; comp++) begin
      ring_write[comp] = '0;
      pend_write[comp] = '0;
      for (int place = 0; place < WinWords; place++) begin
        ring_write_index[comp][place] = ring_index_q[comp][place];
        ring_write_chips[comp][place] = ring_chips_q[comp][place];
      end
      for (int word = 0; word < PrefetchWords; word++) begin
        pend_write_chips[comp][word] = pend_chips_q[comp][word];
      end
    end

    for (int source = 0; source < 2; source++) begin
      svr_code_fill_t fill;
      svr_code_sel_t  sel;
      logic           pend_open;
      logic           ring_open;
      fill      = (source == 0) ? mem_fill_i : gen_fill_i;
      sel       = (source == 0) ? mem_sel_i : gen_sel_i;
      pend_open = pend_q && fill.epoch == pend_epoch_q;
      ring_open = run_q && fill.epoch[0] == epoch_q;
      for (int comp = 0; comp < Comps; comp++) begin
        for (int word = 0; word < PrefetchWords; word++) begin
          if (sel.pend[comp][word] && pend_open) begin
            pend_write[comp][word]       = 1'b1;
            pend_write_chips[comp][word] = fill.chips;
          end
        end
        for (int place = 0; place < WinWords; place++) begin
          if (sel.ring[comp][place] && ring_open) begin
            ring_write[comp][place]       = 1'b1;
            ring_write_index[comp][place] = fill.index;
            ring_write_chips[comp][place] = fill.chips;
          end
        end
      end
    end

    // A prefetched word that arrives with the commit is taken along
    for (int comp = 0; comp < Comps; comp++) begin
      pend_ready_now[comp] = pend_ready_q[comp] | pend_write[comp];
    end

    if (commit) begin
      for (int comp = 0; comp < Comps; comp++) begin
        ring_write[comp] = '0;
        for (int word = 0; word < PrefetchWords; word++) begin
          ring_write_index[comp][word] = CodeWordIdxW'(word);
          ring_write_chips[comp][word] = pend_write_chips[comp][word];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int comp = 0; comp < Comps; comp++) begin
      for (int place = 0; place < WinWords; place++) begin
        ring_index_q[comp][place] <= ring_write_index[comp][place];
        ring_chips_q[comp][place] <= ring_write_chips[comp][place];
      end
      for (int word = 0; word < PrefetchWords; word++) begin
        pend_chips_q[comp][word] <= pend_write_chips[comp][word];
      end
    end
  end

  // CONTROL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      fresh_q      <= 1'b0;
      chip_q       <= '0;
      epoch_q      <= 1'b0;
      cur_q        <= '0;
      last_word_q  <= '0;
      ref_word_q   <= '0;
      pend_q       <= 1'b0;
      pend_epoch_q <= '0;
      pend_desc_q  <= '0;
      for (int comp = 0; comp < Comps; comp++) begin
        fetch_word_q[comp] <= '0;
        place_q[comp]      <= '0;
        lead_q[comp]       <= '0;
        ring_valid_q[comp] <= '0;
        pend_need_q[comp]  <= '0;
        pend_ready_q[comp] <= '0;
      end
    end else begin
      // words granted
      if (mem_issue && mem_pick_pend) begin
        pend_need_q[mem_pick_comp][mem_pick_word] <= 1'b0;
      end
      if (gen_grant_i && gen_grant_pend_i) begin
        pend_need_q[gen_grant_comp_i] <= pend_need_q[gen_grant_comp_i] & ~gen_grant_words_i;
      end

      for (int comp = 0; comp < Comps; comp++) begin
        if (advance_by_grant[comp]) begin
          fetch_word_q[comp] <= (fetch_word_q[comp] == last_word_q) ? '0 : fetch_word_q[comp] + 1'b1;
          place_q[comp] <= place_q[comp] + 1'b1;
        end
        if (word_moved && lead_granted[comp] == '0) begin
          // the prompt overtook the fetches: skip the word it left
          fetch_word_q[comp] <= behind_word;
        end
        lead_q[comp] <= lead_next[comp];
        pend_ready_q[comp] <= pend_ready_q[comp] | pend_write[comp];
        ring_valid_q[comp] <= (ring_valid_q[comp]
            & ~(WinWords'(advance_by_grant[comp]) << place_q[comp])) | ring_write[comp];
      end

      // prompt
      if (event_move) begin
        chip_q  <= event_chip_i;
        fresh_q <= 1'b0;
        if (word_moved) begin
          ref_word_q <= behind_word;
        end
      end

      // commit: the prefetched words become the head of the rings
      if (commit) begin
        run_q        <= pend_q;
        fresh_q      <= 1'b1;
        chip_q       <= event_chip_i;
        epoch_q      <= !epoch_q;
        cur_q        <= pend_desc_q;
        last_word_q  <= word_of(pend_desc_q.length - 1'b1);
        ref_word_q   <= '0;
        pend_q       <= 1'b0;
        pend_epoch_q <= pend_epoch_q + 1'b1;
        for (int comp = 0; comp < Comps; comp++) begin
          ring_valid_q[comp] <= {2'b00, &pend_ready_now[comp], pend_ready_now[comp][0]};
          fetch_word_q[comp] <= CodeWordIdxW'(commit_head[comp]);
          place_q[comp]      <= RingW'(commit_head[comp]);
          lead_q[comp]       <= commit_head[comp];
        end
      end

      // commands, applied after an event of the same clock
      if (load_valid_i) begin
        if (load_op_i == LoadStop) begin
          run_q  <= 1'b0;
          pend_q <= 1'b0;
        end else begin
          pend_q      <= 1'b1;
          pend_desc_q <= load_desc_i;
          if (load_op_i == LoadStart) begin
            run_q <= 1'b0;
          end
          for (int comp = 0; comp < Comps; comp++) begin
            pend_need_q[comp]  <= '1;
            pend_ready_q[comp] <= '0;
          end
        end
        pend_epoch_q <= pend_epoch_q + (commit ? 2'd2 : 2'd1);
      end
    end
  end

  // OUTPUTS
  assign running_o     = run_q;
  assign pending_o     = pend_q;
  assign fresh_o       = fresh_q;
  assign chip_o        = chip_q;
  assign cur_desc_o    = cur_q;
  assign pend_desc_o   = pend_desc_q;
  assign committed_o   = commit;
  assign commit_miss_o = commit && !(pend_q && &pend_complete);

  always_comb begin
    for (int place = 0; place < WinWords; place++) begin
      cur_view_o.pilot[place].valid = run_q && ring_valid_q[CompPilot][place];
      cur_view_o.pilot[place].index = ring_index_q[CompPilot][place];
      cur_view_o.pilot[place].chips = ring_chips_q[CompPilot][place];
      cur_view_o.data[place].valid  = run_q && ring_valid_q[CompData][place];
      cur_view_o.data[place].index  = ring_index_q[CompData][place];
      cur_view_o.data[place].chips  = ring_chips_q[CompData][place];
    end
    if (cur_q.single) begin
      cur_view_o.data = cur_view_o.pilot;
    end
    cur_view_o.length      = cur_q.length;
    cur_view_o.length_next = pend_q ? pend_desc_q.length : cur_q.length;

    next_view_o            = '0;
    for (int comp = 0; comp < Comps; comp++) begin
      svr_win_word_t [WinWords-1:0] ring;
      ring = '0;
      for (int word = 0; word < PrefetchWords; word++) begin
        ring[word].valid = pend_q && pend_ready_q[comp][0] && (word == 0 || pend_ready_q[comp][1]);
        ring[word].index = CodeWordIdxW'(word);
        ring[word].chips = pend_chips_q[comp][word];
      end
      if (comp == 0) begin
        next_view_o.pilot = ring;
      end else begin
        next_view_o.data = ring;
      end
    end
    if (pend_desc_q.single) begin
      next_view_o.data = next_view_o.pilot;
    end
    next_view_o.length      = pend_desc_q.length;
    next_view_o.length_next = pend_desc_q.length;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  for (genvar comp = 0; comp < Comps; comp++) begin : g_stream_checks
    assert property (@(posedge clk) disable iff (!rst_n) 32'(lead_q[comp]) <= LeadFull)
    else $error("ring of component %0d runs more than three words ahead", comp);

    assert property (@(posedge clk) disable iff (!rst_n)
        event_move && !fresh_q && word_moved |->
        behind_word == ((ref_word_q == last_word_q) ? '0 : ref_word_q + 1'b1))
    else $error("prompt moved by more than one word in a sample");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      mem_issue |-> !(gen_grant_i && !gen_grant_pend_i && !mem_pick_pend
      && gen_grant_comp_i == mem_pick_comp))
  else $error("one stream granted by the code SRAM and the generator together");

  assert property (@(posedge clk) disable iff (!rst_n) mem_grant_i |-> mem_req_valid_q)
  else $error("code SRAM grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mem_sel_i) && $onehot0(gen_sel_i))
  else $error("one source writes two words in a clock");

  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid_i && load_op_i != LoadStop |-> 32'(load_desc_i.length - 1'b1) >= 127)
  else $error("code shorter than 128 chips");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
