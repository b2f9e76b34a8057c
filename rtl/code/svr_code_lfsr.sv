// Gold code generator of one engine, shared by the six streams of its three channels.
module svr_code_lfsr
  import svr_pkg::*;
  import svr_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [SlotsPerSample-1:0] running_i,
    input svr_code_desc_t cur_desc_i[SlotsPerSample],
    input svr_code_desc_t pend_desc_i[SlotsPerSample],
    input logic [Comps-1:0] req_pend_i[SlotsPerSample],
    input logic [Comps-1:0] req_first_i[SlotsPerSample],  // pending word 0 still wanted
    input logic [Comps-1:0] req_fill_i[SlotsPerSample],
    input logic [SlotsPerSample-1:0] commit_i,
    input logic [SlotsPerSample-1:0] kill_i,  // start or stop
    input logic [SlotsPerSample-1:0] cur_reset_i,  // commit, start or stop
    input logic [SlotsPerSample-1:0] pend_reset_i,  // commit or any command

    output logic [SlotsPerSample-1:0] grant_o,
    output logic grant_pend_o,
    output logic [PrefetchWords-1:0] grant_words_o,  // pending words the job writes
    output svr_comp_e grant_comp_o,
    input svr_code_dest_t grant_dest_i[SlotsPerSample],

    output svr_code_fill_t fill_o,
    output svr_code_sel_t  fill_sel_o[SlotsPerSample],

    output logic                  tbl_req_o,
    output logic                  tbl_urgent_o,
    output logic [TableAddrW-1:0] tbl_addr_o,
    input  logic                  tbl_gnt_i,
    input  logic                  tbl_rsp_valid_i,
    input  logic [  RegDataW-1:0] tbl_rsp_data_i
);

  localparam int unsigned Streams = SlotsPerSample * Comps;
  localparam int unsigned DescWords = 4;

  typedef enum logic [1:0] {
    GenIdle,
    GenGrant,
    GenFetch,
    GenRun
  } gen_state_e;

  typedef enum logic [1:0] {
    JobPend,      // pending words from the slot table
    JobPendNext,  // pending word 1 of a start, from the saved context
    JobLoad,      // descriptor of a current stream after a commit
    JobFill       // next word of a current stream
  } job_e;

  // STREAM CONTEXTS
  svr_code_lfsr_desc_t ctx_desc_q[Streams];
  svr_code_lfsr_state_t ctx_state_q[Streams];
  logic [Streams-1:0] ctx_loaded_q;
  logic [Streams-1:0] ctx_pend_q;  // context saved for a pending start

  // JOB
  gen_state_e state_q;
  job_e job_q;
  logic [SlotsPerSample-1:0] job_slot_q;  // one-hot
  logic [Streams-1:0] job_stream_q;  // one-hot
  svr_code_dest_t job_dest_q;
  logic abort_q;
  logic job_first_q;  // start prefetch that ends after word 0
  svr_code_lfsr_desc_t desc_q;
  svr_code_lfsr_state_t run_q;
  logic [ChipW-1:0] last_chip_q;
  logic [CodeWordW-1:0] word_q;
  logic [TableAddrW-1:0] desc_addr_q;
  logic [2:0] issued_q;
  logic [2:0] received_q;
  logic [RegDataW-1:0] taps_word_q;
  svr_code_fill_t fill_q;
  svr_code_sel_t fill_sel_q[SlotsPerSample];

  logic [Streams-1:0] first_wants;
  logic [Streams-1:0] next_wants;
  logic [Streams-1:0] pend_wants;
  logic [Streams-1:0] load_wants;
  logic [Streams-1:0] fill_wants;
  logic [Streams-1:0] class_wants;
  logic [Streams-1:0] pick;
  logic pick_any;
  job_e pick_job;
  logic [SlotsPerSample-1:0] pick_slot;  // one-hot
  svr_comp_e pick_comp;
  logic pick_pend;
  logic [SlotsPerSample-1:0] pick_reset;
  logic job_abort;
  logic pick_first;

  // PICKED JOB
  // Slot and stream are kept one-hot, because they select among the
  // channels' descriptors and the stream contexts.
  job_e grant_job_q;
  logic [SlotsPerSample-1:0] grant_slot_q;
  logic [Streams-1:0] grant_stream_q;
  svr_comp_e grant_comp_q;
  logic grant_first_q;
  logic grant_stale_q;  // reset of the channel in the pick clock
  logic [SlotsPerSample-1:0] grant_q;
  logic grant_pend_q;
  logic [PrefetchWords-1:0] grant_words_q;

  function automatic logic [2:0] stream_of(logic [SlotW-1:0] slot, logic comp);
    return {slot, comp};
  endfunction

  // REQUESTS
  // A start leaves the stream's context free, so its prefetch writes word 0,
  // saves the generator state and lets word 1 follow from there. Word 0 of
  // every start goes first, because the first epoch can come one sample
  // after the start sample. An arm has at least its guard of chips and
  // writes both words in one job. A current stream is loaded before it is
  // filled.
  always_comb begin
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      for (int comp = 0; comp < Comps; comp++) begin
        logic [2:0] stream;
        logic start;
        stream = stream_of(SlotW'(slot), comp[0]);
        start = !running_i[slot];
        first_wants[stream] = req_pend_i[slot][comp] && start && req_first_i[slot][comp];
        next_wants[stream] = req_pend_i[slot][comp] && start && !req_first_i[slot][comp]
            && ctx_pend_q[stream];
        pend_wants[stream] = req_pend_i[slot][comp] && !first_wants[stream] && !next_wants[stream];
        load_wants[stream] = running_i[slot] && cur_desc_i[slot].src[comp].lfsr
            && (comp == 0 || !cur_desc_i[slot].single) && !ctx_loaded_q[stream];
        fill_wants[stream] = req_fill_i[slot][comp] && ctx_loaded_q[stream];
      end
    end

    if (|first_wants) begin
      class_wants = first_wants;
      pick_job    = JobPend;
    end else if (|next_wants) begin
      class_wants = next_wants;
      pick_job    = JobPendNext;
    end else if (|pend_wants) begin
      class_wants = pend_wants;
      pick_job    = JobPend;
    end else if (|load_wants) begin
      class_wants = load_wants;
      pick_job    = JobLoad;
    end else begin
      class_wants = fill_wants;
      pick_job    = JobFill;
    end
    pick_first = |first_wants;
  end

  assign pick_any = state_q == GenIdle && |class_wants;

  svr_rr_arb #(
      .N(Streams)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (class_wants),
      .accept_i(pick_any),
      .grant_o (pick)
  );

  always_comb begin
    pick_comp = CompPilot;
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      pick_slot[slot] = |pick[Comps*slot+:Comps];
      if (pick[Comps*slot+1]) begin
        pick_comp = CompData;
      end
    end
    pick_pend  = pick_job == JobPend || pick_job == JobPendNext;
    pick_reset = pick_pend ? pend_reset_i : cur_reset_i;
  end

  // GRANT
  // The pick is registered and granted to the channel one clock later, so
  // the channel counts the word from flops. A command or commit of the
  // channel in the pick clock makes the pick stale, and it is then dropped
  // without a grant. One in the grant clock overrides the count in the
  // channel and aborts the job.
  assign grant_o       = grant_q;
  assign grant_pend_o  = grant_pend_q;
  assign grant_words_o = grant_words_q;
  assign grant_comp_o  = grant_comp_q;

  // Descriptors and contexts of the granted stream
  svr_code_desc_t       grant_pend_desc;
  svr_code_desc_t       grant_cur_desc;
  svr_code_dest_t       grant_dest;
  logic                 grant_reset;
  svr_code_lfsr_desc_t  grant_ctx_desc;
  svr_code_lfsr_state_t grant_ctx_state;

  always_comb begin
    grant_pend_desc = '0;
    grant_cur_desc  = '0;
    grant_dest      = '0;
    for (int slot = 0; slot < SlotsPerSample; slot++) begin
      if (grant_slot_q[slot]) begin
        grant_pend_desc = grant_pend_desc | pend_desc_i[slot];
        grant_cur_desc  = grant_cur_desc | cur_desc_i[slot];
        grant_dest      = grant_dest | grant_dest_i[slot];
      end
    end
    grant_reset = |(grant_slot_q
        & ((grant_job_q == JobPend || grant_job_q == JobPendNext) ? pend_reset_i : cur_reset_i));

    grant_ctx_desc = '0;
    grant_ctx_state = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      if (grant_stream_q[stream]) begin
        grant_ctx_desc  = grant_ctx_desc | ctx_desc_q[stream];
        grant_ctx_state = grant_ctx_state | ctx_state_q[stream];
      end
    end
  end

  // ABORT
  // A command or commit of the job's channel makes its result useless. The
  // table reads already issued are still collected.
  always_comb begin
    job_abort = abort_q;
    if ((job_q == JobPend || job_q == JobPendNext) && |(job_slot_q & pend_reset_i)) begin
      job_abort = 1'b1;
    end
    if ((job_q == JobLoad || job_q == JobFill) && |(job_slot_q & cur_reset_i)) begin
      job_abort = 1'b1;
    end
  end

  // DESCRIPTOR READS
  // The words arrive as A taps, A init, B taps, B init.
  svr_code_lfsr_desc_t fetched_desc;

  always_comb begin
    fetched_desc   = desc_q;
    fetched_desc.b = lfsr_reg_decode(taps_word_q, tbl_rsp_data_i);
  end

  assign tbl_req_o = state_q == GenFetch && issued_q < 3'(DescWords);
  assign tbl_addr_o = desc_addr_q + TableAddrW'(issued_q);
  assign tbl_urgent_o = job_q == JobPend;

  // STEPPING
  // Two chips per clock. A word can end on the first of the two, and the
  // second step is then dropped so that the saved state stays exact.
  svr_code_lfsr_state_t                 step_one;
  svr_code_lfsr_state_t                 step_two;
  logic                                 chip_one;
  logic                                 chip_two;
  logic                                 in_word_one;
  logic                                 in_word_two;
  logic                                 end_one;
  logic                                 end_two;
  logic                 [CodeWordW-1:0] word_next;
  logic                                 word_done;

  always_comb begin
    step_one    = lfsr_next(desc_q, last_chip_q, run_q);
    step_two    = lfsr_next(desc_q, last_chip_q, step_one);
    chip_one    = lfsr_chip(desc_q, run_q);
    chip_two    = lfsr_chip(desc_q, step_one);
    in_word_one = word_of(run_q.chip) == job_dest_q.index;
    in_word_two = word_of(step_one.chip) == job_dest_q.index;
    end_one     = in_word_one && (&run_q.chip[WordBitW-1:0] || run_q.chip == last_chip_q);
    end_two     = in_word_two && (&step_one.chip[WordBitW-1:0] || step_one.chip == last_chip_q);
    word_done   = end_one || end_two;

    word_next   = word_q;
    if (in_word_one) begin
      word_next[run_q.chip[WordBitW-1:0]] = chip_one;
    end
    if (!end_one && in_word_two) begin
      word_next[step_one.chip[WordBitW-1:0]] = chip_two;
    end
  end

  // JOB CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= GenIdle;
      job_q          <= JobFill;
      job_slot_q     <= '0;
      job_stream_q   <= '0;
      job_dest_q     <= '0;
      abort_q        <= 1'b0;
      desc_q         <= '0;
      run_q          <= '0;
      last_chip_q    <= '0;
      word_q         <= '0;
      desc_addr_q    <= '0;
      issued_q       <= '0;
      received_q     <= '0;
      taps_word_q    <= '0;
      fill_q         <= '0;
      ctx_loaded_q   <= '0;
      ctx_pend_q     <= '0;
      job_first_q    <= 1'b0;
      grant_job_q    <= JobFill;
      grant_slot_q   <= '0;
      grant_stream_q <= '0;
      grant_comp_q   <= CompPilot;
      grant_first_q  <= 1'b0;
      grant_stale_q  <= 1'b0;
      grant_q        <= '0;
      grant_pend_q   <= 1'b0;
      grant_words_q  <= '0;
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        fill_sel_q[slot] <= '0;
      end
      for (int stream = 0; stream < Streams; stream++) begin
        ctx_desc_q[stream]  <= '0;
        ctx_state_q[stream] <= '0;
      end
    end else begin
      grant_q <= '0;
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        fill_sel_q[slot] <= '0;
      end

      unique case (state_q)
        GenIdle: begin
          if (pick_any) begin
            grant_job_q    <= pick_job;
            grant_slot_q   <= pick_slot;
            grant_stream_q <= pick;
            grant_comp_q   <= pick_comp;
            grant_first_q  <= pick_first;
            grant_stale_q  <= |(pick_slot & pick_reset);
            grant_q        <= (pick_job != JobLoad) ? pick_slot & ~pick_reset : '0;
            grant_pend_q   <= pick_pend;
            if (pick_job == JobPendNext) begin
              grant_words_q <= 2'b10;
            end else if (pick_first) begin
              grant_words_q <= 2'b01;
            end else begin
              grant_words_q <= 2'b11;
            end
            state_q <= GenGrant;
          end
        end

        GenGrant: begin
          if (grant_stale_q) begin
            state_q <= GenIdle;
          end else begin
            job_q <= grant_job_q;
            job_slot_q <= grant_slot_q;
            job_stream_q <= grant_stream_q;
            job_dest_q <= grant_dest;
            abort_q <= grant_reset;
            job_first_q <= grant_first_q;
            word_q <= '0;
            issued_q <= '0;
            received_q <= '0;
            if (grant_job_q == JobPendNext) begin
              job_dest_q.index <= CodeWordIdxW'(1);
              job_dest_q.place <= RingW'(1);
              last_chip_q      <= grant_pend_desc.length - 1'b1;
              desc_q           <= grant_ctx_desc;
              run_q            <= grant_ctx_state;
              state_q          <= GenRun;
            end else if (grant_job_q == JobPend) begin
              job_dest_q.index <= '0;
              job_dest_q.place <= '0;
              last_chip_q <= grant_pend_desc.length - 1'b1;
              desc_addr_q <= {grant_pend_desc.slot, WordPilotSource}
                  + TableAddrW'(1 + CompWords * int'(grant_comp_q));
              state_q <= GenFetch;
            end else if (grant_job_q == JobLoad) begin
              desc_addr_q <= {grant_cur_desc.slot, WordPilotSource}
                  + TableAddrW'(1 + CompWords * int'(grant_comp_q));
              state_q <= GenFetch;
            end else begin
              last_chip_q <= grant_cur_desc.length - 1'b1;
              desc_q      <= grant_ctx_desc;
              run_q       <= grant_ctx_state;
              state_q     <= GenRun;
            end
          end
        end

        GenFetch: begin
          abort_q <= job_abort;
          if (tbl_req_o && tbl_gnt_i) begin
            issued_q <= issued_q + 1'b1;
          end
          if (tbl_rsp_valid_i) begin
            received_q <= received_q + 1'b1;
            if (received_q[0] == 1'b0) begin
              taps_word_q <= tbl_rsp_data_i;
            end else if (received_q[1] == 1'b0) begin
              desc_q.a <= lfsr_reg_decode(taps_word_q, tbl_rsp_data_i);
            end else begin
              desc_q <= fetched_desc;
              run_q  <= lfsr_start(fetched_desc);
              if (job_abort) begin
                state_q <= GenIdle;
              end else if (job_q == JobLoad) begin
                for (int stream = 0; stream < Streams; stream++) begin
                  if (job_stream_q[stream]) begin
                    ctx_desc_q[stream]   <= fetched_desc;
                    ctx_state_q[stream]  <= lfsr_start(fetched_desc);
                    ctx_loaded_q[stream] <= 1'b1;
                  end
                end
                state_q <= GenIdle;
              end else begin
                state_q <= GenRun;
              end
            end
          end
        end

        GenRun: begin
          if (job_abort) begin
            state_q <= GenIdle;
          end else begin
            run_q  <= end_one ? step_one : step_two;
            word_q <= word_next;
            if (word_done) begin
              fill_q <= '{index: job_dest_q.index, epoch: job_dest_q.epoch, chips: word_next};
              for (int slot = 0; slot < SlotsPerSample; slot++) begin
                fill_sel_q[slot] <= job_slot_q[slot] ? dest_sel(job_dest_q) : '0;
              end
              word_q <= '0;
              if (job_q == JobPend && job_dest_q.index == '0 && !job_first_q) begin
                job_dest_q.index <= CodeWordIdxW'(1);
                job_dest_q.place <= RingW'(1);
              end else begin
                for (int stream = 0; stream < Streams; stream++) begin
                  if (job_stream_q[stream] && (job_q != JobPend || job_first_q)) begin
                    ctx_state_q[stream] <= end_one ? step_one : step_two;
                  end
                  if (job_stream_q[stream] && job_q == JobPend && job_first_q) begin
                    ctx_desc_q[stream] <= desc_q;
                    ctx_pend_q[stream] <= 1'b1;
                  end
                end
                state_q <= GenIdle;
              end
            end
          end
        end

        default: state_q <= GenIdle;
      endcase

      // A start or stop makes the stream's context stale, and a commit of a
      // start makes the saved context the current one. Any command drops a
      // context saved for the code it replaces.
      for (int slot = 0; slot < SlotsPerSample; slot++) begin
        for (int comp = 0; comp < Comps; comp++) begin
          if (cur_reset_i[slot]) begin
            ctx_loaded_q[stream_of(SlotW'(slot), comp[0])] <= commit_i[slot] && !kill_i[slot] &&
                ctx_pend_q[stream_of(SlotW'(slot), comp[0])];
          end
          if (pend_reset_i[slot]) begin
            ctx_pend_q[stream_of(SlotW'(slot), comp[0])] <= 1'b0;
          end
        end
      end
    end
  end

  assign fill_o     = fill_q;
  assign fill_sel_o = fill_sel_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid_i |-> state_q == GenFetch)
  else $error("table response outside a descriptor read");

  assert property (@(posedge clk) disable iff (!rst_n) received_q <= issued_q)
  else $error("more table responses than reads");

  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == GenRun && job_q == JobFill |-> word_of(
      run_q.chip
  ) <= job_dest_q.index || word_of(
      run_q.chip
  ) == word_of(
      last_chip_q
  ))
  else $error("generator state is past the word it was asked for");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
