// Search front end: anti-alias resampler, capture buffer and offset playback.
module svr_rsmp
  import svr_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type time_t = svr_time_t,
    parameter type smp_t = svr_smp_t,
    parameter type cap_req_t = svr_cap_req_t,
    parameter type cap_rsp_t = svr_cap_rsp_t,
    parameter type play_req_t = svr_play_req_t,
    parameter type play_beat_t = svr_play_beat_t
) (
    input logic  clk,
    input logic  rst_n,
    input time_t time_i,
    input smp_t  smp_i [Cfg.Bands],

    input  logic     cap_valid_i,
    output logic     cap_ready_o,
    input  cap_req_t cap_i,
    output logic     cap_done_o,
    output cap_rsp_t cap_o,

    input  logic       play_valid_i,
    output logic       play_ready_o,
    input  play_req_t  play_i,
    output logic       beat_valid_o,
    input  logic       beat_ready_i,
    output play_beat_t beat_o
);

  localparam int unsigned Words = 1 << (Cfg.FftLog2Max - 1);  // 2 x N_max samples, 4 per word
  localparam int unsigned WordAddrW = Cfg.FftLog2Max - 1;
  localparam int unsigned WordW = 32;

  // ADMISSION
  // Capture and playback never overlap, so the one-port buffer needs no
  // arbiter. A capture waits for playback to finish and wins a tie.
  logic alive_q;
  logic cap_idle;
  logic play_busy;
  logic cap_take;
  logic play_allow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign cap_ready_o = alive_q && cap_idle && !play_busy;
  assign cap_take    = cap_valid_i && cap_ready_o;
  assign play_allow  = alive_q && cap_idle && !cap_take;

  // CAPTURE
  logic                 write;
  logic [WordAddrW-1:0] write_addr;
  logic [    WordW-1:0] write_data;

  svr_rsmp_capture #(
      .Cfg      (Cfg),
      .time_t   (time_t),
      .smp_t    (smp_t),
      .cap_req_t(cap_req_t),
      .cap_rsp_t(cap_rsp_t)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_i      (time_i),
      .smp_i       (smp_i),
      .start_i     (cap_take),
      .cap_i       (cap_i),
      .idle_o      (cap_idle),
      .done_o      (cap_done_o),
      .rsp_o       (cap_o),
      .write_o     (write),
      .write_addr_o(write_addr),
      .write_data_o(write_data)
  );

  // PLAYBACK
  logic                 read;
  logic [WordAddrW-1:0] read_addr;
  logic [    WordW-1:0] read_data;

  svr_rsmp_play #(
      .Cfg        (Cfg),
      .play_req_t (play_req_t),
      .play_beat_t(play_beat_t)
  ) u_play (
      .clk         (clk),
      .rst_n       (rst_n),
      .allow_i     (play_allow),
      .req_valid_i (play_valid_i),
      .req_ready_o (play_ready_o),
      .req_i       (play_i),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat_o),
      .busy_o      (play_busy),
      .read_o      (read),
      .read_addr_o (read_addr),
      .read_data_i (read_data)
  );

  // CAPTURE BUFFER
  svr_ram_1p #(
      .Depth   (Words),
      .Width   (WordW),
      .MaskGran(WordW)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (write || read),
      .we_i   (write),
      .addr_i (write ? write_addr : read_addr),
      .wmask_i('1),
      .wdata_i(write_data),
      .rdata_o(read_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) !(write && read))
  else $error("capture write and playback read met on the buffer");
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_take && play_valid_i && play_ready_o))
  else $error("capture and playback taken in one clock");
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !play_busy)
  else $error("capture wrote during playback");
  assert property (@(posedge clk) disable iff (!rst_n) read |-> cap_idle)
  else $error("playback read during a capture");
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid_i && !cap_ready_o |=> cap_valid_i && $stable(
      cap_i
  ))
  else $error("capture request withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      play_valid_i && !play_ready_o |=> play_valid_i && $stable(
      play_i
  ))
  else $error("play request withdrawn before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
