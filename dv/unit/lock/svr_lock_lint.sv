// Lint top that builds the lock unit for a given engine count.
module svr_lock_lint
  import svr_pkg::*;
#(
    parameter int unsigned Engines = 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 lock_valid_i,
    input  svr_lock_in_t                         lock_i,
    output logic                                 lock_valid_o,
    output svr_lock_out_t                        lock_o,
    output logic                                 slew_valid_o,
    input  logic                                 slew_ready_i,
    output svr_slew_req_t                        slew_o,
    output logic                                 sync_valid_o,
    input  logic                                 sync_ready_i,
    output svr_sync_t                            sync_o,
    output logic          [MaxChannels-1:0][3:0] lock_status_o,
    output svr_sec_req_t                         sec_req_o,
    input  svr_sec_rsp_t                         sec_rsp_i,
    output svr_sec_held_t                        sec_held_o,
    input  logic                                 reg_req_valid_i,
    output logic                                 reg_req_ready_o,
    input  svr_reg_req_t                         reg_req_i,
    output logic                                 reg_rsp_valid_o,
    input  logic                                 reg_rsp_ready_i,
    output svr_reg_rsp_t                         reg_rsp_o
);

  localparam svr_cfg_t Cfg = '{
      Engines: Engines,
      Bands: 1,
      FftLog2Max: 13,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };

  svr_lock #(
      .Cfg(Cfg)
  ) u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .lock_valid_i   (lock_valid_i),
      .lock_i         (lock_i),
      .lock_valid_o   (lock_valid_o),
      .lock_o         (lock_o),
      .slew_valid_o   (slew_valid_o),
      .slew_ready_i   (slew_ready_i),
      .slew_o         (slew_o),
      .sync_valid_o   (sync_valid_o),
      .sync_ready_i   (sync_ready_i),
      .sync_o         (sync_o),
      .lock_status_o  (lock_status_o),
      .sec_req_o      (sec_req_o),
      .sec_rsp_i      (sec_rsp_i),
      .sec_held_o     (sec_held_o),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_ready_i(reg_rsp_ready_i),
      .reg_rsp_o      (reg_rsp_o)
  );

endmodule
