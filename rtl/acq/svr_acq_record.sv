// Acquisition record of one search, four beats to the search ring.
module svr_acq_record
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter type beat_t  = svr_rec_beat_t,
    parameter type stats_t = acq_stats_t
) (
    input logic clk,
    input logic rst_n,

    input logic                         start_i,
    input logic        [      TagW-1:0] tag_i,
    input logic        [      GenW-1:0] gen_i,
    input acq_flags_t                   flags_i,
    input logic        [    ValueW-1:0] best_value_i,
    input logic                         best_pass_i,
    input logic        [           2:0] row_i,
    input logic        [    RetryW-1:0] retries_i,
    input logic        [      LagW-1:0] best_lag_i,
    input logic signed [    LagFracW:0] lag_frac_i,
    input logic signed [     DoppW-1:0] best_dopp_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the peak's neighbours reach the record as the lag fraction
    input stats_t                       stats_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [     Log2W-1:0] code_log2_i,
    input logic        [           7:0] side_i,          // low bits of the side offset
    input logic signed [     FreqW-1:0] freq_i,
    input logic        [   SampleW-1:0] start_sample_i,
    input logic        [     ChipW-1:0] start_chip_i,
    input logic        [ CodeFracW-1:0] start_frac_i,
    input logic        [CarrPhaseW-1:0] carr_inc_i,
    input logic        [ CodeFracW-1:0] code_inc_i,
    input logic        [          31:0] t_cap_i,

    output logic  rec_valid_o,
    input  logic  rec_ready_i,
    output beat_t rec_beat_o,
    output logic  done_o
);

  localparam int unsigned Words = AcqRecBeats * RecBeatW / 32;
  localparam int unsigned WordsPerBeat = RecBeatW / 32;

  logic [      31:0] words_q    [Words];
  logic [       1:0] beat_q;
  logic              sending_q;
  logic [      15:0] sequence_q;
  logic              take;

  // WORDS
  logic [ValueW-1:0] mean;

  assign mean = ValueW'(stats_i.sum >> code_log2_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < Words; word++) begin
        words_q[word] <= '0;
      end
      beat_q     <= '0;
      sending_q  <= 1'b0;
      sequence_q <= '0;
    end else begin
      if (start_i && !sending_q) begin
        words_q[0]  <= {flags_i, gen_i, tag_i, RecTypeAcq};
        words_q[1]  <= {sequence_q, 16'd0};
        words_q[2]  <= {retries_i, 2'd0, row_i, best_pass_i, best_value_i};
        words_q[3]  <= {best_dopp_i, 16'(best_lag_i)};
        words_q[4]  <= 32'(stats_i.peak);
        words_q[5]  <= 32'(stats_i.runner);
        words_q[6]  <= 32'(mean);
        words_q[7]  <= {side_i, stats_i.left};
        words_q[8]  <= {lag_frac_i, stats_i.right};
        words_q[9]  <= freq_i;
        words_q[10] <= start_sample_i[31:0];
        words_q[11] <= {2'd0, start_chip_i, start_sample_i[47:32]};
        words_q[12] <= start_frac_i;
        words_q[13] <= carr_inc_i;
        words_q[14] <= code_inc_i;
        words_q[15] <= t_cap_i;
        beat_q      <= '0;
        sending_q   <= 1'b1;
      end else if (take) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == 2'(AcqRecBeats - 1)) begin
          sending_q  <= 1'b0;
          sequence_q <= sequence_q + 1'b1;
        end
      end
    end
  end

  // BEATS
  assign rec_valid_o = sending_q;
  assign take        = rec_valid_o && rec_ready_i;
  assign done_o      = take && beat_q == 2'(AcqRecBeats - 1);

  always_comb begin
    rec_beat_o      = '0;
    rec_beat_o.last = beat_q == 2'(AcqRecBeats - 1);
    for (int word = 0; word < WordsPerBeat; word++) begin
      rec_beat_o.data[32*word+:32] = words_q[{beat_q, 2'(word)}];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_beat_o
  ))
  else $error("record beat withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !sending_q)
  else $error("record started while one is being sent");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
