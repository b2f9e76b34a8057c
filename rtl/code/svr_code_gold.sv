// Gold word generator of one engine, shared by the streams of its three channels.
module svr_code_gold
  import svr_pkg::*;
  import svr_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          job_load_i,
    input  svr_code_job_t job_i,
    output logic          job_free_o,

    output logic                      ctx_write_o,
    output logic                      ctx_entry_o,
    output logic          [SlotW-1:0] ctx_slot_o,
    output svr_comp_e                 ctx_comp_o,
    output svr_code_ctx_t             ctx_o,
    input  logic                      ctx_grant_i,

    output logic      word_valid_o,
    output svr_word_t word_o,
    input  logic      word_take_i,

    output logic miss_o  // a request that was not its stream's next word
);

  typedef enum logic [1:0] {
    GenIdle,
    GenRun,
    GenFinish
  } gen_state_e;

  // JOB REGISTER
  logic job_valid_q;
  svr_code_job_t job_q;

  // RUNNING WORD
  gen_state_e state_q;
  svr_word_tag_t tag_q;
  logic entry_q;
  svr_code_lfsr_desc_t desc_q;
  logic [ChipW-1:0] last_chip_q;
  svr_code_lfsr_state_t run_q;
  logic [CodeWordW-1:0] chips_q;
  logic word_pending_q;
  logic ctx_pending_q;
  svr_code_ctx_t ctx_q;  // last context written, forwarded to the next job
  logic [StreamW-1:0] ctx_stream_q;
  logic ctx_forward_q;
  logic [StreamsPerEngine-1:0] known_q;  // streams whose context has been written
  logic miss_q;

  // STEPPING
  svr_code_lfsr_pair_t pair;

  assign pair = lfsr_two_chips(desc_q, last_chip_q, run_q, chips_q);

  // START PLAN
  // The start is decided a clock ahead into registers, from the waiting job
  // and the context the word before left. A plan is good once the job and
  // that context have both held for a clock, which costs a clock only when a
  // job reaches an idle generator. The context read with the request is
  // stale when the job before wrote the same stream, so that job's context
  // is taken instead.
  logic                 [StreamW-1:0] job_stream;
  svr_code_ctx_t                      plan_ctx;
  logic                               plan_reseed;
  logic                               plan_follows;
  svr_code_lfsr_state_t               plan_state;
  logic                               plan_valid_q;
  logic                               plan_go_q;  // reseed or the stream's next word
  svr_code_lfsr_state_t               plan_state_q;
  logic                               start;

  always_comb begin
    job_stream = stream_of(job_q.tag.slot, job_q.tag.comp, job_q.entry);
    if (ctx_forward_q && ctx_stream_q == job_stream) begin
      plan_ctx = ctx_q;
    end else begin
      plan_ctx = job_q.ctx;
    end
    plan_reseed = job_q.tag.index == '0;
    plan_follows = known_q[job_stream] && plan_ctx.stamp == job_q.tag.stamp
        && plan_ctx.next == job_q.tag.index;

    if (plan_reseed) begin
      plan_state = lfsr_start(job_q.desc);
    end else begin
      plan_state.a       = plan_ctx.a;
      plan_state.b       = plan_ctx.b;
      plan_state.count_a = plan_ctx.count_a;
      plan_state.count_b = plan_ctx.count_b;
      plan_state.chip    = {job_q.tag.index, WordBitW'(0)};
    end
  end

  assign start      = state_q == GenIdle && job_valid_q && plan_valid_q;
  assign job_free_o = !job_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
      plan_go_q    <= 1'b0;
      plan_state_q <= '0;
    end else begin
      plan_valid_q <= job_valid_q && !start && !(state_q == GenRun && pair.done);
      plan_go_q    <= plan_reseed || plan_follows;
      plan_state_q <= plan_state;
    end
  end

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q    <= 1'b0;
      job_q          <= '0;
      state_q        <= GenIdle;
      tag_q          <= '0;
      entry_q        <= 1'b0;
      desc_q         <= '0;
      last_chip_q    <= '0;
      run_q          <= '0;
      chips_q        <= '0;
      word_pending_q <= 1'b0;
      ctx_pending_q  <= 1'b0;
      ctx_q          <= '0;
      ctx_stream_q   <= '0;
      ctx_forward_q  <= 1'b0;
      known_q        <= '0;
      miss_q         <= 1'b0;
    end else begin
      miss_q <= 1'b0;

      if (job_load_i) begin
        job_valid_q <= 1'b1;
        job_q       <= job_i;
      end else if (start) begin
        job_valid_q <= 1'b0;
      end

      unique case (state_q)
        GenIdle: begin
          if (start) begin
            if (plan_go_q) begin
              tag_q       <= job_q.tag;
              entry_q     <= job_q.entry;
              desc_q      <= job_q.desc;
              last_chip_q <= job_q.last_chip;
              run_q       <= plan_state_q;
              chips_q     <= '0;
              state_q     <= GenRun;
            end else begin
              miss_q <= 1'b1;
            end
          end
        end

        GenRun: begin
          run_q   <= pair.state;
          chips_q <= pair.chips;
          if (pair.done) begin
            word_pending_q <= 1'b1;
            ctx_pending_q <= 1'b1;
            ctx_q <= '{
                stamp: tag_q.stamp,
                next: word_of(pair.state.chip),
                a: pair.state.a,
                b: pair.state.b,
                count_a: pair.state.count_a,
                count_b: pair.state.count_b
            };
            ctx_stream_q <= stream_of(tag_q.slot, tag_q.comp, entry_q);
            ctx_forward_q <= 1'b1;
            known_q[stream_of(tag_q.slot, tag_q.comp, entry_q)] <= 1'b1;
            state_q <= GenFinish;
          end
        end

        GenFinish: begin
          if (word_take_i) begin
            word_pending_q <= 1'b0;
          end
          if (ctx_grant_i) begin
            ctx_pending_q <= 1'b0;
          end
          if ((!word_pending_q || word_take_i) && (!ctx_pending_q || ctx_grant_i)) begin
            state_q <= GenIdle;
          end
        end

        default: state_q <= GenIdle;
      endcase
    end
  end

  // OUTPUTS
  assign ctx_write_o  = ctx_pending_q;
  assign ctx_entry_o  = entry_q;
  assign ctx_slot_o   = tag_q.slot;
  assign ctx_comp_o   = tag_q.comp;
  assign ctx_o        = ctx_q;
  assign word_valid_o = word_pending_q;
  assign word_o       = '{tag: tag_q, chips: chips_q};
  assign miss_o       = miss_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) job_load_i |-> !job_valid_q)
  else $error("Gold job loaded over a waiting one");

  assert property (@(posedge clk) disable iff (!rst_n)
      start && plan_go_q |-> plan_reseed || plan_follows)
  else $error("Gold start planned on a job or context that has since changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      start && plan_go_q |-> plan_state_q == plan_state)
  else $error("Gold start state differs from the state planned a clock before");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == GenRun |-> word_of(
      run_q.chip
  ) == tag_q.index)
  else $error("generator left the word it was asked for");

  assert property (@(posedge clk) disable iff (!rst_n) word_take_i |-> word_pending_q)
  else $error("Gold word taken that was not finished");

  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_write_o && !ctx_grant_i |=> ctx_write_o && $stable(
      {ctx_entry_o, ctx_slot_o, ctx_comp_o, ctx_o}
  ))
  else $error("context write-back dropped or changed before its grant");

  assert property (@(posedge clk) disable iff (!rst_n) ctx_grant_i |-> ctx_write_o)
  else $error("context write-back granted with no write pending");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
