// Transform results: spectrum stores, power and the noncoherent buffer.
module svr_acq_ncoh
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter svr_cfg_t Cfg = SvrCfgDefault,
    parameter type fft_out_t = svr_fft_out_t,
    parameter type search_t = acq_search_t,
    parameter type geom_t = acq_geom_t,
    parameter type tag_t = acq_tag_t,
    parameter int unsigned TagDepth = 8
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input search_t search_i,
    input geom_t   geom_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic tag_valid_i,
    input tag_t tag_i,

    input logic     fft_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input fft_out_t fft_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                 sig_wr_req_o,
    output logic [SpecAddrW-1:0] sig_wr_addr_o,
    output logic [         15:0] sig_wr_data_o,
    output logic                 rep_wr_req_o,
    output logic [     LagW-1:0] rep_wr_addr_o,
    output logic [         15:0] rep_wr_data_o,

    output logic              val_valid_o,
    output logic              val_first_o,
    output logic              val_last_o,
    output logic [ValueW-1:0] val_o,
    output logic [  LagW-1:0] val_lag_o,
    output tag_t              val_tag_o,

    output logic sig_sat_o,
    output logic row_sat_o,
    output logic rep_sat_o,
    output logic clip_o,
    output logic idle_o
);

  localparam int unsigned Log2Max = Cfg.FftLog2Max;
  localparam int unsigned BankDepth = 1 << (Log2Max - 1);
  localparam int unsigned BankAddrW = Log2Max - 1;
  localparam int unsigned Stages = 6;
  localparam int unsigned PowerSumW = 2 * FftSampleW;
  localparam logic signed [FftSampleW:0] RoundOne = 1;
  localparam logic signed [FftSampleW-1:0] StoreHigh = FftSampleW'(StoreLimit);
  localparam logic signed [FftSampleW-1:0] StoreLow = -FftSampleW'(StoreLimit);

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    logic [LagW-1:0] lag;
    logic [LagW-1:0] pos;
    tag_t            tag;
  } flow_t;

  // FRAME TAGS
  // Every frame entering the transform left its tag here. The tag at the
  // head belongs to the frame now leaving it.
  logic tag_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the tag FIFO is never full by the frame count
  logic [$clog2(TagDepth+1)-1:0] tag_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_head_valid;
  tag_t tag_head;
  logic tag_pop;
  tag_t frame_tag_q;
  tag_t tag_now;

  assign tag_pop = fft_valid_i && fft_i.last;
  assign tag_now = fft_i.first ? tag_head : frame_tag_q;

  svr_fifo #(
      .data_t     (tag_t),
      .Depth      (TagDepth),
      .FallThrough(1'b0)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (tag_valid_i),
      .in_ready_o (tag_ready),
      .in_data_i  (tag_i),
      .out_valid_o(tag_head_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      .level_o    (tag_level)
  );

  // FLOW
  flow_t                        flow_q[1:Stages];
  logic        [      LagW-1:0] pos_q;
  logic        [      LagW-1:0] pos;
  logic signed [FftSampleW-1:0] re_q;
  logic signed [FftSampleW-1:0] im_q;

  assign pos = fft_i.first ? '0 : pos_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= Stages; stage++) begin
        flow_q[stage] <= '0;
      end
      pos_q       <= '0;
      frame_tag_q <= '0;
      sig_sat_o   <= 1'b0;
      row_sat_o   <= 1'b0;
      rep_sat_o   <= 1'b0;
    end else begin
      flow_q[1] <= '{
          valid: fft_valid_i,
          first: fft_i.first,
          last: fft_i.last,
          lag: LagW'(fft_i.index),
          pos: pos,
          tag: tag_now
      };
      for (int stage = 2; stage <= Stages; stage++) begin
        flow_q[stage] <= flow_q[stage-1];
      end
      if (fft_valid_i) begin
        pos_q <= pos;
      end
      if (fft_valid_i && fft_i.first) begin
        frame_tag_q <= tag_head;
      end

      // Saturation of each kind of frame
      sig_sat_o <= 1'b0;
      row_sat_o <= 1'b0;
      rep_sat_o <= 1'b0;
      if (fft_valid_i && fft_i.last && fft_i.saturations != '0) begin
        unique case (tag_now.kind)
          FrameReplica:              rep_sat_o <= 1'b1;
          FrameSignal, FrameAligned: sig_sat_o <= 1'b1;
          default:                   row_sat_o <= 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    re_q <= fft_i.re;
    im_q <= fft_i.im;
  end

  // SPECTRUM STORE
  // Rails are rounded half up by 2^shift in two steps, a shift by
  // shift - 1 and then a rounding halving, and clipped to +-127.
  logic                         replica1;
  logic        [           3:0] shift1;
  logic signed [  FftSampleW:0] scaled_re;
  logic signed [  FftSampleW:0] scaled_im;
  logic signed [  FftSampleW:0] scaled_re_q;
  logic signed [  FftSampleW:0] scaled_im_q;
  logic signed [FftSampleW-1:0] halved_re;
  logic signed [FftSampleW-1:0] halved_im;
  logic                         clip_re;
  logic                         clip_im;
  logic signed [           7:0] store_re;
  logic signed [           7:0] store_im;

  assign replica1 = flow_q[1].tag.kind == FrameReplica;
  assign shift1   = replica1 ? 4'(RepStoreShift) : search_i.sig_shift;

  function automatic logic signed [FftSampleW:0] pre_shift(logic signed [FftSampleW-1:0] value,
                                                           logic [3:0] shift);
    if (shift == '0) begin
      return {value, 1'b0};
    end
    return (FftSampleW + 1)'(value) >>> (shift - 1'b1);
  endfunction

  function automatic logic signed [7:0] limit(logic signed [FftSampleW-1:0] value,
                                              output logic clipped);
    clipped = value > StoreHigh || value < StoreLow;
    if (value > StoreHigh) begin
      return StoreHigh[7:0];
    end
    if (value < StoreLow) begin
      return StoreLow[7:0];
    end
    return value[7:0];
  endfunction

  assign scaled_re = pre_shift(re_q, shift1);
  assign scaled_im = pre_shift(im_q, shift1);

  always_ff @(posedge clk) begin
    scaled_re_q <= scaled_re;
    scaled_im_q <= scaled_im;
  end

  assign halved_re = FftSampleW'((scaled_re_q + RoundOne) >>> 1);
  assign halved_im = FftSampleW'((scaled_im_q + RoundOne) >>> 1);

  always_comb begin
    store_re = limit(halved_re, clip_re);
    store_im = limit(halved_im, clip_im);
  end

  logic forward2;
  logic replica2;

  assign forward2 = flow_q[2].valid
      && flow_q[2].tag.kind inside {FrameReplica, FrameSignal, FrameAligned};
  assign replica2 = flow_q[2].tag.kind == FrameReplica;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_wr_req_o  <= 1'b0;
      rep_wr_req_o  <= 1'b0;
      sig_wr_addr_o <= '0;
      rep_wr_addr_o <= '0;
      sig_wr_data_o <= '0;
      rep_wr_data_o <= '0;
      clip_o        <= 1'b0;
    end else begin
      sig_wr_req_o  <= forward2 && !replica2;
      rep_wr_req_o  <= forward2 && replica2;
      sig_wr_addr_o <= flow_q[2].tag.base | SpecAddrW'(flow_q[2].lag);
      rep_wr_addr_o <= flow_q[2].lag;
      sig_wr_data_o <= {store_re, store_im};
      rep_wr_data_o <= {store_re, -store_im};
      clip_o        <= forward2 && (clip_re || clip_im);
    end
  end

  // POWER
  logic signed [PowerSumW-1:0] square_re;
  logic signed [PowerSumW-1:0] square_im;
  logic        [PowerSumW-1:0] power;
  logic        [   ValueW-1:0] power_q;
  logic        [          3:0] power_shift;

  svr_mul #(
      .AW    (FftSampleW),
      .BW    (FftSampleW),
      .Signed(1'b1),
      .Slices(2)
  ) u_square_re (
      .clk(clk),
      .a_i(re_q),
      .b_i(re_q),
      .p_o(square_re)
  );

  svr_mul #(
      .AW    (FftSampleW),
      .BW    (FftSampleW),
      .Signed(1'b1),
      .Slices(2)
  ) u_square_im (
      .clk(clk),
      .a_i(im_q),
      .b_i(im_q),
      .p_o(square_im)
  );

  assign power = PowerSumW'(square_re) + PowerSumW'(square_im);
  assign power_shift = 4'(PowerBaseShift)
      + ((flow_q[3].tag.kind == FrameFive) ? 4'd0 : 4'(geom_i.power_shift));

  always_ff @(posedge clk) begin
    power_q <= ValueW'(power >> power_shift);
  end

  // NONCOHERENT BUFFER
  // Two banks split by the lowest bit of the output position. The read at
  // stage 3 and the write of the sum at stage 6 are three clocks apart, so
  // in every clock one bank reads and the other writes. The read data come
  // back registered at stage 5, where the sum is formed.
  localparam int unsigned MacroDepth = 8192;  // deepest macro of a whole 24-bit word

  logic              row3;
  logic              row6;
  logic              read3;
  logic              write6;
  logic [ValueW-1:0] bank_rdata   [2];
  logic [ValueW-1:0] prior;
  logic [ValueW-1:0] power_hold_q;
  logic [  ValueW:0] sum;
  logic [ValueW-1:0] sum_q;

  assign row3   = flow_q[3].tag.kind inside {FrameSweep, FrameRecompute, FrameFive};
  assign row6   = flow_q[6].tag.kind inside {FrameSweep, FrameRecompute, FrameFive};
  assign read3  = flow_q[3].valid && row3 && !flow_q[3].tag.first_block;
  assign write6 = flow_q[6].valid && row6 && flow_q[6].tag.kind != FrameFive;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                 read;
    logic                 write;
    logic [BankAddrW-1:0] addr;

    assign read  = read3 && flow_q[3].pos[0] == 1'(bank);
    assign write = write6 && flow_q[6].pos[0] == 1'(bank);
    assign addr  = write ? BankAddrW'(flow_q[6].pos >> 1) : BankAddrW'(flow_q[3].pos >> 1);

    svr_acq_ram #(
        .Depth    (BankDepth),
        .Width    (ValueW),
        .BankDepth(MacroDepth)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .req_i  (read || write),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(sum_q),
        .rdata_o(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n) !(read && write))
    else $error("noncoherent bank %0d read and written in one clock", bank);
`endif
  end

  assign prior = flow_q[5].tag.first_block ? '0 : bank_rdata[flow_q[5].pos[0]];
  assign sum   = {1'b0, power_hold_q} + {1'b0, prior};

  always_ff @(posedge clk) begin
    power_hold_q <= power_q;
    sum_q        <= ValueW'(sum);
  end

  // VALUES
  assign val_valid_o = flow_q[Stages].valid && row6;
  assign val_first_o = flow_q[Stages].first;
  assign val_last_o  = flow_q[Stages].last;
  assign val_o       = sum_q;
  assign val_lag_o   = flow_q[Stages].lag;
  assign val_tag_o   = flow_q[Stages].tag;

  // IDLE
  logic busy;

  always_comb begin
    busy = tag_head_valid;
    for (int stage = 1; stage <= Stages; stage++) begin
      busy |= flow_q[stage].valid;
    end
  end

  assign idle_o = !busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) fft_valid_i && fft_i.first |-> tag_head_valid)
  else $error("transform frame without a tag");
  assert property (@(posedge clk) disable iff (!rst_n) flow_q[5].valid |-> !sum[ValueW])
  else $error("noncoherent sum overflowed");
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid_i |-> tag_ready)
  else $error("frame tag lost at a full tag FIFO");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
