// Dump record assembly from the entry records, one beat a clock into the record buffer.
module svr_loop_recorder
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter  svr_cfg_t    Cfg         = SvrCfgDefault,
    parameter  type         dump_t      = svr_dump_t,
    parameter  type         rec_beat_t  = svr_rec_beat_t,
    parameter  type         dump_info_t = svr_dump_info_t,
    localparam int unsigned Channels    = SlotsPerSample * Cfg.Engines,
    localparam int unsigned ChanW       = $clog2(Channels)
) (
    input logic clk,
    input logic rst_n,

    // PIPELINE
    input logic            issue_i,               // a dump issued, takes a slot
    input logic [TagW-1:0] issue_tag_i,
    input logic [StLast:1] dump_at_i,
    input logic [TagW-1:0] tag_at_i   [1:StLast],

    // FIELDS KEPT FOR THE RECORD ONLY, EACH IN ITS OWN STAGE
    /* verilator lint_off UNUSEDSIGNAL */  // the record takes part of the dump
    input dump_t                       dump_i,       // with the dump data
    /* verilator lint_on UNUSEDSIGNAL */
    input dump_info_t                  info_i,
    input logic       [           1:0] set_i,        // with the lock result
    input logic       [      SumW-1:0] prompt_i_i,   // with the saturated sum
    input logic       [      SumW-1:0] prompt_q_i,
    input logic       [    ShiftW-1:0] shift_i,
    input logic                        filter_i,     // at the write-back
    input logic       [CarrPhaseW-1:0] carr_word_i,
    input logic       [ CodeFracW-1:0] code_word_i,
    input logic       [          31:0] freq_i,
    input logic       [          31:0] code_int_i,

    // ENTRY RECORDS OF THE PIPELINE, INDEXED BY TAG
    input logic           [     ChanW-1:0]           e_channel_i   [Tags],
    /* verilator lint_off UNUSEDSIGNAL */  // the record shows only part of the control snapshot
    input svr_loop_ctl_t                             e_ctl_i       [Tags],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [      GenW-1:0]           e_gen_i       [Tags],
    input logic           [ CodeFracW-1:0]           e_code_in_i   [Tags],
    input logic           [CarrPhaseW-1:0]           e_carr_in_i   [Tags],
    input logic           [   NumAccs-1:0][AccW-1:0] e_acc_i       [Tags],
    input logic                                      e_live_i      [Tags],
    input svr_loop_lock_t                            e_lock_i      [Tags],
    input logic                                      e_extend_i    [Tags],
    input logic                                      e_four_i      [Tags],
    input logic           [           7:0]           e_epochs_i    [Tags],
    input logic           [      ErrW-1:0]           e_pll_i       [Tags],
    input logic           [      ErrW-1:0]           e_fll_i       [Tags],
    input logic           [      ErrW-1:0]           e_dll_i       [Tags],
    input logic                                      e_written_i   [Tags],
    input logic           [   SampleW-1:0]           e_upd_sample_i[Tags],

    // RECORD STREAM
    output logic rec_valid_o,
    input logic rec_ready_i,
    output rec_beat_t rec_beat_o,
    output logic [RecDropW-1:0] rec_drop_o,
    output logic [DroppedW-1:0] dropped_o,
    output logic [ChanW-1:0] done_channel_o  // channel of the record whose last beat is written
);

  typedef logic [TagW-1:0] tag_t;

  function automatic logic [31:0] sext_acc(input logic [AccW-1:0] value);
    return 32'($signed(value));
  endfunction

  // RECORD FIELDS, INDEXED BY TAG
  logic                         alloc_ok;
  logic       [   RecSlotW-1:0] alloc_slot;

  logic                         e_has_slot [Tags];
  logic       [   RecSlotW-1:0] e_slot     [Tags];
  logic       [    SampleW-1:0] e_sample   [Tags];
  logic                         e_saturated[Tags];
  logic                         e_overrun  [Tags];
  logic       [BlankCountW-1:0] e_blanked  [Tags];
  dump_info_t                   e_info     [Tags];
  logic       [            1:0] e_set      [Tags];
  logic       [       SumW-1:0] e_prompt_i [Tags];
  logic       [       SumW-1:0] e_prompt_q [Tags];
  logic       [     ShiftW-1:0] e_shift    [Tags];
  logic                         e_filter   [Tags];
  logic       [ CarrPhaseW-1:0] e_carr_word[Tags];
  logic       [  CodeFracW-1:0] e_code_word[Tags];
  logic       [           31:0] e_freq     [Tags];
  logic       [           31:0] e_code_int [Tags];

  always_ff @(posedge clk) begin
    if (issue_i) begin
      e_has_slot[issue_tag_i] <= alloc_ok;
      e_slot[issue_tag_i]     <= alloc_slot;
    end
    if (dump_at_i[StData]) begin
      e_sample[tag_at_i[StData]]    <= dump_i.sample;
      e_saturated[tag_at_i[StData]] <= dump_i.saturated;
      e_overrun[tag_at_i[StData]]   <= dump_i.overrun;
      e_blanked[tag_at_i[StData]]   <= dump_i.blanked;
      e_info[tag_at_i[StData]]      <= info_i;
    end
    if (dump_at_i[StLockIn]) begin
      e_set[tag_at_i[StLockIn]] <= set_i;
    end
    if (dump_at_i[StPrompt]) begin
      e_prompt_i[tag_at_i[StPrompt]] <= prompt_i_i;
      e_prompt_q[tag_at_i[StPrompt]] <= prompt_q_i;
      e_shift[tag_at_i[StPrompt]]    <= shift_i;
    end
    if (dump_at_i[StWrite]) begin
      e_filter[tag_at_i[StWrite]]    <= filter_i;
      e_carr_word[tag_at_i[StWrite]] <= filter_i ? carr_word_i : '0;
      e_code_word[tag_at_i[StWrite]] <= filter_i ? code_word_i : '0;
      e_freq[tag_at_i[StWrite]]      <= filter_i ? freq_i : '0;
      e_code_int[tag_at_i[StWrite]]  <= filter_i ? code_int_i : '0;
    end
  end

  // ENTRY COPIES
  // The slot and the control fields of the later beats are copied before the
  // first beat, because the tag is taken again by a new entry before the last
  // one.
  logic                rec_has_q;
  logic [RecSlotW-1:0] rec_slot_q;
  logic [   ChanW-1:0] rec_channel_q;
  logic                rec_prev_valid_q;
  logic                rec_stopped_q;

  // BEATS
  function automatic logic [RecBeatW-1:0] record_beat(input int unsigned beat, input tag_t tag);
    logic [3:0][31:0] words;
    /* verilator lint_off UNUSEDSIGNAL */
    svr_loop_ctl_t    ctl;
    /* verilator lint_on UNUSEDSIGNAL */
    svr_loop_lock_t   lock;
    ctl   = e_ctl_i[tag];
    lock  = e_lock_i[tag];
    words = '0;
    unique case (beat)
      0: begin
        words[0][3:0]   = RecTypeDump;
        words[0][11:4]  = 8'(e_channel_i[tag]);
        words[0][19:12] = e_gen_i[tag];
        words[0][20]    = !e_written_i[tag];
        words[0][21]    = e_saturated[tag];
        words[0][22]    = e_overrun[tag];
        words[0][23]    = !ctl.hardware;
        words[0][24]    = lock.phase_lock;
        words[0][25]    = lock.code_lock;
        words[0][26]    = lock.bit_sync;
        words[0][27]    = lock.sec_sync;
        words[0][28]    = e_info[tag].stale_write;
        words[0][29]    = e_live_i[tag] && e_filter[tag];
        words[1][31:16] = e_live_i[tag] ? ctl.dump_count + 1'b1 : ctl.dump_count;
        words[2]        = e_sample[tag][31:0];
        words[3][15:0]  = e_sample[tag][47:32];
        words[3][23:16] = e_info[tag].primary;
        words[3][31:24] = e_info[tag].secondary;
      end
      1, 2, 3, 4: begin
        for (int unsigned lane = 0; lane < 4; lane++) begin
          int unsigned word;
          word = 4 * beat + lane;
          if (word == 4) begin
            words[lane] = 32'(e_blanked[tag]);
          end else if (word == 19) begin
            words[lane] = e_carr_in_i[tag];
          end else begin
            words[lane] = sext_acc(e_acc_i[tag][word-5]);
          end
        end
      end
      5: begin
        words[0]        = e_code_in_i[tag];
        words[1]        = {e_fll_i[tag], e_pll_i[tag]};
        words[2][15:0]  = e_dll_i[tag];
        words[2][20:16] = e_shift[tag];
        words[2][21]    = e_four_i[tag];
        words[2][22]    = rec_prev_valid_q;
        words[2][23]    = e_extend_i[tag];
        words[2][24]    = lock.block_end;
        words[2][25]    = lock.sec_chip;
        words[2][26]    = lock.jumped;
        words[2][27]    = !e_live_i[tag];
        words[2][29:28] = e_set[tag];
        words[2][30]    = rec_stopped_q;
        words[3]        = e_carr_word[tag];
      end
      6: begin
        words[0]        = e_code_word[tag];
        words[1]        = e_upd_sample_i[tag][31:0];
        words[2][15:0]  = e_upd_sample_i[tag][47:32];
        words[2][31:16] = lock.cn0;
        words[3][7:0]   = lock.epoch_index;
        words[3][15:8]  = e_epochs_i[tag];
      end
      default: begin
        words[0] = e_prompt_i[tag];
        words[1] = e_prompt_q[tag];
        words[2] = e_freq[tag];
        words[3] = e_code_int[tag];
      end
    endcase
    return words;
  endfunction

  logic                               rec_form;
  logic [       BeatW-1:0]            rec_form_beat;
  logic [    RecBeatW-1:0]            rec_form_data;
  logic [DumpRecBeats-1:0][Tags-1:0]  rec_pick_q;  // entry of each beat, one-hot
  logic                               rec_write_q;
  logic [RecSlotW-1:0] rec_write_slot_q;
  logic [   BeatW-1:0] rec_write_beat_q;
  logic [RecBeatW-1:0] rec_write_data_q;
  logic                rec_drop_q;
  logic                rec_commit_q;
  logic [   ChanW-1:0] rec_done_channel_q;

  // Entries are an interval apart, so one beat at most is formed per clock
  // and the beats are merged by OR. Each beat's entry is decoded a clock
  // ahead into one register per tag, so a tag register drives no beat mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_pick_q <= '0;
    end else begin
      for (int unsigned beat = 0; beat < DumpRecBeats; beat++) begin
        for (int unsigned tag = 0; tag < Tags; tag++) begin
          rec_pick_q[beat][tag] <= dump_at_i[StRecord+beat-1] &&
              tag_at_i[StRecord+beat-1] == TagW'(tag);
        end
      end
    end
  end

  always_comb begin
    rec_form      = 1'b0;
    rec_form_beat = '0;
    rec_form_data = '0;
    for (int unsigned beat = 0; beat < DumpRecBeats; beat++) begin
      if (dump_at_i[StRecord+beat]) begin
        rec_form      = 1'b1;
        rec_form_beat = rec_form_beat | BeatW'(beat);
      end
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        rec_form_data = rec_form_data |
            ({RecBeatW{rec_pick_q[beat][tag]}} & record_beat(beat, TagW'(tag)));
      end
    end
  end

  // WRITE, A CLOCK AFTER THE BEAT IS FORMED
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_write_q  <= 1'b0;
      rec_drop_q   <= 1'b0;
      rec_commit_q <= 1'b0;
    end else begin
      rec_write_q  <= rec_form && rec_has_q;
      rec_drop_q   <= issue_i && !alloc_ok;
      rec_commit_q <= dump_at_i[StLast-1] && rec_has_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dump_at_i[StRecord-1]) begin
      rec_has_q        <= e_has_slot[tag_at_i[StRecord-1]];
      rec_slot_q       <= e_slot[tag_at_i[StRecord-1]];
      rec_channel_q    <= e_channel_i[tag_at_i[StRecord-1]];
      rec_prev_valid_q <= e_ctl_i[tag_at_i[StRecord-1]].prev_valid;
      rec_stopped_q    <= e_ctl_i[tag_at_i[StRecord-1]].stopped;
    end
    rec_write_slot_q   <= rec_slot_q;
    rec_done_channel_q <= rec_channel_q;
    rec_write_beat_q   <= rec_form_beat;
    rec_write_data_q   <= rec_form_data;
  end

  assign rec_drop_o     = RecDropW'(rec_drop_q);
  assign done_channel_o = rec_done_channel_q;

  // RECORD BUFFER
  svr_loop_record #(
      .rec_beat_t(rec_beat_t)
  ) u_record (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_i     (issue_i),
      .alloc_ok_o  (alloc_ok),
      .alloc_slot_o(alloc_slot),
      .commit_i    (rec_commit_q),
      .write_i     (rec_write_q),
      .write_slot_i(rec_write_slot_q),
      .write_beat_i(rec_write_beat_q),
      .write_data_i(rec_write_data_q),
      .rec_valid_o (rec_valid_o),
      .rec_ready_i (rec_ready_i),
      .rec_beat_o  (rec_beat_o),
      .dropped_o   (dropped_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_one_beat_per_clock :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dump_at_i[StLast-1:StRecord]))
  else $error("two record beats formed in one clock");

  a_slot_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_at_i[StRecord-1] |-> !(|dump_at_i[StLast-2:StRecord]))
  else $error("record copies taken while an earlier record is still formed");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
