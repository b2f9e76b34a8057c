// Unit testbench of svr_acq with the real svr_fft, driven by a plan file.
module svr_acq_tb;
  import svr_pkg::*;

  parameter int unsigned Log2Max = 13;

  localparam svr_cfg_t Cfg = '{
      Engines: 1,
      Bands: 1,
      FftLog2Max: Log2Max,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam longint unsigned TimeoutClocks = 64'd40_000_000;

  // CLOCK, RESET AND TIME
  logic      clk;
  logic      rst_n;
  svr_time_t time_now;
  longint    cycle;

  /* verilator lint_off SYNCASYNCNET */  // the log and the stand-ins also sample rst_n as a plain enable
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now <= '0;
    end else begin
      time_now.slot <= (time_now.slot == 2'd2) ? 2'd0 : time_now.slot + 1'b1;
      if (time_now.slot == 2'd2) begin
        time_now.sample <= time_now.sample + 1'b1;
      end
    end
  end

  /* verilator lint_on SYNCASYNCNET */

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DEVICE UNDER TEST
  logic             reg_req_valid;
  logic             reg_req_ready;
  svr_reg_req_t     reg_req;
  logic             reg_rsp_valid;
  logic             reg_rsp_ready;
  svr_reg_rsp_t     reg_rsp;
  logic             cap_valid;
  logic             cap_ready;
  svr_cap_req_t     cap_req;
  logic             cap_done;
  svr_cap_rsp_t     cap_rsp;
  logic             play_valid;
  logic             play_ready;
  svr_play_req_t    play_req;
  logic             beat_valid;
  logic             beat_ready;
  svr_play_beat_t   beat;
  logic             fft_in_valid;
  logic             fft_in_ready;
  svr_fft_in_t      fft_in;
  logic             fft_out_valid;
  svr_fft_out_t     fft_out;
  logic             rep_req_valid;
  logic             rep_req_ready;
  svr_replica_req_t rep_req;
  logic             rep_valid;
  logic             rep_ready;
  svr_replica_rsp_t rep;
  logic             start_valid;
  logic             start_ready;
  svr_start_req_t   start_req;
  logic             start_rsp_valid;
  svr_start_rsp_t   start_rsp;
  logic             rec_valid;
  logic             rec_ready;
  svr_rec_beat_t    rec_beat;
  logic             done;
  logic             refused;

  svr_acq #(
      .Cfg(Cfg)
  ) u_acq (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .reg_req_valid_i  (reg_req_valid),
      .reg_req_ready_o  (reg_req_ready),
      .reg_req_i        (reg_req),
      .reg_rsp_valid_o  (reg_rsp_valid),
      .reg_rsp_ready_i  (reg_rsp_ready),
      .reg_rsp_o        (reg_rsp),
      .cap_valid_o      (cap_valid),
      .cap_ready_i      (cap_ready),
      .cap_o            (cap_req),
      .cap_done_i       (cap_done),
      .cap_i            (cap_rsp),
      .play_valid_o     (play_valid),
      .play_ready_i     (play_ready),
      .play_o           (play_req),
      .beat_valid_i     (beat_valid),
      .beat_ready_o     (beat_ready),
      .beat_i           (beat),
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
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_beat_o       (rec_beat),
      .done_o           (done),
      .refused_o        (refused)
  );

  svr_fft #(
      .Cfg(Cfg)
  ) u_fft (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (fft_in_valid),
      .in_ready_o (fft_in_ready),
      .in_i       (fft_in),
      .out_valid_o(fft_out_valid),
      .out_o      (fft_out)
  );

  svr_acq_rsmp_stub #(
      .Samples(1 << (Log2Max + 1))
  ) u_rsmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_i      (time_now),
      .cap_valid_i (cap_valid),
      .cap_ready_o (cap_ready),
      .cap_i       (cap_req),
      .cap_done_o  (cap_done),
      .cap_o       (cap_rsp),
      .play_valid_i(play_valid),
      .play_ready_o(play_ready),
      .play_i      (play_req),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_o      (beat)
  );

  svr_acq_code_stub u_code (
      .clk            (clk),
      .rst_n          (rst_n),
      .rep_req_valid_i(rep_req_valid),
      .rep_req_ready_o(rep_req_ready),
      .rep_req_i      (rep_req),
      .rep_valid_o    (rep_valid),
      .rep_ready_i    (rep_ready),
      .rep_o          (rep)
  );

  svr_acq_ctx_stub u_ctx (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .start_valid_i    (start_valid),
      .start_ready_o    (start_ready),
      .start_i          (start_req),
      .start_rsp_valid_o(start_rsp_valid),
      .start_rsp_o      (start_rsp)
  );

  // RECORD SINK
  int stall_percent;

  initial stall_percent = 0;

  always @(posedge clk) begin
    rec_ready <= rst_n && $urandom_range(99) >= stall_percent;
  end

  // LOG
  int          log_file;
  int          surface_file;
  logic [31:0] rec_words                                                           [16];
  int          rec_beats;
  int          records_seen;
  logic        surface_on;
  int          frame_taken;  // samples of the current transform frame taken so far

  initial begin
    rec_beats    = 0;
    records_seen = 0;
    surface_on   = 1'b1;
    frame_taken  = 0;
  end

  // Record beats are collected by a task of their own, away from the clocked log.
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && rec_valid && rec_ready) begin
        for (int word = 0; word < 4; word++) begin
          rec_words[4*rec_beats+word] = rec_beat.data[32*word+:32];
        end
        if (rec_beat.last != (rec_beats == 3)) begin
          $fatal(1, "record last flag on beat %0d", rec_beats);
        end
        rec_beats++;
        if (rec_beats == 4) begin
          $fwrite(log_file, "rec %0d", cycle);
          for (int word = 0; word < 16; word++) begin
            $fwrite(log_file, " %08x", rec_words[word]);
          end
          $fwrite(log_file, "\n");
          rec_beats = 0;
          records_seen++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cap_valid && cap_ready) begin
      $fwrite(log_file, "capreq %0d %0d %0d %0d %0d\n", cycle, cap_req.band, cap_req.rate,
              cap_req.ratio, cap_req.count);
    end
    if (rst_n && cap_done) begin
      $fwrite(log_file, "capdone %0d %0d %0d\n", cycle, cap_rsp.t_cap, cap_rsp.t_cap_frac);
    end
    if (rst_n && play_valid && play_ready) begin
      $fwrite(log_file, "play %0d %0d %0d %0d\n", cycle, play_req.start, play_req.count,
              play_req.offset_inc);
    end
    if (rst_n && fft_in_valid && fft_in_ready && fft_in.first) begin
      $fwrite(log_file, "frame %0d %0d %0d %0d\n", cycle, fft_in.inverse, fft_in.log2_size,
              fft_in.scale);
    end
    // A frame enters the transform the clock before its second sample is
    // taken, which is later than its first sample when it changes the mode.
    if (rst_n && fft_in_valid && fft_in_ready) begin
      frame_taken <= fft_in.first ? 1 : frame_taken + 1;
      if (!fft_in.first && frame_taken == 1) begin
        $fwrite(log_file, "entry %0d %0d\n", cycle - 1, fft_in.inverse);
      end
    end
    if (rst_n && start_valid && start_ready) begin
      $fwrite(log_file, "start %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
              start_req.channel, start_req.start_sample, start_req.start_chip, start_req.start_frac,
              start_req.words.carr_inc, start_req.words.code_inc, start_req.words.code_slot,
              start_req.words.modulation, start_req.words.band, start_req.loops.hardware,
              start_req.loops.coef_set, start_req.loops.lock_set, start_req.words.offsets);
    end
    if (rst_n && start_rsp_valid) begin
      $fwrite(log_file, "answer %0d %0d %0d %0d\n", cycle, start_rsp.accepted, start_rsp.gen,
              start_rsp.now);
    end
    if (rst_n && done) begin
      $fwrite(log_file, "done %0d\n", cycle);
    end
    if (rst_n && refused) begin
      $fwrite(log_file, "refused %0d\n", cycle);
    end
    if (rst_n && surface_on && u_acq.val_valid) begin
      $fwrite(surface_file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", u_acq.search.tag,
              u_acq.val_tag.kind, u_acq.val_tag.last_block, int'($signed(u_acq.val_tag.dopp)),
              u_acq.val_tag.pass, u_acq.val_tag.five, u_acq.val_lag, u_acq.val);
    end
  end

  // REGISTER ACCESS
  task automatic reg_access(input logic write, input logic [19:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req       = '{write: write, addr: addr, wdata: data, strb: 4'hF};
    do @(posedge clk); while (!reg_req_ready);
    @(negedge clk);
    reg_req_valid = 1'b0;
    reg_rsp_ready = 1'b1;
    do @(posedge clk); while (!reg_rsp_valid);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    reg_rsp_ready = 1'b0;
  endtask

  // PLAN
  initial begin
    string         plan_path;
    string         out_path;
    string         command;
    string         path;
    int            plan;
    logic   [19:0] addr;
    logic   [31:0] data;
    logic   [31:0] rdata;
    logic          error;
    int            value;
    longint        deadline;

    reg_req_valid = 1'b0;
    reg_req_ready = 1'b0;
    reg_rsp_ready = 1'b0;
    reg_req       = '0;
    rst_n         = 1'b0;
    if (!$value$plusargs("plan=%s", plan_path)) begin
      $fatal(1, "no +plan file");
    end
    if (!$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "no +out prefix");
    end
    plan         = $fopen(plan_path, "r");
    log_file     = $fopen({out_path, ".log"}, "w");
    surface_file = $fopen({out_path, ".surface"}, "w");
    if (plan == 0 || log_file == 0 || surface_file == 0) begin
      $fatal(1, "cannot open the plan or the outputs");
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        plan, "%s", command
    ) == 1) begin
      if (command == "capture") begin
        void'($fscanf(plan, "%s", path));
        u_rsmp.load(path);
      end else if (command == "chips") begin
        void'($fscanf(plan, "%s", path));
        u_code.load(path);
      end else if (command == "capclk") begin
        void'($fscanf(plan, "%d", value));
        u_rsmp.clocks_per_sample = value;
      end else if (command == "tfrac") begin
        void'($fscanf(plan, "%d", value));
        u_rsmp.frac_word = 16'(value);
      end else if (command == "pause") begin
        void'($fscanf(plan, "%d", value));
        u_rsmp.pause_at = value;
      end else if (command == "late") begin
        void'($fscanf(plan, "%d", value));
        u_ctx.late_left = value;
      end else if (command == "stall") begin
        void'($fscanf(plan, "%d", value));
        stall_percent = value;
      end else if (command == "surface") begin
        void'($fscanf(plan, "%d", value));
        surface_on = value != 0;
      end else if (command == "write") begin
        void'($fscanf(plan, "%h %h", addr, data));
        reg_access(1'b1, addr, data, rdata, error);
        $fwrite(log_file, "wr %0d %05x %08x %0d\n", cycle, addr, data, error);
      end else if (command == "read") begin
        void'($fscanf(plan, "%h", addr));
        reg_access(1'b0, addr, '0, rdata, error);
        $fwrite(log_file, "rd %0d %05x %08x %0d\n", cycle, addr, rdata, error);
      end else if (command == "records") begin
        void'($fscanf(plan, "%d", value));
        deadline = cycle + longint'(TimeoutClocks);
        while (records_seen < value && cycle < deadline) begin
          @(posedge clk);
        end
        if (records_seen < value) begin
          $fwrite(log_file, "timeout %0d\n", cycle);
          $fatal(1, "timed out waiting for record %0d", value);
        end
      end else if (command == "wait") begin
        void'($fscanf(plan, "%d", value));
        repeat (value) @(posedge clk);
      end else if (command == "reset") begin
        @(negedge clk);
        rst_n = 1'b0;
        rec_beats = 0;
        records_seen = 0;
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        $fwrite(log_file, "reset %0d\n", cycle);
        $fwrite(surface_file, "-1 -1 -1 -1 -1 -1 -1 -1\n");
      end else if (command == "end") begin
        break;
      end else begin
        $fatal(1, "unknown plan command %s", command);
      end
    end
    repeat (10) @(posedge clk);
    $fwrite(log_file, "end %0d\n", cycle);
    $fclose(log_file);
    $fclose(surface_file);
    $finish;
  end

endmodule
