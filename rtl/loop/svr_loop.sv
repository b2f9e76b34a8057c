// Tracking loops of all channels, from dump to NCO update and dump record.
module svr_loop
  import svr_pkg::*;
  import svr_loop_pkg::*;
#(
    parameter svr_cfg_t Cfg         = SvrCfgDefault,
    parameter type      time_t      = svr_time_t,
    parameter type      eng_event_t = svr_eng_event_t,
    parameter type      dump_t      = svr_dump_t,
    parameter type      reseed_t    = svr_reseed_t,
    parameter type      upd_req_t   = svr_upd_req_t,
    parameter type      upd_rsp_t   = svr_upd_rsp_t,
    parameter type      lock_in_t   = svr_lock_in_t,
    parameter type      lock_out_t  = svr_lock_out_t,
    parameter type      rec_beat_t  = svr_rec_beat_t,
    parameter type      dump_info_t = svr_dump_info_t,
    parameter type      reg_req_t   = svr_reg_req_t,
    parameter type      reg_rsp_t   = svr_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // The loop takes its timing from the update handshake, not from the timebase.
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // DUMPS
    input  eng_event_t                event_i          [Cfg.Engines],
    output logic                      dump_rd_valid_o,
    output logic       [ChannelW-1:0] dump_rd_channel_o,
    input  dump_t                     dump_rd_data_i,
    input  dump_info_t                dump_info_i,

    // RESEEDS
    input  logic    reseed_valid_i,
    output logic    reseed_ready_o,
    input  reseed_t reseed_i,

    // NCO UPDATES
    output logic     upd_valid_o,
    input  logic     upd_ready_i,
    output upd_req_t upd_o,
    input  logic     upd_rsp_valid_i,
    input  upd_rsp_t upd_rsp_i,

    // LOCK UNIT
    output logic      lock_valid_o,
    output lock_in_t  lock_o,
    input  logic      lock_valid_i,
    input  lock_out_t lock_i,

    // RECORDS
    output logic                     rec_valid_o,
    input  logic                     rec_ready_i,
    output rec_beat_t                rec_beat_o,
    output logic      [RecDropW-1:0] rec_drop_o,

    // REGISTERS
    input  logic     reg_req_valid_i,
    output logic     reg_req_ready_o,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    input  logic     reg_rsp_ready_i,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned Engines = Cfg.Engines;
  localparam int unsigned Channels = SlotsPerSample * Engines;
  localparam int unsigned ChanW = $clog2(Channels);
  localparam int unsigned BankW = $clog2(2 * Channels);
  localparam int unsigned ViewW = 160;
  localparam int unsigned ViewGroups = ViewW / 16;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [ChanW-1:0] chan_t;  // channel index inside this build
  typedef logic [LoopVals-1:0][AccW-1:0] loop_acc_t;

  // The spare copy of a channel's double-buffered state sits Channels rows
  // after the current one or before it.
  function automatic logic [BankW-1:0] bank_addr(input logic bank, input logic [ChanW-1:0] channel);
    return bank ? BankW'(channel) + BankW'(Channels) : BankW'(channel);
  endfunction

  // QUEUE
  logic                   issue;
  logic                   issue_reseed;
  logic    [ChannelW-1:0] issue_channel;
  logic    [Channels-1:0] issue_select;
  reseed_t                issue_data;
  logic                   issue_clear;  // no reseed of the dump's channel waits
  logic                   queue_empty;  // no dump waits
  logic    [Channels-1:0] busy_q;

  svr_loop_queue #(
      .Cfg        (Cfg),
      .eng_event_t(eng_event_t),
      .reseed_t   (reseed_t)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_i        (event_i),
      .reseed_valid_i (reseed_valid_i),
      .reseed_ready_o (reseed_ready_o),
      .reseed_i       (reseed_i),
      .busy_i         (busy_q),
      .issue_o        (issue),
      .issue_reseed_o (issue_reseed),
      .issue_channel_o(issue_channel),
      .issue_select_o (issue_select),
      .issue_data_o   (issue_data),
      .issue_clear_o  (issue_clear),
      .empty_o        (queue_empty)
  );

  logic  issue_dump;
  logic  issue_seed;
  chan_t issue_chan;
  chan_t seed_arrival;

  assign issue_chan = ChanW'(issue_channel);
  assign seed_arrival = ChanW'(reseed_i.channel);

  assign issue_dump = issue && !issue_reseed;
  assign issue_seed = issue && issue_reseed;

  assign dump_rd_valid_o = issue_dump;
  assign dump_rd_channel_o = issue_channel;

  // STAGES
  // dump_at_q[k] marks a dump issued k clocks ago and tag_at_q[k] its tag.
  // Entries are at least one interval apart, so one entry at most sits at
  // each stage.
  logic [  StLast:1] dump_at_q;
  tag_t              tag_at_q   [1:StLast];
  logic [StLockIn:1] seed_at_q;
  tag_t              next_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_at_q  <= '0;
      seed_at_q  <= '0;
      next_tag_q <= '0;
    end else begin
      dump_at_q <= {dump_at_q[StLast-1:1], issue_dump};
      seed_at_q <= {seed_at_q[StLockIn-1:1], issue_seed};
      if (issue) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_at_q[1] <= next_tag_q;
    for (int unsigned stage = 2; stage <= StLast; stage++) begin
      tag_at_q[stage] <= tag_at_q[stage-1];
    end
  end

  // PER-CHANNEL CONTROL
  // A reseed replaces the control word when it is issued. A dump reads the
  // word in the clock after its issue and is judged live once, against that
  // word, and svr_lock gets the same verdict. The register port reads the
  // same RAM in the clocks the pipeline leaves free.
  logic                       state_read;
  chan_t                      state_channel;
  svr_loop_state_t            state_now;
  logic            [GenW-1:0] gen_now;
  logic                       reg_state_read;
  chan_t                      reg_state_channel;
  chan_t                      issue_chan_q;
  logic                       state_write;
  svr_loop_state_t            w_state;

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_chan_q <= issue_chan;
    end
  end

  assign state_read    = dump_at_q[1] || reg_state_read;
  assign state_channel = dump_at_q[1] ? issue_chan_q : reg_state_channel;

  // ENTRY RECORDS, INDEXED BY TAG
  chan_t e_channel[Tags];
  svr_loop_ctl_t e_ctl[Tags];
  logic e_clear[Tags];  // no reseed of the channel waited at the issue
  logic e_seeded[Tags];  // a reseed of the channel was issued after the dump
  logic e_sum_bank[Tags];
  logic e_prev_bank[Tags];
  logic [GenW-1:0] e_gen[Tags];
  logic [CodeFracW-1:0] e_code_in[Tags];
  logic [CarrPhaseW-1:0] e_carr_in[Tags];
  logic [NumAccs-1:0][AccW-1:0] e_acc[Tags];
  logic e_live[Tags];
  svr_loop_lock_t e_lock[Tags];
  logic e_extend[Tags];
  logic e_run[Tags];
  logic e_four[Tags];
  logic [7:0] e_epochs[Tags];
  logic [ErrW-1:0] e_pll[Tags];
  logic [ErrW-1:0] e_fll[Tags];
  logic [ErrW-1:0] e_dll[Tags];
  logic e_sent[Tags];
  logic e_written[Tags];
  logic [SampleW-1:0] e_upd_sample[Tags];

  // DUMP DATA
  tag_t t_data;
  logic data_live;

  assign t_data = tag_at_q[StData];
  assign data_live = dump_rd_data_i.gen == state_now.ctl.gen && e_clear[t_data];

  // LOCK RESULT AND COEFFICIENT SET
  // The set in use is chosen with the lock result and copied whole in the
  // next clock. The copy sits in one of four slots by tag, which is free
  // again before the entry four tags later writes it. The sum's mode bits
  // are registered, so the lock port drives no wide logic.
  localparam int unsigned SnapW = 2;

  tag_t                          t_lock;
  tag_t                          t_copy;
  svr_loop_lock_t                lock_now;
  logic                          lock_extend;
  logic                          lock_run;
  logic           [         1:0] lock_set_use;
  svr_loop_coef_t                coef                               [  CoefSets];
  logic           [CoefSets-1:0] set_pick_q;  // set in use, one-hot
  svr_loop_coef_t                coef_pick;
  svr_loop_coef_t                coef_snap_q                        [1 << SnapW];

  assign t_lock = tag_at_q[StLockIn];
  assign t_copy = tag_at_q[StCopy];

  assign lock_extend = lock_now.bit_sync || lock_now.sec_sync;
  assign lock_run = !lock_extend || lock_now.block_end;
  assign lock_set_use = lock_extend ? coef[e_ctl[t_lock].coef_set].ctrl.sync_set :
                                      e_ctl[t_lock].coef_set;

  always_ff @(posedge clk) begin
    for (int unsigned set = 0; set < CoefSets; set++) begin
      set_pick_q[set] <= lock_set_use == 2'(set);
    end
  end

  logic sum_extend_q;
  logic sum_negate;
  logic sum_negate_q;

  assign sum_negate = lock_extend && lock_now.sec_chip;

  always_ff @(posedge clk) begin
    sum_extend_q <= lock_extend;
    sum_negate_q <= sum_negate;
  end

  always_comb begin
    coef_pick = '0;
    for (int unsigned set = 0; set < CoefSets; set++) begin
      coef_pick = coef_pick | (set_pick_q[set] ? coef[set] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (dump_at_q[StCopy]) begin
      coef_snap_q[t_copy[SnapW-1:0]] <= coef_pick;
    end
  end

  function automatic svr_loop_coef_t snap(input logic [SnapW-1:0] slot);
    return coef_snap_q[slot];
  endfunction

  // DISCRIMINATORS
  // The stored coherent sum is read only for a block in progress, with its
  // enable and address registered a clock ahead of the read. In the clock
  // after the read the stored sum is kept only if the lock result extends
  // the block, and the six arms are one's complemented when the secondary
  // chip is -1, so the sum clock holds a plain add with the negation as its
  // carry. The arms are read two clocks ahead of the sum through one register
  // per tag, so no tag register drives the wide read.
  tag_t                                  t_early_read;
  tag_t                                  t_prev_read;
  tag_t                                  t_pll_in;
  tag_t                                  t_modes;
  logic                                  sum_read_q;
  logic        [   BankW-1:0]            sum_read_addr_q;
  logic                                  sum_stored_q;  // the stored sum was read for the entry
  logic signed [    SumW-1:0]            prompt_i;
  logic signed [    SumW-1:0]            prompt_q;
  logic        [  ShiftW-1:0]            norm_shift;
  logic signed [    ErrW-1:0]            angle;
  logic signed [    ErrW-1:0]            dll_err;
  logic        [    Tags-1:0]            arm_pick_q;  // entry of the arms, one-hot
  loop_acc_t                             arm_q;
  loop_acc_t                             epoch_q;

  assign t_early_read = tag_at_q[StSumRead-1];
  assign t_prev_read  = tag_at_q[StPrevRead];
  assign t_pll_in     = tag_at_q[StPllIn];
  assign t_modes      = tag_at_q[StPrompt];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_read_q   <= 1'b0;
      sum_stored_q <= 1'b0;
    end else begin
      sum_read_q   <= dump_at_q[StSumRead-1] && e_ctl[t_early_read].sum_open;
      sum_stored_q <= sum_read_q;
    end
  end

  always_ff @(posedge clk) begin
    sum_read_addr_q <= bank_addr(e_sum_bank[t_early_read], e_channel[t_early_read]);
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      arm_pick_q[tag] <= t_early_read == TagW'(tag);
    end
    for (int unsigned value = 0; value < LoopVals; value++) begin
      logic [AccW-1:0] arm;
      arm = '0;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        arm = arm | ({AccW{arm_pick_q[tag]}} & e_acc[tag][2*ArmE+value]);
      end
      arm_q[value]   <= arm;
      epoch_q[value] <= arm_q[value] ^ {AccW{sum_negate}};
    end
  end

  svr_loop_disc #(
      .Cfg(Cfg)
  ) u_disc (
      .clk              (clk),
      .rst_n            (rst_n),
      .sum_read_i       (sum_read_q),
      .sum_read_addr_i  (sum_read_addr_q),
      .keep_i           (sum_stored_q && lock_extend),
      .sum_i            (dump_at_q[StSum]),
      .sum_write_addr_i (bank_addr(!e_sum_bank[tag_at_q[StSum]], e_channel[tag_at_q[StSum]])),
      .acc_i            (epoch_q),
      .extend_i         (sum_extend_q),
      .negate_i         (sum_negate_q),
      .prev_read_i      (dump_at_q[StPrevRead]),
      .prev_read_addr_i (bank_addr(e_prev_bank[t_prev_read], e_channel[t_prev_read])),
      .prev_write_addr_i(bank_addr(!e_prev_bank[t_pll_in], e_channel[t_pll_in])),
      .four_i           (e_four[t_modes]),
      .emlp_i           (snap(t_modes[SnapW-1:0]).ctrl.emlp),
      .prompt_i_o       (prompt_i),
      .prompt_q_o       (prompt_q),
      .shift_o          (norm_shift),
      .angle_o          (angle),
      .dll_o            (dll_err)
  );

  // FILTERS
  // Every gain comes from the entry's copy of its set. The state RAM takes
  // its enable and address from registers loaded a clock ahead, and a channel
  // whose filters were never seeded does not read it.
  tag_t                         t_filter_early;
  logic                         filter_read_q;
  chan_t                        filter_read_addr_q;
  logic                         filter_fresh_q;
  tag_t                         t_fresh;
  tag_t                         t_write;
  logic signed [     CoefW-1:0] pll_coef;
  logic        [CarrPhaseW-1:0] filter_carr;
  logic        [ CodeFracW-1:0] filter_code;
  logic        [ CodeFracW-1:0] filter_code_next;
  logic        [          31:0] filter_freq;
  logic        [          31:0] filter_code_int;
  logic                         filter_run;
  logic                         send;

  assign t_filter_early = tag_at_q[StFilterRead-1];
  assign t_fresh        = tag_at_q[StFilterRead+1];
  assign t_write        = tag_at_q[StWrite];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_read_q <= 1'b0;
    end else begin
      filter_read_q <= dump_at_q[StFilterRead-1] && !e_ctl[t_filter_early].fresh;
    end
  end

  always_ff @(posedge clk) begin
    filter_read_addr_q <= e_channel[t_filter_early];
    filter_fresh_q     <= e_ctl[t_filter_early].fresh;
  end

  always_comb begin
    pll_coef = '0;
    if (dump_at_q[StPll]) begin
      pll_coef = snap(tag_at_q[StPll][SnapW-1:0]).pll_k1;
    end else if (dump_at_q[StPll+1]) begin
      pll_coef = snap(tag_at_q[StPll+1][SnapW-1:0]).pll_k2;
    end else if (dump_at_q[StPll+2]) begin
      pll_coef = snap(tag_at_q[StPll+2][SnapW-1:0]).pll_k3;
    end
  end

  // WRITE-BACK OPERANDS
  // The entry's fields are read from the tag arrays two and three clocks
  // before the write-back. The update is loaded a clock before the
  // write-back, from the code word as it leaves its adder, and offered in the
  // write-back clock.
  chan_t                          w_chan_q;
  logic          [  Channels-1:0] w_select_q;  // the same channel, one-hot, for the busy mask
  logic                           w_keep_q;  // no reseed of the channel since the issue
  logic                           w_live_q;
  logic                           w_run_q;
  logic                           w_active_q;  // hardware mode and not stopped
  svr_loop_ctl_t                  w_ctl_q;  // control state after this dump
  logic                           w_sum_bank_q;
  logic                           w_prev_bank_q;
  logic          [      GenW-1:0] w_gen_q;
  logic          [CarrPhaseW-1:0] w_carr_in_q;
  logic          [ CodeFracW-1:0] w_code_in_q;

  always_ff @(posedge clk) begin
    if (dump_at_q[StWrite-3]) begin
      w_gen_q     <= e_gen[tag_at_q[StWrite-3]];
      w_carr_in_q <= e_carr_in[tag_at_q[StWrite-3]];
      w_code_in_q <= e_code_in[tag_at_q[StWrite-3]];
    end
    if (dump_at_q[StWrite-2]) begin
      tag_t tag;
      tag = tag_at_q[StWrite-2];
      w_chan_q <= e_channel[tag];
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        w_select_q[channel] <= e_channel[tag] == ChanW'(channel);
      end
      w_live_q           <= e_live[tag];
      w_run_q            <= e_run[tag];
      w_active_q         <= e_ctl[tag].hardware && !e_ctl[tag].stopped;
      w_ctl_q            <= e_ctl[tag];
      w_ctl_q.dump_count <= e_ctl[tag].dump_count + 1'b1;
      w_ctl_q.sum_open   <= e_extend[tag] && !e_run[tag];
      w_ctl_q.sum_count  <= (e_extend[tag] && !e_run[tag]) ? e_epochs[tag] : '0;
      if (e_run[tag]) begin
        w_ctl_q.prev_valid <= 1'b1;
      end
      if (e_run[tag] && e_ctl[tag].hardware && !e_ctl[tag].stopped) begin
        w_ctl_q.fresh <= 1'b0;
      end
      w_sum_bank_q  <= !e_sum_bank[tag];
      w_prev_bank_q <= e_run[tag] ? !e_prev_bank[tag] : e_prev_bank[tag];
    end
  end

  always_comb begin
    w_state.ctl       = w_ctl_q;
    w_state.sum_bank  = w_sum_bank_q;
    w_state.prev_bank = w_prev_bank_q;
  end

  // One verdict per dump, taken when its data arrive. A live dump writes its
  // state unless a reseed of the channel was issued after it, because that
  // reseed comes later in service order. The check is registered a clock
  // ahead, so a reseed issued in that clock is counted as well. A reseed
  // issued in the write-back clock itself reaches the control RAM a clock
  // after the write-back and replaces it.
  always_ff @(posedge clk) begin
    if (dump_at_q[StWrite-1]) begin
      w_keep_q <= !e_seeded[tag_at_q[StWrite-1]] && !(issue_seed && issue_chan == w_chan_q);
    end
  end

  assign filter_run = w_run_q && w_active_q;
  assign send = dump_at_q[StWrite-1] && w_live_q && w_active_q;
  assign state_write = dump_at_q[StWrite] && w_live_q && w_keep_q;

  // CONTROL RAM
  svr_loop_ctl #(
      .Cfg     (Cfg),
      .reseed_t(reseed_t)
  ) u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_i          (state_read),
      .read_channel_i  (state_channel),
      .state_o         (state_now),
      .gen_o           (gen_now),
      .write_i         (state_write),
      .write_channel_i (w_chan_q),
      .write_state_i   (w_state),
      .seed_i          (issue_seed),
      .seed_channel_i  (issue_chan),
      .seed_data_i     (issue_data),
      .arrive_i        (reseed_valid_i && reseed_ready_o),
      .arrive_channel_i(seed_arrival),
      .arrive_gen_i    (reseed_i.gen)
  );

  svr_loop_filter #(
      .Cfg(Cfg)
  ) u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_i         (dump_at_q[StPll]),
      .angle_i         (angle),
      .fll_valid_i     (e_ctl[tag_at_q[StFll]].prev_valid),
      .dll_i           (dll_err),
      .pll_coef_i      (pll_coef),
      .fll_k1_i        (snap(tag_at_q[StFll][SnapW-1:0]).fll_k1),
      .fll_k2_i        (snap(tag_at_q[StFll][SnapW-1:0]).fll_k2),
      .dll_k1_i        (snap(tag_at_q[StDll][SnapW-1:0]).dll_k1),
      .dll_k2_i        (snap(tag_at_q[StDll][SnapW-1:0]).dll_k2),
      .aid_coef_i      (snap(tag_at_q[StAid][SnapW-1:0]).aid_k),
      .read_i          (filter_read_q),
      .read_addr_i     (filter_read_addr_q),
      .fresh_i         (filter_fresh_q),
      .carr_in_i       (e_carr_in[t_fresh]),
      .code_in_i       (e_code_in[t_fresh]),
      .write_i         (state_write && filter_run),
      .write_addr_i    (w_chan_q),
      .carr_word_o     (filter_carr),
      .code_word_next_o(filter_code_next),
      .code_word_o     (filter_code),
      .freq_o          (filter_freq),
      .code_int_o      (filter_code_int)
  );

  // UPDATE PORT
  // Every live dump of a channel in hardware mode that is not stopped sends
  // one update. Where the filters did not run it carries the words the dump
  // ran with.
  logic upd_valid_q;
  tag_t upd_tag_q;
  logic upd_wait_q;  // response still to come
  upd_req_t upd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
      upd_wait_q  <= 1'b0;
      upd_tag_q   <= '0;
      upd_q       <= '0;
    end else begin
      if (upd_valid_q && upd_ready_i) begin
        upd_valid_q <= 1'b0;
      end
      if (upd_rsp_valid_i) begin
        upd_wait_q <= 1'b0;
      end
      if (send) begin
        upd_valid_q    <= 1'b1;
        upd_wait_q     <= 1'b1;
        upd_tag_q      <= tag_at_q[StWrite-1];
        upd_q          <= '0;
        upd_q.channel  <= ChannelW'(w_chan_q);
        upd_q.gen      <= w_gen_q;
        upd_q.carr_inc <= filter_run ? filter_carr : w_carr_in_q;
        upd_q.code_inc <= filter_run ? filter_code_next : w_code_in_q;
      end
    end
  end

  assign upd_valid_o = upd_valid_q;
  assign upd_o       = upd_q;

  // BUSY MASK AND ENTRY RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        e_seeded[tag] <= 1'b0;
      end
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        if (dump_at_q[StWrite] && w_select_q[channel]) begin
          busy_q[channel] <= 1'b0;
        end
        if (issue_dump && issue_select[channel]) begin
          busy_q[channel] <= 1'b1;
        end
      end

      // A reseed marks the dump of its channel still in flight, if any. Tags
      // of finished dumps may be marked too, and are cleared at their reuse.
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (issue_seed && e_channel[tag] == issue_chan) begin
          e_seeded[tag] <= 1'b1;
        end
      end
      if (issue_dump) begin
        e_seeded[next_tag_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_dump) begin
      e_channel[next_tag_q] <= issue_chan;
      e_clear[next_tag_q]   <= issue_clear;
    end
    if (dump_at_q[StData]) begin
      e_ctl[t_data]       <= state_now.ctl;
      e_sum_bank[t_data]  <= state_now.sum_bank;
      e_prev_bank[t_data] <= state_now.prev_bank;
      e_gen[t_data]       <= dump_rd_data_i.gen;
      e_code_in[t_data]   <= dump_rd_data_i.code_inc;
      e_carr_in[t_data]   <= dump_rd_data_i.carr_inc;
      e_acc[t_data]       <= dump_rd_data_i.acc;
      e_live[t_data]      <= data_live;
    end
    if (dump_at_q[StLockIn]) begin
      logic [8:0] epochs;
      epochs = (e_ctl[t_lock].sum_open ? {1'b0, e_ctl[t_lock].sum_count} : 9'd0) + 9'd1;
      e_lock[t_lock]   <= lock_now;
      e_extend[t_lock] <= lock_extend;
      e_run[t_lock]    <= lock_run;
      e_epochs[t_lock] <= !lock_extend ? 8'd1 : epochs[8] ? 8'hFF : epochs[7:0];
    end
    if (dump_at_q[StCopy]) begin
      e_four[t_copy] <= coef_pick.ctrl.four_quadrant && e_lock[t_copy].sec_sync;
    end
    if (dump_at_q[StPll]) begin
      e_pll[tag_at_q[StPll]] <= angle;
    end
    if (dump_at_q[StFll]) begin
      e_fll[tag_at_q[StFll]] <= e_ctl[tag_at_q[StFll]].prev_valid ? angle : '0;
    end
    if (dump_at_q[StDll]) begin
      e_dll[tag_at_q[StDll]] <= dll_err;
    end
    if (dump_at_q[StWrite]) begin
      e_sent[t_write]       <= w_live_q && w_active_q;
      e_written[t_write]    <= 1'b0;
      e_upd_sample[t_write] <= '0;
    end
    if (upd_rsp_valid_i && upd_wait_q && upd_rsp_i.written) begin
      e_written[upd_tag_q]    <= 1'b1;
      e_upd_sample[upd_tag_q] <= upd_rsp_i.sample;
    end
  end

  // LOCK PORT
  svr_loop_lock_port #(
      .dump_t    (dump_t),
      .reseed_t  (reseed_t),
      .lock_in_t (lock_in_t),
      .lock_out_t(lock_out_t)
  ) u_lock_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .dump_i      (dump_at_q[StData]),
      .seed_i      (seed_at_q[StData]),
      .live_i      (data_live),
      .channel_i   (ChannelW'(e_channel[t_data])),
      .lock_set_i  (state_now.ctl.lock_set),
      .data_i      (dump_rd_data_i),
      .issue_data_i(issue_data),
      .lock_valid_o(lock_valid_o),
      .lock_o      (lock_o),
      .lock_valid_i(lock_valid_i),
      .lock_i      (lock_i),
      .result_o    (lock_now)
  );

  // RECORDS
  logic  [DroppedW-1:0] dropped;
  chan_t                rec_done_channel;

  svr_loop_recorder #(
      .Cfg        (Cfg),
      .dump_t     (dump_t),
      .rec_beat_t (rec_beat_t),
      .dump_info_t(dump_info_t)
  ) u_recorder (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_i       (issue_dump),
      .issue_tag_i   (next_tag_q),
      .dump_at_i     (dump_at_q),
      .tag_at_i      (tag_at_q),
      .dump_i        (dump_rd_data_i),
      .info_i        (dump_info_i),
      .set_i         (lock_set_use),
      .prompt_i_i    (prompt_i),
      .prompt_q_i    (prompt_q),
      .shift_i       (norm_shift),
      .filter_i      (filter_run),
      .carr_word_i   (filter_carr),
      .code_word_i   (filter_code),
      .freq_i        (filter_freq),
      .code_int_i    (filter_code_int),
      .e_channel_i   (e_channel),
      .e_ctl_i       (e_ctl),
      .e_gen_i       (e_gen),
      .e_code_in_i   (e_code_in),
      .e_carr_in_i   (e_carr_in),
      .e_acc_i       (e_acc),
      .e_live_i      (e_live),
      .e_lock_i      (e_lock),
      .e_extend_i    (e_extend),
      .e_four_i      (e_four),
      .e_epochs_i    (e_epochs),
      .e_pll_i       (e_pll),
      .e_fll_i       (e_fll),
      .e_dll_i       (e_dll),
      .e_written_i   (e_written),
      .e_upd_sample_i(e_upd_sample),
      .rec_valid_o   (rec_valid_o),
      .rec_ready_i   (rec_ready_i),
      .rec_beat_o    (rec_beat_o),
      .rec_drop_o    (rec_drop_o),
      .dropped_o     (dropped),
      .done_channel_o(rec_done_channel)
  );

  // REGISTERS AND VIEW
  // The view takes the words of the update, still held in the update
  // register, and the discriminators read a clock ahead.
  logic                   view_write;
  logic  [ViewGroups-1:0] view_mask;
  logic  [     ViewW-1:0] view_data;
  logic                   view_written_q;
  logic  [   SampleW-1:0] view_sample_q;
  logic  [    3*ErrW-1:0] view_disc_q;
  logic                   view_live_q;
  chan_t                  view_channel_q;

  always_ff @(posedge clk) begin
    if (dump_at_q[StView-1]) begin
      view_disc_q <= {
        e_dll[tag_at_q[StView-1]], e_fll[tag_at_q[StView-1]], e_pll[tag_at_q[StView-1]]
      };
    end
    if (dump_at_q[StWrite]) begin
      view_written_q <= 1'b0;
      view_live_q    <= w_live_q;
      view_channel_q <= w_chan_q;
    end
    if (upd_rsp_valid_i && upd_wait_q) begin
      view_written_q <= upd_rsp_i.written;
      view_sample_q  <= upd_rsp_i.sample;
    end
  end

  assign view_write = dump_at_q[StView] && view_live_q;
  assign view_mask  = {{3{1'b1}}, {7{view_written_q}}};
  assign view_data  = {view_disc_q, view_sample_q, upd_q.code_inc, upd_q.carr_inc};

  svr_loop_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_ready_i(reg_rsp_ready_i),
      .reg_rsp_o      (reg_rsp_o),
      .coef_o         (coef),
      .state_free_i   (!dump_at_q[1]),
      .state_read_o   (reg_state_read),
      .state_channel_o(reg_state_channel),
      .ctl_i          (state_now.ctl),
      .gen_i          (gen_now),
      .dropped_i      (dropped),
      .view_write_i   (view_write),
      .view_channel_i (view_channel_q),
      .view_mask_i    (view_mask),
      .view_data_i    (view_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  localparam int unsigned LoneBound = 64;
  localparam int unsigned BurstBound = 512;
  localparam int unsigned PendW = $clog2(ReseedSlots + 1);

  longint unsigned cycle_q;
  logic [PendW-1:0] pending_q[Channels];  // reseeds of the channel waiting in the queue
  longint unsigned dump_time_q[Channels];
  logic dump_alone_q[Channels];
  int in_flight_q[Channels];  // dumps seen and not yet recorded

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        pending_q[channel]    <= '0;
        in_flight_q[channel]  <= 0;
        dump_alone_q[channel] <= 1'b0;
        dump_time_q[channel]  <= 0;
      end
    end else begin
      logic ahead;
      cycle_q <= cycle_q + 1;
      ahead = !queue_empty;
      for (int unsigned engine = 0; engine < Engines; engine++) begin
        logic [ChanW-1:0] channel;
        channel = ChanW'(SlotsPerSample * engine + 32'(event_i[engine].slot));
        if (event_i[engine].dump) begin
          dump_time_q[channel]  <= cycle_q;
          dump_alone_q[channel] <= !ahead && !busy_q[channel] && pending_q[channel] == '0;
          ahead = 1'b1;
        end
      end
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        logic arrive;
        logic leave;
        arrive = reseed_valid_i && reseed_ready_o && seed_arrival == ChanW'(channel);
        leave  = issue_seed && issue_chan == ChanW'(channel);
        pending_q[channel] <= pending_q[channel] + PendW'(arrive) - PendW'(leave);
      end
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        int change;
        change = 0;
        for (int unsigned engine = 0; engine < Engines; engine++) begin
          if (event_i[engine].dump &&
              SlotsPerSample * engine + 32'(event_i[engine].slot) == channel) begin
            change = change + 1;
          end
        end
        if (dump_at_q[StLast] && 32'(rec_done_channel) == channel) begin
          change = change - 1;
        end
        in_flight_q[channel] <= in_flight_q[channel] + change;
      end
    end
  end

  a_update_lone_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_valid_o && upd_ready_i && dump_alone_q[ChanW'(upd_o.channel)] |->
      cycle_q - dump_time_q[ChanW'(upd_o.channel)] <= 64'(LoneBound))
  else $error("update of a lone dump later than %0d clocks", LoneBound);

  a_update_burst_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_valid_o && upd_ready_i |-> cycle_q - dump_time_q[ChanW'(upd_o.channel)] <= 64'(BurstBound))
  else $error("update later than %0d clocks after its dump", BurstBound);

  a_one_dump_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_at_q[StLast] |-> in_flight_q[rec_done_channel] >= 1)
  else $error("record without a dump");

  a_update_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> !upd_valid_q || upd_ready_i)
  else $error("loop update overwritten before svr_corr took it");

  a_update_taken_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_o |-> ##[0:2] upd_ready_i)
  else $error("loop update not taken within a sample period");

  a_update_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_at_q[StRecord] && e_sent[tag_at_q[StRecord]] |-> !upd_wait_q)
  else $error("update response missing when the record was formed");

  a_lock_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_at_q[StLockIn] |-> lock_valid_i && lock_i.channel == ChannelW'(e_channel[tag_at_q[StLockIn]]))
  else $error("lock result missing or for another channel");

  a_lock_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_valid_i |-> dump_at_q[StLockIn] || seed_at_q[StLockIn])
  else $error("lock result without a dump");

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue_seed |-> pending_q[issue_chan] != '0)
  else $error("reseed issued that never arrived");

  a_upd_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_rsp_valid_i |-> upd_wait_q && upd_rsp_i.channel == ChannelW'(e_channel[upd_tag_q]))
  else $error("update response without an update of that channel");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
