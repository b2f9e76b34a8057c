// Record path of the host at a reduced size, against free streams and a free AXI slave.
module svr_rec_formal #(
    parameter int unsigned Slots = 4,  // record buffer slots
    parameter int unsigned Outstanding = 2,  // bursts in flight
    parameter int unsigned IndexW = 4,  // ring indices and counters
    parameter int unsigned SizeLog2 = 7  // ring size in bytes, so 4, 8 and 8 records
) (
    input logic clk,

    input logic       rec_valid_0,
    input logic       rec_valid_1,
    input logic       rec_valid_2,
    input logic [2:0] ctrl_write,
    input logic [2:0] ctrl_enable,
    input logic [1:0] lag_0,
    input logic [1:0] lag_1,
    input logic [1:0] lag_2,
    input logic [2:0] upstream_drop,  // one record dropped before the writer, per ring

    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input logic [1:0] bresp
);

  localparam svr_pkg::svr_cfg_t Cfg = svr_pkg::SvrCfgSmall;
  localparam int unsigned NumRings = 3;
  localparam int unsigned Beats[NumRings] = '{2, 1, 1};
  localparam int unsigned CountW = 4;

  // One reset at the start. The ports open right after it, which saves the
  // two closed clocks of the block for proof depth.
  logic init_q = 1'b1;
  logic rst_n;
  logic active;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n  = !init_q;
  assign active = rst_n;

  logic                      rec_valid [NumRings];
  logic                      rec_ready [NumRings];
  svr_pkg::svr_rec_beat_t    rec_beat  [NumRings];
  logic [svr_pkg::RecDropW-1:0] rec_drop [NumRings];
  logic                      ring_ctrl_write [NumRings];
  logic                      ring_ctrl_enable[NumRings];
  logic [31:0]               ring_base [NumRings];
  logic [ 4:0]               ring_size [NumRings];
  logic [IndexW-1:0]         ring_rd_index [NumRings];
  logic                      ring_enable [NumRings];
  logic                      ring_error [NumRings];
  logic                      ring_idle [NumRings];
  logic [IndexW-1:0]         ring_wr_index [NumRings];
  logic [IndexW-1:0]         ring_lost [NumRings];
  logic                      ring_publish [NumRings];
  logic                      ring_lost_event [NumRings];
  logic                      ring_error_event [NumRings];
  logic [CountW-1:0]         beat_count [NumRings];
  logic [1:0]                lag [NumRings];

  logic        awvalid;
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        bready;

  assign rec_valid[0] = rec_valid_0;
  assign rec_valid[1] = rec_valid_1;
  assign rec_valid[2] = rec_valid_2;
  assign lag[0] = lag_0;
  assign lag[1] = lag_1;
  assign lag[2] = lag_2;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    assign ring_ctrl_write[ring]  = ctrl_write[ring];
    assign ring_ctrl_enable[ring] = ctrl_enable[ring];
    assign ring_base[ring]        = 32'h1000_0000 * (ring + 1);
    assign ring_size[ring]        = 5'(SizeLog2);

    // Software lags the write index by nothing, or by two, one or no
    // entries short of the ring, so the room check meets every boundary.
    localparam int unsigned Entries = 1 << (SizeLog2 - $clog2(Beats[ring]) - 4);
    assign ring_rd_index[ring] = ring_wr_index[ring] -
        ((lag[ring] == 2'd0) ? '0 : IndexW'(Entries - 3 + lag[ring]));
    assign rec_drop[ring]         = svr_pkg::RecDropW'(upstream_drop[ring]);
    assign rec_beat[ring].data    = '0;
    assign rec_beat[ring].last    = 32'(beat_count[ring]) == Beats[ring] - 1;

    // producer: a valid beat stays until taken
    logic waiting_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        beat_count[ring] <= '0;
      end else begin
        waiting_q <= rec_valid[ring] && !rec_ready[ring];
        if (rec_valid[ring] && rec_ready[ring]) begin
          beat_count[ring] <= rec_beat[ring].last ? '0 : beat_count[ring] + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n && waiting_q) assume (rec_valid[ring]);
    end
  end

  // AXI SLAVE
  // Free apart from the protocol: a response only after the address and the
  // last data beat of its burst, held until taken, with ID 0.
  logic [CountW-1:0] aw_pending_q;
  logic [CountW-1:0] w_pending_q;
  logic              b_waiting_q;
  logic [1:0]        bresp_q;
  logic              b_fire;

  assign b_fire = bvalid && bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= '0;
      w_pending_q  <= '0;
      b_waiting_q  <= 1'b0;
      bresp_q      <= '0;
    end else begin
      aw_pending_q <= aw_pending_q + CountW'(awvalid && awready) - CountW'(b_fire);
      w_pending_q  <= w_pending_q + CountW'(wvalid && wready && wlast) - CountW'(b_fire);
      b_waiting_q  <= bvalid && !bready;
      bresp_q      <= bresp;
    end
  end

  always_comb begin
    if (!rst_n) assume (!bvalid);
    if (bvalid) begin
      assume (aw_pending_q != '0);
      assume (w_pending_q != '0);
    end
    if (rst_n && b_waiting_q) assume (bvalid && bresp == bresp_q);
  end

  svr_rec_writer #(
      .Cfg        (Cfg),
      .Slots      (Slots),
      .Outstanding(Outstanding),
      .DumpBeats  (Beats[0]),
      .MeasBeats  (Beats[1]),
      .AcqBeats   (Beats[2]),
      .IndexW     (IndexW)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .active_i          (active),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .rec_beat_i        (rec_beat),
      .rec_drop_i        (rec_drop),
      .ring_ctrl_write_i (ring_ctrl_write),
      .ring_ctrl_enable_i(ring_ctrl_enable),
      .ring_base_i       (ring_base),
      .ring_size_i       (ring_size),
      .ring_rd_index_i   (ring_rd_index),
      .ring_enable_o     (ring_enable),
      .ring_error_o      (ring_error),
      .ring_idle_o       (ring_idle),
      .ring_wr_index_o   (ring_wr_index),
      .ring_lost_o       (ring_lost),
      .ring_publish_o    (ring_publish),
      .ring_lost_event_o (ring_lost_event),
      .ring_error_event_o(ring_error_event),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_bid         (4'h0),
      .m_axi_bresp       (bresp)
  );

  // HARNESS INVARIANTS
  // The slave's counts match the bursts the master has sent, and the
  // producers' beat counts match the intake.
  always_comb begin
    if (rst_n) begin
      assert (aw_pending_q == CountW'(u_writer.u_axi.aw_done_q));
      assert (w_pending_q == CountW'(u_writer.u_axi.written_q));
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        assert (beat_count[ring] ==
                ((u_writer.busy_q && u_writer.stream_q == 2'(ring)) ? CountW'(u_writer.beat_q) : '0));
      end
    end
  end

  // REACHABILITY
  // Each of these must be reachable within the depth, or the proof says nothing.
  always_comb begin
    if (rst_n) begin
      cover (ring_error_event[0]);
      cover (u_writer.g_ring[0].u_ring.doomed_issued_q != '0);
      cover (u_writer.g_ring[1].u_ring.flush_o);
      cover (ring_publish[0] && ring_wr_index[0] != 0);
      cover (!u_writer.any_free_q);
      cover (u_writer.g_ring[0].u_ring.drop_i && u_writer.g_ring[0].u_ring.enable_q &&
             u_writer.any_free_q);
    end
  end

endmodule
