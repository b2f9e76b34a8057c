// Dual-band GNSS acquisition and tracking baseband.
module svr_top
  import svr_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    localparam int unsigned Bands = Cfg.Bands,
    localparam int unsigned Engines = Cfg.Engines,
    localparam int unsigned AxilAddrW = Cfg.AxilAddrW,
    localparam int unsigned AxiAddrW = Cfg.AxiAddrW,
    localparam int unsigned AxiDataW = Cfg.AxiDataW,
    localparam int unsigned AxiIdW = Cfg.AxiIdW
) (
    input logic clk,
    input logic rst_n,

    // SAMPLE PORTS
    input  logic [Bands-1:0]           smp_valid_i,
    input  logic [Bands-1:0][RawW-1:0] smp_i_i,
    input  logic [Bands-1:0][RawW-1:0] smp_q_i,
    output logic [Bands-1:0][AgcW-1:0] agc_gain_o,

    // REGISTER PORT
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [ AxilAddrW-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [  RegDataW-1:0] s_axil_wdata,
    input  logic [RegDataW/8-1:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [ AxilAddrW-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [  RegDataW-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // RECORD MASTER
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [    AxiIdW-1:0] m_axi_awid,
    output logic [  AxiAddrW-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [  AxiDataW-1:0] m_axi_wdata,
    output logic [AxiDataW/8-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [    AxiIdW-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    output logic irq_o
);

  localparam int unsigned NumUnits = 6;
  localparam int unsigned UnitCtx = 0;
  localparam int unsigned UnitDfe = 1;
  localparam int unsigned UnitAcq = 2;
  localparam int unsigned UnitLoop = 3;
  localparam int unsigned UnitLock = 4;
  localparam int unsigned UnitCode = 5;

  // RESET
  logic rst_sync_n;

  svr_sync_rst #(
      .Stages(2)
  ) u_sync_rst (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_n_o(rst_sync_n)
  );

  // INTERCONNECT
  svr_time_t                             time_now;
  svr_smp_t                              samples          [Bands];
  logic         [Bands-1:0]              slips;

  logic                                  host_req_valid   [NumUnits];
  logic                                  host_req_ready   [NumUnits];
  svr_reg_req_t                          host_req         [NumUnits];
  logic                                  unit_req_valid   [NumUnits];
  logic                                  unit_req_ready   [NumUnits];
  svr_reg_req_t                          unit_req         [NumUnits];
  logic                                  unit_rsp_valid   [NumUnits];
  logic                                  unit_rsp_ready   [NumUnits];
  svr_reg_rsp_t                          unit_rsp         [NumUnits];

  logic                                  rec_valid        [NumRings];
  logic                                  rec_ready        [NumRings];
  svr_rec_beat_t                         rec_beat         [NumRings];
  logic         [RecDropW-1:0]           rec_drop         [NumRings];

  logic                                  corr_cmd_valid;
  logic                                  corr_cmd_ready;
  svr_chcmd_t                            corr_cmd;
  logic                                  code_cmd_valid;
  logic                                  code_cmd_ready;
  svr_chcmd_t                            code_cmd;

  svr_eng_event_t                        engine_events    [Engines];
  logic [Engines-1:0] word_req_valid;
  logic [Engines-1:0] word_req_ready;
  svr_word_tag_t                         word_req         [Engines];
  logic [Engines-1:0] word_valid;
  svr_word_t                             word             [Engines];
  logic [Engines-1:0] word_credit;
  logic [Engines-1:0] armed_valid;
  svr_code_armed_t                       armed            [Engines];

  logic                                  upd_valid;
  logic                                  upd_ready;
  svr_upd_req_t                          upd_req;
  logic                                  upd_rsp_valid;
  svr_upd_rsp_t                          upd_rsp;

  logic                                  dump_rd_valid;
  logic         [ChannelW-1:0]           dump_rd_channel;
  svr_dump_t                             dump_rd_data;
  svr_dump_info_t                        dump_info;
  logic                                  snap_rd_valid;
  logic         [ChannelW-1:0]           snap_rd_channel;
  svr_snapshot_t                         snap_rd_data;

  logic                                  reseed_valid;
  logic                                  reseed_ready;
  svr_reseed_t                           reseed;
  logic                                  lock_in_valid;
  svr_lock_in_t                          lock_in;
  logic                                  lock_out_valid;
  svr_lock_out_t                         lock_out;
  logic                                  slew_valid;
  logic                                  slew_ready;
  svr_slew_req_t                         slew;
  logic                                  sync_valid;
  logic                                  sync_ready;
  svr_sync_t                             sync;
  logic         [MaxChannels-1:0][3:0]   lock_status;

  svr_sec_req_t                          sec_req;
  svr_sec_rsp_t                          sec_rsp;
  svr_sec_held_t                         sec_held;

  logic                                  rep_req_valid;
  logic                                  rep_req_ready;
  svr_replica_req_t                      rep_req;
  logic                                  rep_valid;
  logic                                  rep_ready;
  svr_replica_rsp_t                      rep;

  logic                                  start_valid;
  logic                                  start_ready;
  svr_start_req_t                        start_req;
  logic                                  start_rsp_valid;
  svr_start_rsp_t                        start_rsp;

  logic                                  cap_valid;
  logic                                  cap_ready;
  svr_cap_req_t                          cap_req;
  logic                                  cap_done;
  svr_cap_rsp_t                          cap_rsp;
  logic                                  play_valid;
  logic                                  play_ready;
  svr_play_req_t                         play_req;
  logic                                  play_beat_valid;
  logic                                  play_beat_ready;
  svr_play_beat_t                        play_beat;

  logic                                  fft_in_valid;
  logic                                  fft_in_ready;
  svr_fft_in_t                           fft_in;
  logic                                  fft_out_valid;
  svr_fft_out_t                          fft_out;

  svr_event_t                            events;
  logic                                  overrun;
  logic                                  saturation;
  logic                                  stale_write;
  logic                                  tic;
  logic                                  search_done;
  logic                                  search_refused;

  // REGISTER REQUEST SLICES
  // Every unit takes its register request from a slice, so the host's
  // request register drives six slices and not the decode of each unit.
  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_req_slice
    svr_reg_slice #(
        .data_t(svr_reg_req_t)
    ) u_req_slice (
        .clk        (clk),
        .rst_n      (rst_sync_n),
        .in_valid_i (host_req_valid[unit]),
        .in_ready_o (host_req_ready[unit]),
        .in_data_i  (host_req[unit]),
        .out_valid_o(unit_req_valid[unit]),
        .out_ready_i(unit_req_ready[unit]),
        .out_data_o (unit_req[unit])
    );
  end

  // TIMEBASE, STAGING AND SNAPSHOTS
  svr_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .time_o           (time_now),
      .reg_req_valid_i  (unit_req_valid[UnitCtx]),
      .reg_req_ready_o  (unit_req_ready[UnitCtx]),
      .reg_req_i        (unit_req[UnitCtx]),
      .reg_rsp_valid_o  (unit_rsp_valid[UnitCtx]),
      .reg_rsp_ready_i  (unit_rsp_ready[UnitCtx]),
      .reg_rsp_o        (unit_rsp[UnitCtx]),
      .corr_cmd_valid_o (corr_cmd_valid),
      .corr_cmd_ready_i (corr_cmd_ready),
      .corr_cmd_o       (corr_cmd),
      .code_cmd_valid_o (code_cmd_valid),
      .code_cmd_ready_i (code_cmd_ready),
      .code_cmd_o       (code_cmd),
      .event_i          (engine_events),
      .reseed_valid_o   (reseed_valid),
      .reseed_ready_i   (reseed_ready),
      .reseed_o         (reseed),
      .slew_valid_i     (slew_valid),
      .slew_ready_o     (slew_ready),
      .slew_i           (slew),
      .sync_valid_i     (sync_valid),
      .sync_ready_o     (sync_ready),
      .sync_i           (sync),
      .lock_status_i    (lock_status),
      .start_valid_i    (start_valid),
      .start_ready_o    (start_ready),
      .start_i          (start_req),
      .start_rsp_valid_o(start_rsp_valid),
      .start_rsp_o      (start_rsp),
      .snap_rd_valid_o  (snap_rd_valid),
      .snap_rd_channel_o(snap_rd_channel),
      .snap_rd_data_i   (snap_rd_data),
      .rec_valid_o      (rec_valid[RingMeas]),
      .rec_ready_i      (rec_ready[RingMeas]),
      .rec_beat_o       (rec_beat[RingMeas]),
      .rec_drop_o       (rec_drop[RingMeas]),
      .dump_rd_valid_i  (dump_rd_valid),
      .dump_rd_channel_i(dump_rd_channel),
      .dump_info_o      (dump_info),
      .stale_write_o    (stale_write),
      .tic_o            (tic)
  );

  // SAMPLE FRONT END
  svr_dfe #(
      .Cfg(Cfg)
  ) u_dfe (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .time_i         (time_now),
      .smp_valid_i    (smp_valid_i),
      .smp_i_i        (smp_i_i),
      .smp_q_i        (smp_q_i),
      .agc_gain_o     (agc_gain_o),
      .reg_req_valid_i(unit_req_valid[UnitDfe]),
      .reg_req_ready_o(unit_req_ready[UnitDfe]),
      .reg_req_i      (unit_req[UnitDfe]),
      .reg_rsp_valid_o(unit_rsp_valid[UnitDfe]),
      .reg_rsp_ready_i(unit_rsp_ready[UnitDfe]),
      .reg_rsp_o      (unit_rsp[UnitDfe]),
      .smp_o          (samples),
      .slip_o         (slips)
  );

  // CODES
  svr_code #(
      .Cfg(Cfg)
  ) u_code (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .reg_req_valid_i(unit_req_valid[UnitCode]),
      .reg_req_ready_o(unit_req_ready[UnitCode]),
      .reg_req_i      (unit_req[UnitCode]),
      .reg_rsp_valid_o(unit_rsp_valid[UnitCode]),
      .reg_rsp_ready_i(unit_rsp_ready[UnitCode]),
      .reg_rsp_o      (unit_rsp[UnitCode]),
      .cmd_valid_i    (code_cmd_valid),
      .cmd_ready_o    (code_cmd_ready),
      .cmd_i          (code_cmd),
      .event_i        (engine_events),
      .word_req_valid_i(word_req_valid),
      .word_req_ready_o(word_req_ready),
      .word_req_i     (word_req),
      .word_valid_o   (word_valid),
      .word_o         (word),
      .word_credit_i  (word_credit),
      .armed_valid_o  (armed_valid),
      .armed_o        (armed),
      .sec_req_i      (sec_req),
      .sec_rsp_o      (sec_rsp),
      .sec_held_i     (sec_held),
      .rep_req_valid_i(rep_req_valid),
      .rep_req_ready_o(rep_req_ready),
      .rep_req_i      (rep_req),
      .rep_valid_o    (rep_valid),
      .rep_ready_i    (rep_ready),
      .rep_o          (rep),
      /* verilator lint_off PINCONNECTEMPTY */  // the engines count and assert on a window miss
      .gold_miss_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // CORRELATOR ENGINES
  svr_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .time_i           (time_now),
      .smp_i            (samples),
      .cmd_valid_i      (corr_cmd_valid),
      .cmd_ready_o      (corr_cmd_ready),
      .cmd_i            (corr_cmd),
      .upd_valid_i      (upd_valid),
      .upd_ready_o      (upd_ready),
      .upd_i            (upd_req),
      .upd_rsp_valid_o  (upd_rsp_valid),
      .upd_rsp_o        (upd_rsp),
      .event_o          (engine_events),
      .word_req_valid_o (word_req_valid),
      .word_req_ready_i (word_req_ready),
      .word_req_o       (word_req),
      .word_valid_i     (word_valid),
      .word_i           (word),
      .word_credit_o    (word_credit),
      .armed_valid_i    (armed_valid),
      .armed_i          (armed),
      .dump_rd_valid_i  (dump_rd_valid),
      .dump_rd_channel_i(dump_rd_channel),
      .dump_rd_data_o   (dump_rd_data),
      .snap_rd_valid_i  (snap_rd_valid),
      .snap_rd_channel_i(snap_rd_channel),
      .snap_rd_data_o   (snap_rd_data),
      .overrun_o        (overrun),
      .saturation_o     (saturation),
      /* verilator lint_off PINCONNECTEMPTY */  // miss counts are read by the testbench
      .window_miss_o    (),
      .window_misses_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The loop makes no secondary lookup. Its port on the code unit is held
  // idle until the code unit drops it.

  // TRACKING LOOPS
  svr_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .time_i           (time_now),
      .event_i          (engine_events),
      .dump_rd_valid_o  (dump_rd_valid),
      .dump_rd_channel_o(dump_rd_channel),
      .dump_rd_data_i   (dump_rd_data),
      .dump_info_i      (dump_info),
      .reseed_valid_i   (reseed_valid),
      .reseed_ready_o   (reseed_ready),
      .reseed_i         (reseed),
      .upd_valid_o      (upd_valid),
      .upd_ready_i      (upd_ready),
      .upd_o            (upd_req),
      .upd_rsp_valid_i  (upd_rsp_valid),
      .upd_rsp_i        (upd_rsp),
      .lock_valid_o     (lock_in_valid),
      .lock_o           (lock_in),
      .lock_valid_i     (lock_out_valid),
      .lock_i           (lock_out),
      .rec_valid_o      (rec_valid[RingDump]),
      .rec_ready_i      (rec_ready[RingDump]),
      .rec_beat_o       (rec_beat[RingDump]),
      .rec_drop_o       (rec_drop[RingDump]),
      .reg_req_valid_i  (unit_req_valid[UnitLoop]),
      .reg_req_ready_o  (unit_req_ready[UnitLoop]),
      .reg_req_i        (unit_req[UnitLoop]),
      .reg_rsp_valid_o  (unit_rsp_valid[UnitLoop]),
      .reg_rsp_ready_i  (unit_rsp_ready[UnitLoop]),
      .reg_rsp_o        (unit_rsp[UnitLoop])
  );

  // LOCK DETECTION
  svr_lock #(
      .Cfg(Cfg)
  ) u_lock (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .lock_valid_i   (lock_in_valid),
      .lock_i         (lock_in),
      .lock_valid_o   (lock_out_valid),
      .lock_o         (lock_out),
      .slew_valid_o   (slew_valid),
      .slew_ready_i   (slew_ready),
      .slew_o         (slew),
      .sync_valid_o   (sync_valid),
      .sync_ready_i   (sync_ready),
      .sync_o         (sync),
      .lock_status_o  (lock_status),
      .sec_req_o      (sec_req),
      .sec_rsp_i      (sec_rsp),
      .sec_held_o     (sec_held),
      .reg_req_valid_i(unit_req_valid[UnitLock]),
      .reg_req_ready_o(unit_req_ready[UnitLock]),
      .reg_req_i      (unit_req[UnitLock]),
      .reg_rsp_valid_o(unit_rsp_valid[UnitLock]),
      .reg_rsp_ready_i(unit_rsp_ready[UnitLock]),
      .reg_rsp_o      (unit_rsp[UnitLock])
  );

  // SEARCH
  svr_rsmp #(
      .Cfg(Cfg)
  ) u_rsmp (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .time_i          (time_now),
      .smp_i           (samples),
      .cap_valid_i     (cap_valid),
      .cap_ready_o     (cap_ready),
      .cap_i           (cap_req),
      .cap_done_o      (cap_done),
      .cap_o           (cap_rsp),
      .play_valid_i    (play_valid),
      .play_ready_o    (play_ready),
      .play_i          (play_req),
      .beat_valid_o    (play_beat_valid),
      .beat_ready_i    (play_beat_ready),
      .beat_o          (play_beat)
  );

  svr_fft #(
      .Cfg(Cfg)
  ) u_fft (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .in_valid_i (fft_in_valid),
      .in_ready_o (fft_in_ready),
      .in_i       (fft_in),
      .out_valid_o(fft_out_valid),
      .out_o      (fft_out)
  );

  svr_acq #(
      .Cfg(Cfg)
  ) u_acq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .time_i           (time_now),
      .reg_req_valid_i  (unit_req_valid[UnitAcq]),
      .reg_req_ready_o  (unit_req_ready[UnitAcq]),
      .reg_req_i        (unit_req[UnitAcq]),
      .reg_rsp_valid_o  (unit_rsp_valid[UnitAcq]),
      .reg_rsp_ready_i  (unit_rsp_ready[UnitAcq]),
      .reg_rsp_o        (unit_rsp[UnitAcq]),
      .cap_valid_o      (cap_valid),
      .cap_ready_i      (cap_ready),
      .cap_o            (cap_req),
      .cap_done_i       (cap_done),
      .cap_i            (cap_rsp),
      .play_valid_o     (play_valid),
      .play_ready_i     (play_ready),
      .play_o           (play_req),
      .beat_valid_i     (play_beat_valid),
      .beat_ready_o     (play_beat_ready),
      .beat_i           (play_beat),
      .fft_valid_o      (fft_in_valid),
      .fft_ready_i      (fft_in_ready),
      .fft_o            (fft_in),
      .fft_valid_i      (fft_out_valid),
      .fft_i            (fft_out),
      .rep_req_valid_o  (rep_req_valid),
      .rep_req_ready_i  (rep_req_ready),
      .rep_req_o        (rep_req),
      .rep_valid_i      (rep_valid),
      .rep_ready_o      (rep_ready),
      .rep_i            (rep),
      .start_valid_o    (start_valid),
      .start_ready_i    (start_ready),
      .start_o          (start_req),
      .start_rsp_valid_i(start_rsp_valid),
      .start_rsp_i      (start_rsp),
      .rec_valid_o      (rec_valid[RingAcq]),
      .rec_ready_i      (rec_ready[RingAcq]),
      .rec_beat_o       (rec_beat[RingAcq]),
      .done_o           (search_done),
      .refused_o        (search_refused)
  );

  // HOST PORT AND RECORD WRITER
  // The search engine has no record buffer of its own, so it drops nothing.
  assign rec_drop[RingAcq] = '0;

  always_comb begin
    events                = '0;
    events.slip[Bands-1:0] = slips;
    events.search_done    = search_done;
    events.search_refused = search_refused;
    events.overrun        = overrun;
    events.stale_write    = stale_write;
    events.saturation     = saturation;
    events.tic            = tic;
  end

  svr_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .irq_o           (irq_o),
      .unit_req_valid_o(host_req_valid),
      .unit_req_ready_i(host_req_ready),
      .unit_req_o      (host_req),
      .unit_rsp_valid_i(unit_rsp_valid),
      .unit_rsp_ready_o(unit_rsp_ready),
      .unit_rsp_i      (unit_rsp),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_beat_i      (rec_beat),
      .rec_drop_i      (rec_drop),
      .event_i         (events)
  );

endmodule
