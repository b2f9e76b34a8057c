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

    output logic                               grant_valid_o,
    output logic           [        SlotW-1:0] grant_slot_o,
    output logic                               grant_pend_o,
    output logic           [PrefetchWords-1:0] grant_words_o,  // pending words the job writes
    output svr_comp_e                          grant_comp_o,
    input  svr_code_dest_t                     grant_dest_i,

    output svr_code_fill_t             fill_o,
    output logic           [SlotW-1:0] fill_slot_o,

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
  logic [SlotW-1:0] job_slot_q;
  svr_comp_e job_comp_q;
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
  logic [SlotW-1:0] fill_slot_q;

  logic [Streams-1:0] first_wants;
  logic [Streams-1:0] next_wants;
  logic [Streams-1:0] pend_wants;
  logic [Streams-1:0] load_wants;
  logic [Streams-1:0] fill_wants;
  logic [Streams-1:0] class_wants;
  logic [Streams-1:0] pick;
  logic pick_any;
  job_e pick_job;
  int unsigned pick_stream;
  logic [SlotW-1:0] pick_slot;
  svr_comp_e pick_comp;
  logic job_abort;
  logic pick_first;

  // PICKED JOB
  job_e grant_job_q;
  logic [SlotW-1:0] grant_slot_q;
  svr_comp_e grant_comp_q;
  logic [2:0] grant_stream_q;
  logic grant_first_q;
  logic grant_stale_q;  // reset of the channel in the pick clock
  logic grant_go;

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
    pick_stream = 0;
    for (int stream = 0; stream < Streams; stream++) begin
      if (pick[stream]) begin
        pick_stream = stream;
      end
    end
    pick_slot = SlotW'(pick_stream >> 1);
    pick_comp = svr_comp_e'(pick_stream[0]);
  end

  // GRANT
  // The pick is registered and granted to the channel one clock later, so
  // the channel counts the word from flops. A command or commit of the
  // channel in the pick clock makes the pick stale, and it is then dropped
  // without a grant. One in the grant clock overrides the count in the
  // channel and aborts the job.
  assign grant_go      = state_q == GenGrant && !grant_stale_q;
  assign grant_valid_o = grant_go && grant_job_q != JobLoad;
  assign grant_slot_o  = grant_slot_q;
  assign grant_pend_o  = grant_job_q == JobPend || grant_job_q == JobPendNext;
  assign grant_comp_o  = grant_comp_q;

  always_comb begin
    if (grant_job_q == JobPendNext) begin
      grant_words_o = 2'b10;
    end else if (grant_first_q) begin
      grant_words_o = 2'b01;
    end else begin
      grant_words_o = 2'b11;
    end
  end

  // ABORT
  // A command or commit of the job's channel makes its result useless. The
  // table reads already issued are still collected.
  always_comb begin
    job_abort = abort_q;
    if ((job_q == JobPend || job_q == JobPendNext) && pend_reset_i[job_slot_q]) begin
      job_abort = 1'b1;
    end
    if ((job_q == JobLoad || job_q == JobFill) && cur_reset_i[job_slot_q]) begin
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
      job_comp_q     <= CompPilot;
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
      fill_slot_q    <= '0;
      ctx_loaded_q   <= '0;
      ctx_pend_q     <= '0;
      job_first_q    <= 1'b0;
      grant_job_q    <= JobFill;
      grant_slot_q   <= '0;
      grant_comp_q   <= CompPilot;
      grant_stream_q <= '0;
      grant_first_q  <= 1'b0;
      grant_stale_q  <= 1'b0;
      for (int stream = 0; stream < Streams; stream++) begin
        ctx_desc_q[stream]  <= '0;
        ctx_state_q[stream] <= '0;
      end
    end else begin
      fill_q.valid <= 1'b0;

      unique case (state_q)
        GenIdle: begin
          if (pick_any) begin
            grant_job_q <= pick_job;
            grant_slot_q <= pick_slot;
            grant_comp_q <= pick_comp;
            grant_stream_q <= 3'(pick_stream);
            grant_first_q <= pick_first;
            grant_stale_q  <= (pick_job == JobPend || pick_job == JobPendNext) ?
                pend_reset_i[pick_slot] : cur_reset_i[pick_slot];
            state_q <= GenGrant;
          end
        end

        GenGrant: begin
          if (grant_stale_q) begin
            state_q <= GenIdle;
          end else begin
            job_q <= grant_job_q;
            job_slot_q <= grant_slot_q;
            job_comp_q <= grant_comp_q;
            job_dest_q <= grant_dest_i;
            abort_q    <= (grant_job_q == JobPend || grant_job_q == JobPendNext) ?
                pend_reset_i[grant_slot_q] : cur_reset_i[grant_slot_q];
            job_first_q <= grant_first_q;
            word_q <= '0;
            issued_q <= '0;
            received_q <= '0;
            if (grant_job_q == JobPendNext) begin
              job_dest_q.index <= CodeWordIdxW'(1);
              job_dest_q.place <= RingW'(1);
              last_chip_q      <= pend_desc_i[grant_slot_q].length - 1'b1;
              desc_q           <= ctx_desc_q[grant_stream_q];
              run_q            <= ctx_state_q[grant_stream_q];
              state_q          <= GenRun;
            end else if (grant_job_q == JobPend) begin
              job_dest_q.index <= '0;
              job_dest_q.place <= '0;
              last_chip_q <= pend_desc_i[grant_slot_q].length - 1'b1;
              desc_addr_q <= {pend_desc_i[grant_slot_q].slot, WordPilotSource}
                  + TableAddrW'(1 + CompWords * int'(grant_comp_q));
              state_q <= GenFetch;
            end else if (grant_job_q == JobLoad) begin
              desc_addr_q <= {cur_desc_i[grant_slot_q].slot, WordPilotSource}
                  + TableAddrW'(1 + CompWords * int'(grant_comp_q));
              state_q <= GenFetch;
            end else begin
              last_chip_q <= cur_desc_i[grant_slot_q].length - 1'b1;
              desc_q      <= ctx_desc_q[grant_stream_q];
              run_q       <= ctx_state_q[grant_stream_q];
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
                ctx_desc_q[stream_of(job_slot_q, job_comp_q)] <= fetched_desc;
                ctx_state_q[stream_of(job_slot_q, job_comp_q)] <= lfsr_start(fetched_desc);
                ctx_loaded_q[stream_of(job_slot_q, job_comp_q)] <= 1'b1;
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
              fill_q.valid <= 1'b1;
              fill_q.dest  <= job_dest_q;
              fill_q.chips <= word_next;
              fill_slot_q  <= job_slot_q;
              word_q       <= '0;
              if (job_q == JobPend && job_dest_q.index == '0 && !job_first_q) begin
                job_dest_q.index <= CodeWordIdxW'(1);
                job_dest_q.place <= RingW'(1);
              end else begin
                if (job_q != JobPend || job_first_q) begin
                  ctx_state_q[stream_of(job_slot_q, job_comp_q)] <= end_one ? step_one : step_two;
                end
                if (job_q == JobPend && job_first_q) begin
                  ctx_desc_q[stream_of(job_slot_q, job_comp_q)] <= desc_q;
                  ctx_pend_q[stream_of(job_slot_q, job_comp_q)] <= 1'b1;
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

  assign fill_o      = fill_q;
  assign fill_slot_o = fill_slot_q;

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
