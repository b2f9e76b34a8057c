// Secondary-code search over every rotation, one engine for all channels.
module svr_lock_search
  import svr_pkg::*;
  import svr_lock_pkg::*;
#(
    parameter type sec_req_t = svr_sec_req_t,
    parameter type sec_rsp_t = svr_sec_rsp_t,
    parameter int unsigned Channels = 48
) (
    input logic clk,
    input logic rst_n,

    input svr_lock_stage_t stage_i   [LockStages],
    input svr_lock_set_t   settings_i[  LockSets],

    input  logic                            request_i,          // stage 5 of a live dump
    input  logic             [ChannelW-1:0] request_channel_i,
    input  logic                            due_i,              // stage 2 of a live dump
    input  logic                            take_i,
    output svr_lock_result_t                result_o,           // stage 2

    output logic                                state_read_o,
    output logic                 [ChannelW-1:0] state_channel_o,
    /* verilator lint_off UNUSEDSIGNAL */  // a search needs the history, phase and code only
    input  svr_lock_sync_state_t                state_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     sec_valid_o,
    output sec_req_t sec_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the length was read at the reseed
    input  sec_rsp_t sec_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [RegDataW-1:0] report_o  // LOCK_SEARCH
);

  localparam int unsigned ChanAddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned Parts = HistW / 32;
  localparam int unsigned PartW = 6;
  localparam int unsigned AgreeW = SecLenW;

  typedef enum logic [2:0] {
    SearchIdle,
    SearchFetch,
    SearchLoad,
    SearchDrain,
    SearchScan,
    SearchFlush,
    SearchWrite
  } search_state_e;

  // Pairwise adder tree, five levels deep
  function automatic logic [PartW-1:0] popcount32(logic [31:0] bits);
    logic [1:0] level1[16];
    logic [2:0] level2[ 8];
    logic [3:0] level3[ 4];
    logic [4:0] level4[ 2];
    for (int unsigned k = 0; k < 16; k++) begin
      level1[k] = {1'b0, bits[2*k]} + {1'b0, bits[2*k+1]};
    end
    for (int unsigned k = 0; k < 8; k++) begin
      level2[k] = {1'b0, level1[2*k]} + {1'b0, level1[2*k+1]};
    end
    for (int unsigned k = 0; k < 4; k++) begin
      level3[k] = {1'b0, level2[2*k]} + {1'b0, level2[2*k+1]};
    end
    for (int unsigned k = 0; k < 2; k++) begin
      level4[k] = {1'b0, level3[2*k]} + {1'b0, level3[2*k+1]};
    end
    return {1'b0, level4[0]} + {1'b0, level4[1]};
  endfunction

  // REQUESTS
  logic          [ Channels-1:0] request_q;
  logic          [ Channels-1:0] grant;
  logic                          grant_fire;
  logic          [ChanAddrW-1:0] grant_index;
  search_state_e                 state_q;
  logic          [ChanAddrW-1:0] job_q;
  logic                          void_q;
  logic                          reseed0;
  logic                          entry_write;
  logic          [ChanAddrW-1:0] reseed_index;

  assign grant_fire   = state_q == SearchIdle && |request_q && !stage_i[0].valid;
  assign reseed0      = stage_i[0].valid && stage_i[0].reseed;
  assign reseed_index = ChanAddrW'(stage_i[0].channel);

  svr_rr_arb #(
      .N(Channels)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (request_q),
      .accept_i(grant_fire),
      .grant_o (grant)
  );

  always_comb begin
    grant_index = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (grant[c]) begin
        grant_index = ChanAddrW'(c);
      end
    end
  end

  // A reseed drops the channel's request, and a later request of the new
  // generation cannot come within the pipeline depth.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      if (request_i) begin
        request_q[ChanAddrW'(request_channel_i)] <= 1'b1;
      end
      if (grant_fire) begin
        request_q[grant_index] <= 1'b0;
      end
      if (reseed0) begin
        request_q[reseed_index] <= 1'b0;
      end
    end
  end

  assign state_read_o    = grant_fire;
  assign state_channel_o = ChannelW'(grant_index);

  // JOB
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads only its own fields of the set
  svr_lock_set_t                 job_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    HistW-1:0] history_q;
  logic          [    HistW-1:0] mask_q;
  logic          [    HistW-1:0] expect_q;
  logic          [  SecLenW-1:0] length_q;
  logic          [   PhaseW-1:0] next_q;
  logic          [ LockSetW-1:0] set_q;
  logic                          fetched_q;  // the clock after the fetch
  logic          [   PhaseW-1:0] phase_q;  // phase of the newest sign
  logic          [CodeSlotW-1:0] slot_q;
  svr_comp_e                     comp_q;
  logic          [   CountW-1:0] minimum_q;
  logic          [   PhaseW-1:0] load_q;
  logic          [   PhaseW-1:0] rotation_q;
  logic          [          1:0] tag_valid_q;
  logic          [   PhaseW-1:0] tag_pos_q                               [2];
  logic                          issue;
  logic          [    HistW-1:0] mask_new;

  assign job_set = settings_i[set_q];
  assign issue   = state_q == SearchLoad && !stage_i[4].valid;

  always_comb begin
    for (int unsigned k = 0; k < HistW; k++) begin
      mask_new[k] = k < 32'(length_q);
    end
  end

  // SCORING PIPELINE
  logic                     score_valid_q;
  logic        [PhaseW-1:0] score_rotation_q;
  logic        [ PartW-1:0] part_q           [Parts];
  logic                     agree_valid_q;
  logic        [PhaseW-1:0] agree_rotation_q;
  logic        [AgreeW-1:0] agree_q;
  logic        [ HistW-1:0] agreement;
  logic        [AgreeW-1:0] agree_sum;
  logic signed [ScoreW-1:0] score;
  logic        [AgreeW-1:0] score_abs;
  logic                     best_any_q;
  logic        [AgreeW-1:0] best_abs_q;
  logic        [PhaseW-1:0] best_rotation_q;
  logic                     best_negative_q;

  assign agreement = ~(history_q ^ expect_q) & mask_q;

  always_comb begin
    agree_sum = '0;
    for (int unsigned p = 0; p < Parts; p++) begin
      agree_sum = agree_sum + AgreeW'(part_q[p]);
    end
  end

  assign score     = $signed({agree_q, 1'b0}) - $signed({1'b0, length_q});
  assign score_abs = score[ScoreW-1] ? AgreeW'(-score) : AgreeW'(score);

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SearchIdle;
      job_q       <= '0;
      void_q      <= 1'b0;
      load_q      <= '0;
      rotation_q  <= '0;
      tag_valid_q <= '0;
      fetched_q   <= 1'b0;
    end else begin
      tag_valid_q <= {tag_valid_q[0], issue};
      fetched_q   <= state_q == SearchFetch;
      if (reseed0 && state_q != SearchIdle && reseed_index == job_q) begin
        void_q <= 1'b1;
      end
      unique case (state_q)
        SearchIdle: begin
          if (grant_fire) begin
            job_q   <= grant_index;
            void_q  <= 1'b0;
            state_q <= SearchFetch;
          end
        end
        SearchFetch: begin
          load_q  <= '0;
          state_q <= SearchLoad;
        end
        SearchLoad: begin
          if (issue) begin
            load_q <= load_q + 1'b1;
            if (SecLenW'(load_q) + 1'b1 == length_q) begin
              state_q <= SearchDrain;
            end
          end
        end
        SearchDrain: begin
          if (!tag_valid_q[0]) begin
            rotation_q <= '0;
            state_q    <= SearchScan;
          end
        end
        SearchScan: begin
          rotation_q <= rotation_q + 1'b1;
          if (SecLenW'(rotation_q) + 1'b1 == length_q) begin
            state_q <= SearchFlush;
          end
        end
        SearchFlush: begin
          if (!score_valid_q) begin
            state_q <= SearchWrite;
          end
        end
        SearchWrite: begin
          if (!entry_write) begin
            state_q <= SearchIdle;
          end
        end
        default: state_q <= SearchIdle;
      endcase
    end
  end

  // JOB DATA
  // The sync word arrives straight from the macro, so it is only registered
  // at the fetch. The mask, the phase and the threshold are derived from the
  // registered fields a clock later, long before the scan needs them.
  // The code is loaded so that bit k of the expectation holds chip (-k) mod
  // L, which is rotation 0. Each scan clock then moves the expectation one
  // rotation on.
  always_ff @(posedge clk) begin
    tag_pos_q[0] <= load_q;
    tag_pos_q[1] <= tag_pos_q[0];
    if (state_q == SearchFetch) begin
      history_q <= state_i.history;
      length_q  <= state_i.sec_len;
      next_q    <= state_i.next;
      set_q     <= state_i.set;
      slot_q    <= state_i.sec_slot;
      comp_q    <= state_i.sec_comp;
    end
    if (fetched_q) begin
      mask_q    <= mask_new;
      phase_q   <= (next_q == '0) ? PhaseW'(length_q - 1'b1) : next_q - 1'b1;
      minimum_q <= job_set.sec_min;
    end
    if (tag_valid_q[1]) begin
      expect_q[tag_pos_q[1]] <= sec_rsp_i.chip;
    end else if (state_q == SearchScan) begin
      expect_q <= {expect_q[HistW-2:0], expect_q[PhaseW'(length_q-1'b1)]};
    end
  end

  always_comb begin
    sec_req_o       = '0;
    sec_req_o.slot  = slot_q;
    sec_req_o.comp  = comp_q;
    sec_req_o.index = (load_q == '0) ? '0 : PhaseW'(length_q - SecLenW'(load_q));
  end

  assign sec_valid_o = issue;

  // SCORES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_valid_q <= 1'b0;
      agree_valid_q <= 1'b0;
    end else begin
      score_valid_q <= state_q == SearchScan;
      agree_valid_q <= score_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    score_rotation_q <= rotation_q;
    for (int unsigned p = 0; p < Parts; p++) begin
      part_q[p] <= popcount32(agreement[32*p+:32]);
    end
    agree_rotation_q <= score_rotation_q;
    agree_q          <= agree_sum;
    if (state_q == SearchFetch) begin
      best_any_q <= 1'b0;
    end else if (agree_valid_q && (!best_any_q || score_abs > best_abs_q)) begin
      best_any_q      <= 1'b1;
      best_abs_q      <= score_abs;
      best_rotation_q <= agree_rotation_q;
      best_negative_q <= score[ScoreW-1];
    end
  end

  // RESULTS
  // A result waits in RAM for the channel's next live dump, which reads it at
  // stage 0 and clears it at stage 2, where a reseed clears it too. The
  // engine writes in a clock without such an entry write.
  svr_lock_result_t                 finished;
  svr_lock_result_t                 result_rdata;
  svr_lock_result_t                 result_q;
  svr_lock_result_t                 result_wdata;
  logic             [  SecLenW-1:0] offset_diff;
  logic             [ RegDataW-1:0] report_q;
  logic                             write_result;
  logic                             result_we;
  logic             [ChanAddrW-1:0] result_waddr;

  assign entry_write  = stage_i[2].valid && (stage_i[2].reseed || take_i);
  assign offset_diff  = SecLenW'(best_rotation_q) - SecLenW'(phase_q);
  assign write_result = state_q == SearchWrite && !void_q && !entry_write;

  always_comb begin
    finished.valid = 1'b1;
    finished.pass = best_abs_q >= minimum_q;
    finished.pol = best_negative_q;
    finished.offset = (best_rotation_q >= phase_q) ? PhaseW'(offset_diff) :
        PhaseW'(offset_diff + length_q);
  end

  assign result_we    = entry_write || write_result;
  assign result_waddr = entry_write ? ChanAddrW'(stage_i[2].channel) : job_q;
  assign result_wdata = entry_write ? '0 : finished;

  svr_ram_2p #(
      .Depth   (Channels),
      .Width   ($bits(svr_lock_result_t)),
      .MaskGran($bits(svr_lock_result_t))
  ) u_results (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (result_we),
      .waddr_i(result_waddr),
      .wmask_i('1),
      .wdata_i(result_wdata),
      .re_i   (stage_i[0].valid),
      .raddr_i(ChanAddrW'(stage_i[0].channel)),
      .rdata_o(result_rdata)
  );

  always_ff @(posedge clk) begin
    result_q <= result_rdata;
  end

  assign result_o = result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else if (write_result) begin
      report_q <= {
        6'd0, finished.pol, finished.pass, 1'b0, best_rotation_q, best_abs_q, 2'd0, ChannelW'(job_q)
      };
    end
  end

  assign report_o = report_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SearchFetch |-> state_i.sec_len >= 2 && 32'(state_i.sec_len) <= HistW)
  else $error("search started on an unusable secondary length");

  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid_q[1] |-> state_q inside {SearchLoad, SearchDrain})
  else $error("secondary chip returned outside the code load");

  assert property (@(posedge clk) disable iff (!rst_n)
      request_i |-> !request_q[ChanAddrW'(request_channel_i)])
  else $error("second search request for channel %0d", request_channel_i);

  // A dump must find its channel's search ended when it enters, because it
  // reads the result at stage 0. A discarded search does not count, since
  // the first dumps of the new generation may arrive while it still runs.
  logic [ChanAddrW-1:0] entry_index;
  logic                 pending0;
  logic [          2:1] pending_q;

  assign entry_index = ChanAddrW'(stage_i[0].channel);
  assign pending0 = request_q[entry_index] ||
      (state_q != SearchIdle && !void_q && job_q == entry_index);

  always_ff @(posedge clk) begin
    pending_q <= {pending_q[1], pending0};
  end

  assert property (@(posedge clk) disable iff (!rst_n) due_i |-> !pending_q[2])
  else $error("channel %0d dumped before its secondary search finished", stage_i[2].channel);

  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> due_i)
  else $error("search result taken outside a dump that may take it");

  assert property (@(posedge clk) disable iff (!rst_n) state_q == SearchWrite |-> best_any_q)
  else $error("search finished without a score");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
