// Lint wrapper of svr_rsmp in the small build.
module svr_rsmp_small
  import svr_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  svr_time_t      time_i,
    input  svr_smp_t       smp_i       [SvrCfgSmall.Bands],
    input  logic           cap_valid_i,
    output logic           cap_ready_o,
    input  svr_cap_req_t   cap_i,
    output logic           cap_done_o,
    output svr_cap_rsp_t   cap_o,
    input  logic           play_valid_i,
    output logic           play_ready_o,
    input  svr_play_req_t  play_i,
    output logic           beat_valid_o,
    input  logic           beat_ready_i,
    output svr_play_beat_t beat_o
);

  svr_rsmp #(
      .Cfg(SvrCfgSmall)
  ) u_rsmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_i      (time_i),
      .smp_i       (smp_i),
      .cap_valid_i (cap_valid_i),
      .cap_ready_o (cap_ready_o),
      .cap_i       (cap_i),
      .cap_done_o  (cap_done_o),
      .cap_o       (cap_o),
      .play_valid_i(play_valid_i),
      .play_ready_o(play_ready_o),
      .play_i      (play_i),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat_o)
  );

endmodule
