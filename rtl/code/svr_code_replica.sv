// Replica chip stream of one code slot for the search engine.
module svr_code_replica
  import svr_pkg::*;
  import svr_code_pkg::*;
#(
    parameter type rep_req_t = svr_replica_req_t,
    parameter type rep_rsp_t = svr_replica_rsp_t,
    parameter int unsigned Depth = 8  // beats buffered, covers the SRAM reads in flight
) (
    input logic clk,
    input logic rst_n,

    input  logic     rep_req_valid_i,
    output logic     rep_req_ready_o,
    input  rep_req_t rep_req_i,
    output logic     rep_valid_o,
    input  logic     rep_ready_i,
    output rep_rsp_t rep_o,

    input  logic                      hold_i,
    output logic                      busy_o,
    output logic                      known_o,  // the streamed component is known
    output logic      [CodeSlotW-1:0] slot_o,
    output svr_comp_e                 comp_o,

    output logic                  tbl_req_o,
    output logic [TableAddrW-1:0] tbl_addr_o,
    input  logic                  tbl_gnt_i,
    input  logic                  tbl_rsp_valid_i,
    input  logic [  RegDataW-1:0] tbl_rsp_data_i,

    output logic                    mem_req_o,
    output logic [CodeMemAddrW-1:0] mem_addr_o,
    input  logic                    mem_gnt_i,
    input  logic                    mem_rsp_valid_i,
    input  logic [   CodeWordW-1:0] mem_rsp_data_i
);

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned CountW = WordBitW + 1;  // 1 to 32 chips
  localparam int unsigned HeadWords = 3;
  localparam int unsigned TapWords = 4;

  typedef enum logic [2:0] {
    RepIdle,
    RepHead,    // CODE and both SOURCE words
    RepTaps,    // the four generator words
    RepMemory,
    RepLfsr
  } rep_state_e;

  rep_state_e                              state_q;
  logic                                    alive_q;
  rep_req_t                                req_q;
  logic                 [             2:0] issued_q;
  logic                 [             2:0] received_q;
  logic                 [       ChipW-1:0] last_chip_q;
  logic                                    single_q;
  svr_code_src_t        [       Comps-1:0] src_q;
  svr_comp_e                               comp_q;  // component whose code is streamed
  logic                 [    RegDataW-1:0] taps_word_q;
  svr_code_lfsr_desc_t                     desc_q;
  svr_code_lfsr_state_t                    lfsr_q;
  logic                 [   CodeWordW-1:0] word_q;
  logic                 [CodeWordIdxW-1:0] issue_word_q;
  logic                                    issue_done_q;
  logic                 [CodeWordIdxW-1:0] rsp_word_q;
  logic                 [      LevelW-1:0] in_flight_q;

  logic                                    push;
  rep_rsp_t                                push_beat;
  logic                                    fifo_ready;
  logic                 [      LevelW-1:0] fifo_level;
  logic                 [CodeWordIdxW-1:0] last_word;
  logic                 [      CountW-1:0] last_count;
  logic                                    table_phase;
  logic                 [  TableAddrW-1:0] table_base;

  assign last_word = word_of(last_chip_q);
  assign last_count = CountW'(last_chip_q[WordBitW-1:0]) + 1'b1;

  // TABLE READS
  assign table_phase = state_q == RepHead || state_q == RepTaps;
  assign tbl_req_o   = table_phase
      && issued_q < ((state_q == RepHead) ? 3'(HeadWords) : 3'(TapWords));
  assign table_base = TableAddrW'({req_q.slot, WordCode});

  always_comb begin
    tbl_addr_o = table_base;
    if (state_q == RepHead) begin
      unique case (issued_q)
        3'd0:    tbl_addr_o = table_base + TableAddrW'(WordCode);
        3'd1:    tbl_addr_o = table_base + TableAddrW'(WordPilotSource);
        default: tbl_addr_o = table_base + TableAddrW'(WordDataSource);
      endcase
    end else begin
      tbl_addr_o = table_base + TableAddrW'(WordPilotSource) + 1'b1
          + TableAddrW'(CompWords * int'(comp_q)) + TableAddrW'(issued_q);
    end
  end

  // HEAD DECISION
  // The data component of a single-component slot streams the pilot code.
  // The third head word, the data SOURCE, is still on the response bus.
  svr_comp_e           streamed_comp;
  logic                streamed_lfsr;
  svr_code_lfsr_desc_t fetched_desc;

  always_comb begin
    streamed_comp  = (req_q.comp == CompData && !single_q) ? CompData : CompPilot;
    streamed_lfsr  = (streamed_comp == CompData) ? tbl_rsp_data_i[FlagBit] : src_q[CompPilot].lfsr;
    fetched_desc   = desc_q;
    fetched_desc.b = lfsr_reg_decode(taps_word_q, tbl_rsp_data_i);
  end

  // CODE SRAM READS
  // A read is issued only while the buffer has room for every word in flight.
  assign mem_req_o  = state_q == RepMemory && !issue_done_q
      && 32'(fifo_level) + 32'(in_flight_q) < Depth;
  assign mem_addr_o = src_q[comp_q].base + CodeMemAddrW'(issue_word_q);

  // GENERATOR
  svr_code_lfsr_pair_t pair;
  logic                lfsr_go;

  assign pair = lfsr_two_chips(desc_q, last_chip_q, lfsr_q, word_q);

  assign lfsr_go = state_q == RepLfsr && fifo_ready;

  // BEATS
  always_comb begin
    push_beat = '0;
    if (state_q == RepLfsr) begin
      push = lfsr_go && pair.done;
      push_beat.chips = pair.chips;
      push_beat.last = word_of(lfsr_q.chip) == last_word;
    end else begin
      push = mem_rsp_valid_i;
      push_beat.chips = mem_rsp_data_i;
      push_beat.last = rsp_word_q == last_word;
    end
    push_beat.count = push_beat.last ? last_count : CountW'(CodeWordW);
  end

  svr_fifo #(
      .data_t     (rep_rsp_t),
      .Depth      (Depth),
      .FallThrough(1'b0)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_beat),
      .out_valid_o(rep_valid_o),
      .out_ready_i(rep_ready_i),
      .out_data_o (rep_o),
      .level_o    (fifo_level)
  );

  assign rep_req_ready_o = alive_q && state_q == RepIdle && !hold_i;

  // STATUS FOR THE IN-USE CHECK
  assign busy_o          = state_q != RepIdle;
  assign known_o         = state_q != RepHead;
  assign slot_o          = req_q.slot;
  assign comp_o          = comp_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= RepIdle;
      alive_q      <= 1'b0;
      req_q        <= '0;
      issued_q     <= '0;
      received_q   <= '0;
      last_chip_q  <= '0;
      single_q     <= 1'b0;
      src_q        <= '0;
      comp_q       <= CompPilot;
      taps_word_q  <= '0;
      desc_q       <= '0;
      lfsr_q       <= '0;
      word_q       <= '0;
      issue_word_q <= '0;
      issue_done_q <= 1'b0;
      rsp_word_q   <= '0;
      in_flight_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (tbl_req_o && tbl_gnt_i) begin
        issued_q <= issued_q + 1'b1;
      end
      in_flight_q <= in_flight_q + LevelW'(mem_req_o && mem_gnt_i) - LevelW'(mem_rsp_valid_i);

      unique case (state_q)
        RepIdle: begin
          if (rep_req_valid_i && rep_req_ready_o) begin
            req_q        <= rep_req_i;
            issued_q     <= '0;
            received_q   <= '0;
            issue_word_q <= '0;
            issue_done_q <= 1'b0;
            rsp_word_q   <= '0;
            word_q       <= '0;
            state_q      <= RepHead;
          end
        end

        RepHead: begin
          if (tbl_rsp_valid_i) begin
            received_q <= received_q + 1'b1;
            unique case (received_q)
              3'd0: begin
                last_chip_q <= tbl_rsp_data_i[ChipW-1:0] - 1'b1;
                single_q    <= tbl_rsp_data_i[FlagBit];
              end
              3'd1: begin
                src_q[CompPilot] <= source_decode(tbl_rsp_data_i);
              end
              default: begin
                src_q[CompData] <= source_decode(tbl_rsp_data_i);
                comp_q <= streamed_comp;
                issued_q <= '0;
                received_q <= '0;
                state_q <= streamed_lfsr ? RepTaps : RepMemory;
              end
            endcase
          end
        end

        RepTaps: begin
          if (tbl_rsp_valid_i) begin
            received_q <= received_q + 1'b1;
            if (received_q[0] == 1'b0) begin
              taps_word_q <= tbl_rsp_data_i;
            end else if (received_q[1] == 1'b0) begin
              desc_q.a <= lfsr_reg_decode(taps_word_q, tbl_rsp_data_i);
            end else begin
              desc_q  <= fetched_desc;
              lfsr_q  <= lfsr_start(fetched_desc);
              state_q <= RepLfsr;
            end
          end
        end

        RepMemory: begin
          if (mem_req_o && mem_gnt_i) begin
            issue_word_q <= issue_word_q + 1'b1;
            if (issue_word_q == last_word) begin
              issue_done_q <= 1'b1;
            end
          end
          if (mem_rsp_valid_i) begin
            rsp_word_q <= rsp_word_q + 1'b1;
            if (rsp_word_q == last_word) begin
              state_q <= RepIdle;
            end
          end
        end

        RepLfsr: begin
          if (lfsr_go) begin
            lfsr_q <= pair.state;
            word_q <= pair.chips;
            if (pair.done) begin
              word_q <= '0;
              if (push_beat.last) begin
                state_q <= RepIdle;
              end
            end
          end
        end

        default: state_q <= RepIdle;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready)
  else $error("replica beat pushed into a full buffer");

  assert property (@(posedge clk) disable iff (!rst_n) mem_rsp_valid_i |-> state_q == RepMemory)
  else $error("code SRAM word for the replica outside a memory stream");

  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid_i |-> table_phase)
  else $error("table response for the replica outside a table read");

  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid_o && !rep_ready_i |=> rep_valid_o && $stable(
      rep_o
  ))
  else $error("replica beat withdrawn or changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
