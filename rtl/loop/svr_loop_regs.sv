// Loop registers: coefficient sets, the dropped-record count and the per-channel loop view.
module svr_loop_regs
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter  svr_cfg_t    Cfg        = SvrCfgDefault,
    parameter  type         reg_req_t  = svr_reg_req_t,
    parameter  type         reg_rsp_t  = svr_reg_rsp_t,
    localparam int unsigned Channels   = SlotsPerSample * Cfg.Engines,
    localparam int unsigned ChanW      = $clog2(Channels),
    localparam int unsigned ViewW      = 160,
    localparam int unsigned ViewGroups = ViewW / 16
) (
    input logic clk,
    input logic rst_n,

    // REGISTER PORT
    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o,

    // COEFFICIENTS
    output svr_loop_coef_t coef_o[CoefSets],

    // CONTROL RAM, READ DATA ONE CLOCK LATER
    input  logic                      state_free_i,     // the pipeline leaves the read port free
    output logic                      state_read_o,
    output logic          [ChanW-1:0] state_channel_o,
    input  svr_loop_ctl_t             ctl_i,
    input  logic          [ GenW-1:0] gen_i,            // newest generation to arrive

    // STATE SHOWN TO THE HOST
    input logic [  DroppedW-1:0] dropped_i,
    input logic                  view_write_i,
    input logic [     ChanW-1:0] view_channel_i,
    input logic [ViewGroups-1:0] view_mask_i,
    input logic [     ViewW-1:0] view_data_i
);

  // VIEW LAYOUT
  localparam int unsigned ViewCarrLsb = 0;
  localparam int unsigned ViewCodeLsb = 32;
  localparam int unsigned ViewSampleLsb = 64;
  localparam int unsigned ViewPllLsb = 112;
  localparam int unsigned ViewFllLsb = 128;
  localparam int unsigned ViewDllLsb = 144;
  localparam int unsigned ViewUpdateGroup = 0;  // first group of the words and sample
  localparam int unsigned ViewDiscGroup = 7;  // first group of the discriminators

  // ADDRESS MAP
  localparam logic [7:0] PageLoop = 8'h04;
  localparam logic [11:0] DroppedAddr = 12'h100;
  localparam logic [5:0] ChannelPage = 6'b000010;
  localparam logic [7:0] RegStatus = 8'h80;
  localparam logic [7:0] RegCount = 8'h84;
  localparam logic [7:0] RegCarr = 8'h88;
  localparam logic [7:0] RegCode = 8'h8C;
  localparam logic [7:0] RegSampleLo = 8'h90;
  localparam logic [7:0] RegSampleHi = 8'h94;
  localparam logic [7:0] RegCarrDisc = 8'h98;
  localparam logic [7:0] RegCodeDisc = 8'h9C;

  typedef enum logic [1:0] {
    KindNone,
    KindCoef,
    KindDropped,
    KindChannel
  } kind_e;

  // DECODE
  kind_e                kind;
  logic  [         1:0] set_index;
  logic  [         3:0] word_index;
  logic  [ChannelW-1:0] channel;
  logic  [         7:0] offset;

  always_comb begin
    kind       = KindNone;
    set_index  = reg_req_i.addr[7:6];
    word_index = reg_req_i.addr[5:2];
    channel    = reg_req_i.addr[8+:ChannelW];
    offset     = reg_req_i.addr[7:0];
    if (reg_req_i.addr[19:12] == PageLoop && !reg_req_i.addr[11]) begin
      if (reg_req_i.addr[10:8] == '0 && 32'(word_index) < CoefWords) begin
        kind = KindCoef;
      end else if (reg_req_i.addr[11:0] == DroppedAddr) begin
        kind = KindDropped;
      end
    end else if (reg_req_i.addr[19:14] == ChannelPage && 32'(channel) < Channels &&
                 offset >= RegStatus && offset <= RegCodeDisc) begin
      kind = KindChannel;
    end
    if (reg_req_i.addr[1:0] != '0) begin
      kind = KindNone;
    end
  end

  // COEFFICIENT WORDS
  logic [RegDataW-1:0] coef_q [CoefSets][CoefWords];
  logic                accept;
  logic                busy_q;

  // An access is taken only in a clock in which the control RAM can be read
  // for it, so every access is answered three clocks after it is taken.
  assign reg_req_ready_o = !busy_q && state_free_i;
  assign accept          = reg_req_valid_i && reg_req_ready_o;
  assign state_read_o    = accept && kind == KindChannel;
  assign state_channel_o = ChanW'(channel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned set = 0; set < CoefSets; set++) begin
        for (int unsigned word = 0; word < CoefWords; word++) begin
          coef_q[set][word] <= '0;
        end
      end
    end else if (accept && reg_req_i.write && kind == KindCoef) begin
      for (int unsigned lane = 0; lane < RegDataW / 8; lane++) begin
        if (reg_req_i.strb[lane]) begin
          coef_q[set_index][word_index][lane*8+:8] <= reg_req_i.wdata[lane*8+:8];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned set = 0; set < CoefSets; set++) begin
      coef_o[set].ctrl.emlp          = coef_q[set][0][0];
      coef_o[set].ctrl.four_quadrant = coef_q[set][0][1];
      coef_o[set].ctrl.sync_set      = coef_q[set][0][5:4];
      coef_o[set].pll_k1             = coef_q[set][1];
      coef_o[set].pll_k2             = coef_q[set][2];
      coef_o[set].pll_k3             = coef_q[set][3];
      coef_o[set].fll_k1             = coef_q[set][4];
      coef_o[set].fll_k2             = coef_q[set][5];
      coef_o[set].dll_k1             = coef_q[set][6];
      coef_o[set].dll_k2             = coef_q[set][7];
      coef_o[set].aid_k              = coef_q[set][8];
    end
  end

  // The word of an access is picked by a one-hot register per word, so no
  // address register drives the whole read mux. Control bits that do not
  // exist read as zero.
  logic [CoefSets-1:0][CoefWords-1:0] coef_pick_q;

  function automatic logic [RegDataW-1:0] coef_word();
    logic [RegDataW-1:0] word;
    word = '0;
    for (int unsigned set = 0; set < CoefSets; set++) begin
      word = word | ({RegDataW{coef_pick_q[set][0]}} &
                     {26'd0, coef_q[set][0][5:4], 2'd0, coef_q[set][0][1:0]});
      for (int unsigned index = 1; index < CoefWords; index++) begin
        word = word | ({RegDataW{coef_pick_q[set][index]}} & coef_q[set][index]);
      end
    end
    return word;
  endfunction

  // VIEW RAM
  // A channel's view reads as zero until its first record of each kind.
  logic                view_read_q;
  logic [   ChanW-1:0] channel_q;
  logic [   ViewW-1:0] view_rdata;
  logic [   ViewW-1:0] view_wmask;
  logic [Channels-1:0] update_seen_q;
  logic [Channels-1:0] disc_seen_q;

  always_comb begin
    for (int unsigned group = 0; group < ViewGroups; group++) begin
      view_wmask[group*16+:16] = {16{view_mask_i[group]}};
    end
  end

  svr_ram_2p #(
      .Depth   (Channels),
      .Width   (ViewW),
      .MaskGran(16)
  ) u_view_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .we_i   (view_write_i),
      .waddr_i(view_channel_i),
      .wmask_i(view_wmask),
      .wdata_i(view_data_i),
      .re_i   (view_read_q),
      .raddr_i(channel_q),
      .rdata_o(view_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_seen_q <= '0;
      disc_seen_q   <= '0;
    end else if (view_write_i) begin
      if (view_mask_i[ViewUpdateGroup]) begin
        update_seen_q[view_channel_i] <= 1'b1;
      end
      if (view_mask_i[ViewDiscGroup]) begin
        disc_seen_q[view_channel_i] <= 1'b1;
      end
    end
  end

  // RESPONSE
  // The control RAM is read in the clock the access is taken and its word is
  // held in the next. The view RAM is read in that next clock from registers
  // only, because its macros need most of the clock to set up their enables.
  // The field of the answer is decoded in the same clock into one register
  // per source, so the answer is formed from the RAM outputs by an AND-OR.
  typedef struct packed {
    logic coef;
    logic dropped;
    logic status;
    logic count;
    logic carr;
    logic code;
    logic sample_lo;
    logic sample_hi;
    logic carr_disc;
    logic code_disc;
  } field_t;

  kind_e                        kind_q;
  logic                         write_q;
  logic          [Channels-1:0] select_q;  // the channel of the access, one-hot, for the seen flags
  logic          [         7:0] offset_q;
  logic                         stage_q;
  logic                         form_q;
  logic                         rsp_valid_q;
  reg_rsp_t                     rsp_q;
  field_t                       field_q;
  logic          [RegDataW-1:0] coef_word_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the status shows the newest generation to arrive
  svr_loop_ctl_t                ctl_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    GenW-1:0] gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      stage_q     <= 1'b0;
      form_q      <= 1'b0;
      view_read_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      kind_q      <= KindNone;
      write_q     <= 1'b0;
      coef_pick_q <= '0;
      select_q    <= '0;
      offset_q    <= '0;
      channel_q   <= '0;
      rsp_q       <= '0;
    end else begin
      view_read_q <= accept && kind == KindChannel;
      if (accept) begin
        busy_q  <= 1'b1;
        stage_q <= 1'b1;
        kind_q  <= kind;
        write_q <= reg_req_i.write;
        for (int unsigned set = 0; set < CoefSets; set++) begin
          for (int unsigned index = 0; index < CoefWords; index++) begin
            coef_pick_q[set][index] <= set_index == 2'(set) && word_index == 4'(index);
          end
        end
        for (int unsigned index = 0; index < Channels; index++) begin
          select_q[index] <= 32'(channel) == index;
        end
        offset_q  <= offset;
        channel_q <= ChanW'(channel);
      end
      if (stage_q) begin
        stage_q <= 1'b0;
        form_q  <= 1'b1;
      end
      if (form_q) begin
        form_q      <= 1'b0;
        rsp_valid_q <= 1'b1;
        rsp_q       <= '0;
        rsp_q.rdata <= read_data();
        rsp_q.error <= kind_q == KindNone;
      end
      if (rsp_valid_q && reg_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
        busy_q      <= 1'b0;
      end
    end
  end

  // FIELD DECODE
  always_ff @(posedge clk) begin
    if (stage_q) begin
      logic updated;
      logic judged;
      updated = |(update_seen_q & select_q);
      judged  = |(disc_seen_q & select_q);
      field_q     <= '0;
      coef_word_q <= coef_word();
      ctl_q       <= ctl_i;
      gen_q       <= gen_i;
      if (!write_q) begin
        unique case (kind_q)
          KindCoef: field_q.coef <= 1'b1;
          KindDropped: field_q.dropped <= 1'b1;
          KindChannel: begin
            unique case (offset_q)
              RegStatus: field_q.status <= 1'b1;
              RegCount: field_q.count <= 1'b1;
              RegCarr: field_q.carr <= updated;
              RegCode: field_q.code <= updated;
              RegSampleLo: field_q.sample_lo <= updated;
              RegSampleHi: field_q.sample_hi <= updated;
              RegCarrDisc: field_q.carr_disc <= judged;
              RegCodeDisc: field_q.code_disc <= judged;
              default: ;
            endcase
          end
          default: ;
        endcase
      end
    end
  end

  // ANSWER
  function automatic logic [RegDataW-1:0] read_data();
    logic [RegDataW-1:0] status;
    status = {
      6'd0,
      ctl_q.lock_set,
      ctl_q.sum_count,
      1'b0,
      ctl_q.sum_open,
      ctl_q.prev_valid,
      ctl_q.fresh,
      ctl_q.coef_set,
      ctl_q.stopped,
      ctl_q.hardware,
      gen_q
    };
    return ({RegDataW{field_q.coef}} & coef_word_q) |
           ({RegDataW{field_q.dropped}} & RegDataW'(dropped_i)) |
           ({RegDataW{field_q.status}} & status) |
           ({RegDataW{field_q.count}} & {16'd0, ctl_q.dump_count}) |
           ({RegDataW{field_q.carr}} & view_rdata[ViewCarrLsb+:32]) |
           ({RegDataW{field_q.code}} & view_rdata[ViewCodeLsb+:32]) |
           ({RegDataW{field_q.sample_lo}} & view_rdata[ViewSampleLsb+:32]) |
           ({RegDataW{field_q.sample_hi}} & {16'd0, view_rdata[ViewSampleLsb+32+:16]}) |
           ({RegDataW{field_q.carr_disc}} & {view_rdata[ViewFllLsb+:16], view_rdata[ViewPllLsb+:16]}) |
           ({RegDataW{field_q.code_disc}} & {16'd0, view_rdata[ViewDllLsb+:16]});
  endfunction

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_rsp_valid_o && !reg_rsp_ready_i |=> reg_rsp_valid_o && $stable(
      reg_rsp_o
  ))
  else $error("register response changed before it was taken");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !rsp_valid_q)
  else $error("register access taken while one is outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
