// Lint and elaboration harness that closes every port of the loop unit.
module svr_loop_lint
  import svr_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault
);

  logic clk;
  logic rst_n;
  svr_time_t time_now;
  svr_eng_event_t events[Cfg.Engines];
  logic dump_rd_valid;
  logic [ChannelW-1:0] dump_rd_channel;
  svr_dump_t dump_rd_data;
  svr_dump_info_t dump_info;
  logic reseed_valid;
  logic reseed_ready;
  svr_reseed_t reseed;
  logic upd_valid;
  logic upd_ready;
  svr_upd_req_t upd;
  logic upd_rsp_valid;
  svr_upd_rsp_t upd_rsp;
  logic lock_in_valid;
  svr_lock_in_t lock_in;
  logic lock_out_valid;
  svr_lock_out_t lock_out;
  logic rec_valid;
  logic rec_ready;
  svr_rec_beat_t rec_beat;
  logic [RecDropW-1:0] rec_drop;
  logic reg_req_valid;
  logic reg_req_ready;
  svr_reg_req_t reg_req;
  logic reg_rsp_valid;
  logic reg_rsp_ready;
  svr_reg_rsp_t reg_rsp;

  // Inputs come from a free-running counter so that nothing is constant.
  logic [1023:0] noise_q;

  always_ff @(posedge clk) begin
    noise_q <= {noise_q[1022:0], ^noise_q[1023:1000]};
  end

  assign clk            = noise_q[0];
  assign rst_n          = noise_q[1];
  assign time_now       = noise_q[2+:$bits(svr_time_t)];
  assign dump_rd_data   = noise_q[100+:$bits(svr_dump_t)];
  assign dump_info      = noise_q[960+:$bits(svr_dump_info_t)];
  assign reseed_valid   = noise_q[3];
  assign reseed         = noise_q[800+:$bits(svr_reseed_t)];
  assign upd_ready      = noise_q[4];
  assign upd_rsp_valid  = noise_q[5];
  assign upd_rsp        = noise_q[850+:$bits(svr_upd_rsp_t)];
  assign lock_out_valid = noise_q[6];
  assign lock_out       = noise_q[920+:$bits(svr_lock_out_t)];
  assign rec_ready      = noise_q[16];
  assign reg_req_valid  = noise_q[17];
  assign reg_req        = noise_q[18+:$bits(svr_reg_req_t)];
  assign reg_rsp_ready  = noise_q[90];

  for (genvar engine = 0; engine < Cfg.Engines; engine++) begin : g_event
    assign events[engine] = noise_q[700+engine*2+:$bits(svr_eng_event_t)];
  end

  svr_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .event_i          (events),
      .dump_rd_valid_o  (dump_rd_valid),
      .dump_rd_channel_o(dump_rd_channel),
      .dump_rd_data_i   (dump_rd_data),
      .dump_info_i      (dump_info),
      .reseed_valid_i   (reseed_valid),
      .reseed_ready_o   (reseed_ready),
      .reseed_i         (reseed),
      .upd_valid_o      (upd_valid),
      .upd_ready_i      (upd_ready),
      .upd_o            (upd),
      .upd_rsp_valid_i  (upd_rsp_valid),
      .upd_rsp_i        (upd_rsp),
      .lock_valid_o     (lock_in_valid),
      .lock_o           (lock_in),
      .lock_valid_i     (lock_out_valid),
      .lock_i           (lock_out),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_beat_o       (rec_beat),
      .rec_drop_o       (rec_drop),
      .reg_req_valid_i  (reg_req_valid),
      .reg_req_ready_o  (reg_req_ready),
      .reg_req_i        (reg_req),
      .reg_rsp_valid_o  (reg_rsp_valid),
      .reg_rsp_ready_i  (reg_rsp_ready),
      .reg_rsp_o        (reg_rsp)
  );

  // The outputs are looked at only by lint.
  /* verilator lint_off UNUSEDSIGNAL */
  logic observed;
  assign observed = ^{dump_rd_valid, dump_rd_channel, reseed_ready, upd_valid, upd, lock_in_valid,
                      lock_in, rec_valid, rec_beat, rec_drop, reg_req_ready, reg_rsp_valid, reg_rsp};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
