// Unit testbench of svr_rsmp, driven by a command file and logging every stored word and played sample.
module svr_rsmp_tb;
  import svr_pkg::*;

  parameter int unsigned Bands = 2;
  parameter int unsigned Log2Max = 13;

  localparam svr_cfg_t Cfg = '{
      Engines: 1,
      Bands: Bands,
      FftLog2Max: Log2Max,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };
  localparam int unsigned Words = 1 << (Log2Max - 1);
  localparam longint Timeout = 4_000_000;  // clocks per wait

  // CLOCK, RESET AND TIME
  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  svr_time_t time_now;
  longint    clocks = 0;
  longint    base_sample = 0;
  longint    input_samples = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (!rst_n) begin
      time_now.sample <= SampleW'(base_sample);
      time_now.slot   <= '0;
      time_now.tic    <= 1'b0;
    end else if (time_now.slot == SlotW'(SlotsPerSample - 1)) begin
      time_now.sample <= time_now.sample + 1'b1;
      time_now.slot   <= '0;
    end else begin
      time_now.slot <= time_now.slot + 1'b1;
    end
  end

  // INPUT SAMPLES
  // One line per sample, one byte per band: blank in bit 6, I in 5:3, Q in 2:0.
  byte      samples         [Bands] [];
  svr_smp_t smp             [Bands];
  longint   index_now;
  bit       past_end = 1'b0;

  assign index_now = longint'(time_now.sample) - base_sample;

  always_comb begin
    for (int band = 0; band < Bands; band++) begin
      smp[band] = '{blank: 1'b1, i: '0, q: '0};
      if (index_now >= 0 && index_now < input_samples) begin
        smp[band] = svr_smp_t'(samples[band][index_now]);
      end
    end
  end

  // DUT
  logic           cap_valid = 1'b0;
  logic           cap_ready;
  svr_cap_req_t   cap_req = '0;
  logic           cap_done;
  svr_cap_rsp_t   cap_rsp;
  logic           play_valid = 1'b0;
  logic           play_ready;
  svr_play_req_t  play_req = '0;
  logic           beat_valid;
  logic           beat_ready = 1'b0;
  svr_play_beat_t beat;

  svr_rsmp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_i      (time_now),
      .smp_i       (smp),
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

  // LOG
  int log_file;
  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR %s", text);
    $fdisplay(log_file, "error %s", text);
  endfunction

  // BEAT CONSUMER
  // Groups are the sets of requests offered back to back. A clock with
  // ready high and no beat between the first and the last beat of a group
  // is a bubble.
  int     ready_percent = 100;
  int     group_beats          [$];  // beats still expected, per open group
  int     group_index = 0;
  int     group_bubbles = 0;
  bit     group_started = 1'b0;
  longint done_count = 0;
  int     beat_re;
  int     beat_im;

  always @(posedge clk) begin
    if (rst_n && group_beats.size() != 0) begin
      if (beat_valid && beat_ready) begin
        beat_re = int'($signed(beat.re));
        beat_im = int'($signed(beat.im));
        $fdisplay(log_file, "beat %0d %0d %0d %0d %0d", group_index, beat_re, beat_im, beat.last,
                  clocks);
        group_started = 1'b1;
        group_beats[0]--;
        if (group_beats[0] == 0) begin
          $fdisplay(log_file, "group %0d bubbles %0d", group_index, group_bubbles);
          void'(group_beats.pop_front());
          group_index++;
          group_bubbles = 0;
          group_started = 1'b0;
        end
      end else if (group_started && beat_ready && !beat_valid) begin
        group_bubbles++;
      end
    end else if (rst_n && beat_valid && beat_ready) begin
      fail($sformatf("beat outside any request at clock %0d", clocks));
    end
    beat_ready <= ($urandom_range(99) < 32'(ready_percent));
    if (cap_done) begin
      done_count++;
    end
  end

  // COMMANDS
  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic capture(int band, int rate, longint ratio, int count, int delay);
    longint accept_sample;
    int     accept_slot;
    longint accept_clock;
    longint waited;
    longint done_before;
    wait_clocks(delay);
    cap_valid <= 1'b1;
    cap_req   <= '{band: BandW'(band), rate: 2'(rate), ratio: 32'(ratio), count: CapIndexW'(count)};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > Timeout) begin
        $fatal(1, "capture request never taken");
      end
    end while (!(cap_valid && cap_ready));
    accept_sample = longint'(time_now.sample);
    accept_slot   = int'(time_now.slot);
    accept_clock  = clocks;
    cap_valid <= 1'b0;
    done_before = done_count;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > Timeout) begin
        $fatal(1, "capture never done");
      end
    end while (!cap_done);
    $fdisplay(log_file, "capture %0d %0d %0d %0d %0d %0d %0d %0d %0d", band, rate, ratio, count,
              accept_sample, accept_slot, cap_rsp.t_cap, cap_rsp.t_cap_frac, clocks - accept_clock);
    @(posedge clk);
    if (cap_done) begin
      fail("capture done held for two clocks");
    end
    if (done_count != done_before + 1) begin
      fail("capture done pulsed more than once");
    end
    for (int word = 0; word < (count + 3) / 4 && word < int'(Words); word++) begin
      $fdisplay(log_file, "word %0d %08h", word, u_dut.u_buffer.g_flop.memory[word]);
    end
  endtask

  task automatic play(svr_play_req_t requests[$], int percent);
    int     total = 0;
    longint waited;
    foreach (requests[index]) begin
      total += int'(requests[index].count);
    end
    if (total != 0) begin
      group_beats.push_back(total);
    end
    ready_percent = percent;
    $fdisplay(log_file, "play %0d %0d", percent, requests.size());
    foreach (requests[index]) begin
      play_valid <= 1'b1;
      play_req   <= requests[index];
      $fdisplay(log_file, "request %0d %0d %0d", requests[index].start, requests[index].count,
                requests[index].offset_inc);
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > Timeout) begin
          $fatal(1, "play request never taken");
        end
      end while (!(play_valid && play_ready));
      $fdisplay(log_file, "taken %0d", clocks);
    end
    play_valid <= 1'b0;
  endtask

  task automatic drain();
    longint waited = 0;
    while (group_beats.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > Timeout) begin
        $fatal(1, "playback never finished");
      end
    end
    ready_percent = 100;
  endtask

  // Capture and playback must not both be offered as ready
  always @(posedge clk) begin
    if (rst_n && cap_ready && u_dut.play_busy) begin
      fail("capture ready while playback holds a request");
    end
    if (rst_n && !past_end && index_now >= input_samples && !u_dut.cap_idle) begin
      past_end = 1'b1;
      fail("a capture ran past the end of the input file");
    end
  end

  // SCRIPT
  initial begin
    string         input_path;
    string         command_path;
    string         log_path;
    int            file;
    int            seed;
    svr_play_req_t requests     [$];

    if (!$value$plusargs(
            "input=%s", input_path
        ) || !$value$plusargs(
            "commands=%s", command_path
        ) || !$value$plusargs(
            "log=%s", log_path
        )) begin
      $fatal(1, "need +input, +commands and +log");
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    log_file = $fopen(log_path, "w");

    file = $fopen(command_path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", command_path);
    end
    if ($fscanf(file, "samples %d %d\n", input_samples, base_sample) != 2) begin
      $fatal(1, "command file lacks its samples line");
    end
    begin
      int in_file;
      in_file = $fopen(input_path, "r");
      if (in_file == 0) begin
        $fatal(1, "cannot open %s", input_path);
      end
      for (int band = 0; band < Bands; band++) begin
        samples[band] = new[int'(input_samples)];
      end
      for (longint index = 0; index < input_samples; index++) begin
        for (int band = 0; band < Bands; band++) begin
          int value;
          if ($fscanf(in_file, "%h", value) != 1) begin
            $fatal(1, "input file ends at sample %0d", index);
          end
          samples[band][index] = byte'(value);
        end
      end
      $fclose(in_file);
    end

    wait_clocks(3);
    rst_n <= 1'b1;
    @(posedge clk);
    if (cap_ready || play_ready) begin
      fail("ready in the first clock after reset");
    end
    wait_clocks(2);

    forever begin
      string command;
      if ($fscanf(file, "%s", command) != 1) begin
        $fatal(1, "command file ends without end");
      end
      if (command == "end") begin
        break;
      end else if (command == "capture") begin
        int     band;
        int     rate;
        longint ratio;
        int     count;
        int     delay;
        void'($fscanf(file, "%d %d %d %d %d", band, rate, ratio, count, delay));
        capture(band, rate, ratio, count, delay);
      end else if (command == "play") begin
        int percent;
        int request_count;
        void'($fscanf(file, "%d %d", percent, request_count));
        requests.delete();
        for (int index = 0; index < request_count; index++) begin
          longint start;
          longint count;
          longint inc;
          void'($fscanf(file, "%d %d %d", start, count, inc));
          requests.push_back('{start: CapIndexW'(start), count: CapIndexW'(count),
                             offset_inc: 32'(inc)});
        end
        play(requests, percent);
      end else if (command == "drain") begin
        drain();
      end else if (command == "idle") begin
        int count;
        void'($fscanf(file, "%d", count));
        wait_clocks(count);
      end else begin
        $fatal(1, "unknown command %s", command);
      end
    end
    $fclose(file);
    drain();
    wait_clocks(20);
    $fdisplay(log_file, "end %0d", errors);
    $fclose(log_file);
    if (errors == 0) begin
      $display("SIM DONE %0d clocks", clocks);
    end else begin
      $display("SIM FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
