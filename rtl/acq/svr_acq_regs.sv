// Search registers, the legal-set check and the search queue.
module svr_acq_regs
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type reg_req_t = svr_reg_req_t,
    parameter type reg_rsp_t = svr_reg_rsp_t,
    parameter type search_t = acq_search_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o,

    output logic    search_valid_o,
    input  logic    search_ready_i,
    output search_t search_o,

    input logic busy_i,
    input logic record_done_i,

    output logic refused_o
);

  localparam int unsigned Channels = SlotsPerSample * Cfg.Engines;
  localparam int unsigned Log2Max = Cfg.FftLog2Max;
  localparam int unsigned LevelW = $clog2(SearchQueueDepth + 1);
  localparam int unsigned CountW = 16;
  localparam int unsigned ReasonW = 16;
  localparam logic [RegAddrW-1:12] Window = 8'h03;

  typedef enum logic [5:0] {
    OffCode      = 6'h00,
    OffCoh       = 6'h01,
    OffDoppStart = 6'h02,
    OffDoppStop  = 6'h03,
    OffDoppStep  = 6'h04,
    OffSigScale  = 6'h05,
    OffInvScale  = 6'h06,
    OffTest      = 6'h07,
    OffHandoff   = 6'h08,
    OffArms      = 6'h09,
    OffCarr      = 6'h0A,
    OffRate      = 6'h0B,
    OffAid       = 6'h0C,
    OffMargin    = 6'h0D,
    OffSubmit    = 6'h10,
    OffRefusals  = 6'h11,
    OffStatus    = 6'h12,
    OffReason    = 6'h13,
    OffRecords   = 6'h14
  } reg_off_e;

  localparam int unsigned NumStage = 14;
  localparam int unsigned StageIdxW = $clog2(NumStage);
  localparam int unsigned StCode = 0;
  localparam int unsigned StCoh = 1;
  localparam int unsigned StDoppStart = 2;
  localparam int unsigned StDoppStop = 3;
  localparam int unsigned StDoppStep = 4;
  localparam int unsigned StSigScale = 5;
  localparam int unsigned StInvScale = 6;
  localparam int unsigned StTest = 7;
  localparam int unsigned StHandoff = 8;
  localparam int unsigned StArms = 9;
  localparam int unsigned StCarr = 10;
  localparam int unsigned StRate = 11;
  localparam int unsigned StAid = 12;
  localparam int unsigned StMargin = 13;

  // Writable bits of each staging register, in word order.
  localparam logic [RegDataW-1:0] StageMask[NumStage] = '{
      32'h0073_733F,  // code
      32'h0001_0F07,  // coh_ms, ncoh, half bin
      32'h0000_FFFF,  // Doppler start
      32'h0000_FFFF,  // Doppler stop
      32'h0000_FFFF,  // Doppler step
      32'h000F_7FFF,  // signal mask and store shift
      32'h0000_7FFF,  // inverse mask
      32'h0001_FFFF,  // ratio, fraction, require clean
      32'h0033_113F,  // handoff
      32'h1FFF_1FFF,  // arm offsets
      32'hFFFF_FFFF,  // carrier base
      32'hFFFF_FFFF,  // code rate base
      32'hFFFF_FFFF,  // code aiding
      32'h0000_FFFF  // margin
  };

  localparam logic [RegDataW-1:0] StageReset[NumStage] = '{
      32'h0010_0000,  // 1 ms code period
      32'h0000_0101,  // coh_ms 1, ncoh 1
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0001,
      32'h0006_03FF,
      32'h0000_7F80,  // shifts in the late stages only
      32'h0000_8020,  // ratio 2.0, fraction 0.5
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0800_0000,  // 1.023 Mchip/s at 32.736 Msps
      32'h002A_8E4C,  // chips per carrier cycle on L1
      32'h0000_0400
  };

  // HOST ACCESS
  typedef enum logic {
    RegIdle,
    RegRespond
  } reg_state_e;

  reg_state_e                 state_q;
  logic                       alive_q;
  logic       [ RegDataW-1:0] stage_q         [NumStage];
  logic       [ RegDataW-1:0] rdata_q;
  logic                       error_q;
  logic       [   CountW-1:0] illegal_count_q;
  logic       [   CountW-1:0] full_count_q;
  logic       [   CountW-1:0] record_count_q;
  logic       [  ReasonW-1:0] reason_q;
  logic       [     TagW-1:0] tag_q;
  logic                       refused_q;

  logic                       take;
  logic                       in_window;
  logic       [          5:0] word;
  logic       [StageIdxW-1:0] stage_index;
  logic       [ RegDataW-1:0] strobe_mask;
  logic                       submit;
  logic       [  ReasonW-1:0] reason;
  logic                       legal;
  logic                       push;
  logic                       queue_ready;
  logic       [   LevelW-1:0] queue_level;
  search_t                    staged;

  assign reg_req_ready_o = alive_q && state_q == RegIdle;
  assign take            = reg_req_valid_i && reg_req_ready_o;
  assign in_window       = reg_req_i.addr[RegAddrW-1:12] == Window && reg_req_i.addr[11:8] == '0;
  assign word            = reg_req_i.addr[7:2];
  assign stage_index     = StageIdxW'(word);
  assign submit          = take && in_window && reg_req_i.write && word == OffSubmit;

  always_comb begin
    for (int byte_index = 0; byte_index < RegDataW / 8; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{reg_req_i.strb[byte_index]}};
    end
  end

  // STAGED SEARCH
  logic [2:0] code_ms;
  logic [2:0] coh_ms;
  logic [3:0] ncoh;
  logic       half;
  logic [1:0] rate;
  logic [4:0] block_log2;
  logic [6:0] spectra;  // passes x ncoh
  logic [1:0] code_log2;
  logic [1:0] coh_log2;
  logic       band_ok;
  logic       code_ok;
  logic       coh_ok;

  assign code_ms = stage_q[StCode][22:20];
  assign rate    = stage_q[StCode][17:16];
  assign coh_ms  = stage_q[StCoh][2:0];
  assign ncoh    = stage_q[StCoh][11:8];
  assign half    = stage_q[StCoh][16];

  always_comb begin
    code_ok   = 1'b1;
    code_log2 = 2'd0;
    unique case (code_ms)
      3'd1:    code_log2 = 2'd0;
      3'd2:    code_log2 = 2'd1;
      3'd4:    code_log2 = 2'd2;
      default: code_ok = 1'b0;
    endcase
    coh_ok   = 1'b1;
    coh_log2 = 2'd0;
    unique case (coh_ms)
      3'd1:    coh_log2 = 2'd0;
      3'd2:    coh_log2 = 2'd1;
      3'd4:    coh_log2 = 2'd2;
      default: coh_ok = 1'b0;
    endcase
  end

  assign band_ok    = 32'(stage_q[StCode][12]) < Cfg.Bands;
  assign block_log2 = 5'(FftLog2Min) + 5'(coh_log2) + 5'(rate);
  assign spectra    = 7'(ncoh) << half;

  // LEGAL SET
  // Wide enough for the largest block the staged fields can describe
  localparam int unsigned LimitW = 20;

  logic signed [LimitW-1:0] dopp_start;
  logic signed [LimitW-1:0] dopp_stop;
  logic signed [LimitW-1:0] dopp_limit;
  logic        [      27:0] spectra_words;

  assign dopp_start    = LimitW'($signed(stage_q[StDoppStart][DoppW-1:0]));
  assign dopp_stop     = LimitW'($signed(stage_q[StDoppStop][DoppW-1:0]));
  assign dopp_limit    = LimitW'(1) <<< (block_log2 - 1'b1);
  assign spectra_words = 28'(spectra) << block_log2;

  always_comb begin
    reason = '0;
    reason[0] = !band_ok;
    reason[1] = 32'(rate) > MaxRate;
    reason[2] = !code_ok;
    reason[3] = !coh_ok || code_ms > coh_ms;
    reason[4] = ncoh == '0 || (32'(ncoh) << coh_log2) > MaxNcohBlocksMs;
    reason[5] = 32'(block_log2) > Log2Max;
    reason[6] = spectra_words > (28'(1) << (Log2Max + 1));
    reason[7] = stage_q[StDoppStep][DoppW-1:0] == '0 || dopp_start > dopp_stop
        || dopp_start < -dopp_limit || dopp_stop >= dopp_limit;
    reason[8] = stage_q[StHandoff][8] && 32'(stage_q[StHandoff][5:0]) >= Channels;
    reason[9] = stage_q[StCode][9:8] == 2'(ModBpsk10) && rate == '0;
  end

  assign legal = reason == '0;
  assign push  = submit && legal && queue_ready;

  always_comb begin
    staged               = '0;
    staged.slot          = stage_q[StCode][5:0];
    staged.modulation    = svr_mod_e'(stage_q[StCode][9:8]);
    staged.band          = BandW'(stage_q[StCode][12]);
    staged.sinboc        = stage_q[StCode][13];
    staged.comp          = svr_comp_e'(stage_q[StCode][14]);
    staged.rate          = rate;  // a refused rate of 3 never reaches the queue
    staged.code_log2     = code_log2;
    staged.coh_log2      = coh_log2;
    staged.ncoh          = ncoh;
    staged.half          = half;
    staged.dopp_start    = stage_q[StDoppStart][DoppW-1:0];
    staged.dopp_stop     = stage_q[StDoppStop][DoppW-1:0];
    staged.dopp_step     = stage_q[StDoppStep][DoppW-1:0];
    staged.sig_mask      = stage_q[StSigScale][MaskW-1:0];
    staged.sig_shift     = stage_q[StSigScale][19:16];
    staged.inv_mask      = stage_q[StInvScale][MaskW-1:0];
    staged.ratio         = stage_q[StTest][7:0];
    staged.fraction      = stage_q[StTest][15:8];
    staged.require_clean = stage_q[StTest][16];
    staged.channel       = stage_q[StHandoff][5:0];
    staged.handoff       = stage_q[StHandoff][8];
    staged.hardware      = stage_q[StHandoff][12];
    staged.coef_set      = stage_q[StHandoff][17:16];
    staged.lock_set      = stage_q[StHandoff][21:20];
    staged.offsets       = '{early_late: stage_q[StArms][12:0], very: stage_q[StArms][28:16]};
    staged.carr_base     = stage_q[StCarr];
    staged.rate_base     = stage_q[StRate];
    staged.aid           = stage_q[StAid];
    staged.margin        = stage_q[StMargin][15:0];
    staged.tag           = tag_q;
  end

  // QUEUE
  // The queue is a row of narrow FIFOs over slices of the search, each with
  // its own slots, so that no read slot drives more than one slice of the
  // head select. They all see the same handshake and stay in step.
  localparam int unsigned SearchW = $bits(search_t);
  localparam int unsigned QueueParts = 8;
  localparam int unsigned PartW = (SearchW + QueueParts - 1) / QueueParts;

  logic [   SearchW-1:0] staged_bits;
  logic [   SearchW-1:0] head_bits;
  logic [QueueParts-1:0] part_ready;
  logic [QueueParts-1:0] part_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // every part but the first has the same level
  logic [    LevelW-1:0] part_level [QueueParts];
  /* verilator lint_on UNUSEDSIGNAL */

  assign staged_bits = staged;

  for (genvar part = 0; part < QueueParts; part++) begin : g_queue
    localparam int unsigned Low = part * PartW;
    localparam int unsigned Width = (part == QueueParts - 1) ? SearchW - Low : PartW;

    svr_fifo #(
        .data_t     (logic [Width-1:0]),
        .Depth      (SearchQueueDepth),
        .FallThrough(1'b0)
    ) u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid_i (push),
        .in_ready_o (part_ready[part]),
        .in_data_i  (staged_bits[Low+:Width]),
        .out_valid_o(part_valid[part]),
        .out_ready_i(search_ready_i),
        .out_data_o (head_bits[Low+:Width]),
        .level_o    (part_level[part])
    );
  end

  assign queue_ready    = part_ready[0];
  assign search_valid_o = part_valid[0];
  assign queue_level    = part_level[0];
  assign search_o       = head_bits;

  // PARAMETER CHECKS
  if (SearchW <= (QueueParts - 1) * PartW) begin : g_bad_parts
    $error("svr_acq_regs: the search is too narrow for its queue parts");
  end

  // ACCESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= RegIdle;
      alive_q         <= 1'b0;
      rdata_q         <= '0;
      error_q         <= 1'b0;
      illegal_count_q <= '0;
      full_count_q    <= '0;
      record_count_q  <= '0;
      reason_q        <= '0;
      tag_q           <= '0;
      refused_q       <= 1'b0;
      for (int index = 0; index < NumStage; index++) begin
        stage_q[index] <= StageReset[index];
      end
    end else begin
      alive_q   <= 1'b1;
      refused_q <= 1'b0;
      if (record_done_i && record_count_q != '1) begin
        record_count_q <= record_count_q + 1'b1;
      end
      unique case (state_q)
        RegIdle: begin
          if (take) begin
            state_q <= RegRespond;
            rdata_q <= '0;
            error_q <= 1'b0;
            if (!in_window) begin
              error_q <= 1'b1;
            end else if (32'(word) < NumStage) begin
              if (reg_req_i.write) begin
                stage_q[stage_index] <= (stage_q[stage_index] & ~strobe_mask)
                    | (reg_req_i.wdata & strobe_mask & StageMask[stage_index]);
              end else begin
                rdata_q <= stage_q[stage_index];
              end
            end else begin
              unique case (word)
                OffSubmit: begin
                  if (reg_req_i.write) begin
                    error_q <= !push;
                  end
                end
                // Read-only words ignore writes and answer OKAY.
                OffRefusals: rdata_q <= {full_count_q, illegal_count_q};
                OffStatus: rdata_q <= {8'd0, tag_q, 7'd0, busy_i, 5'd0, 3'(queue_level)};
                OffReason: rdata_q <= {16'd0, reason_q};
                OffRecords: rdata_q <= {16'd0, record_count_q};
                default: error_q <= 1'b1;
              endcase
            end
          end
        end
        RegRespond: begin
          if (reg_rsp_ready_i) begin
            state_q <= RegIdle;
          end
        end
        default: state_q <= RegIdle;
      endcase

      // Submit outcome
      if (push) begin
        tag_q <= tag_q + 1'b1;
      end
      if (submit && !push) begin
        refused_q <= 1'b1;
        reason_q  <= legal ? ReasonW'(16'h8000) : reason;
        if (!legal && illegal_count_q != '1) begin
          illegal_count_q <= illegal_count_q + 1'b1;
        end
        if (legal && full_count_q != '1) begin
          full_count_q <= full_count_q + 1'b1;
        end
      end
    end
  end

  assign reg_rsp_valid_o = state_q == RegRespond;
  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.rdata = rdata_q;
    reg_rsp_o.error = error_q;
  end

  assign refused_o = refused_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid_o && !reg_rsp_ready_i |=> reg_rsp_valid_o && $stable(
      reg_rsp_o
  ))
  else $error("register response withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) !alive_q |-> !reg_req_ready_o)
  else $error("register port ready during reset");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_ready)
  else $error("search pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      (part_valid == '0 || part_valid == '1) && (part_ready == '0 || part_ready == '1))
  else $error("search queue parts out of step");
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid_o && !search_ready_i |=> search_valid_o && $stable(
      search_o
  ))
  else $error("queued search changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
