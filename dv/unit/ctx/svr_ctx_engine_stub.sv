// Behavioral correlator engines for the context unit testbench.
module svr_ctx_engine_stub #(
    parameter int unsigned Engines = 16,
    parameter int unsigned MaxLatency = 8,  // clocks from a channel's slot to its event
    parameter int unsigned Guard = 8,  // samples from an arm to the earliest commit epoch
    localparam int unsigned Channels = svr_pkg::SlotsPerSample * Engines
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  svr_pkg::svr_time_t             time_i,
    input  logic                           corr_valid_i,
    output logic                           corr_ready_o,
    input  svr_pkg::svr_chcmd_t            corr_cmd_i,
    input  logic                           code_valid_i,
    output logic                           code_ready_o,
    input  svr_pkg::svr_chcmd_t            code_cmd_i,
    output svr_pkg::svr_eng_event_t        event_o          [ Engines],
    input  logic                           snap_rd_valid_i,
    input  logic                    [ 5:0] snap_rd_channel_i,
    output svr_pkg::svr_snapshot_t         snap_rd_data_o,
    input  logic                    [15:0] stage_moduli_i   [Channels],
    input  logic                           hold_i,                       // engines take no command
    output logic                           dump_rd_valid_o,
    output logic                    [ 5:0] dump_rd_channel_o,
    input  svr_pkg::svr_dump_info_t        dump_info_i,
    input  logic                           stale_write_i
);

  import svr_pkg::*;

  // Engine truth and the context values the specification implies
  typedef struct {
    bit           running;
    bit           start_pending;
    longint       start_sample;
    int           start_chip;
    bit           first_pending;
    int           period;
    int           phase;
    int unsigned  carr_inc;
    int unsigned  code_inc;
    int unsigned  carr_phase;
    int unsigned  carr_cycles;
    byte unsigned gen;
    bit           commit_armed;
    longint       arm_sample;
    byte unsigned arm_gen;
    int           arm_period;
    int unsigned  arm_carr;
    int unsigned  arm_rate;
    bit [7:0]     primary;
    bit [7:0]     secondary;
    bit [15:0]    moduli;
    bit [15:0]    pending_moduli;
    int           first_epochs;
    int           commits;
    bit           hold_full;      // the holding register waits for its read
    longint       read_at;        // clock of that read
    longint       dump_cycle;     // clock the dump was made
    longint       event_cycle;    // clock its event reaches the context unit
    longint       prev_event_cycle;
    bit [15:0]    dump_epoch;
    bit           overrun;        // FLAGS[0] expected
    bit           saturated;      // FLAGS[1] expected
    longint       start_cycle;    // clock of the last start command
    longint       read_cycle;     // clock before the last read became visible
  } chan_t;

  // A dump info answer due two clocks after its read
  typedef struct {
    bit         valid;
    int         channel;
    longint     dump_cycle;
    longint     event_cycle;
    longint     prev_event_cycle;
    bit [15:0]  epoch;
  } info_check_t;

  chan_t                 chan          [Channels];
  svr_snapshot_t         snapshot      [Channels];
  bit             [15:0] tic_epoch     [Channels];
  int unsigned           tic_carr      [Channels];
  int unsigned           tic_rate      [Channels];
  longint                cycle = 0;
  int                    read_delay_max = 40;  // clocks a dump may wait for its read
  bit                    make_faults = 1'b0;  // saturate now and then
  bit                    prompt = 1'b0;  // take every command in its slot clock, as svr_corr does
  int                    overruns = 0;
  int                    dumps = 0;
  int                    info_checks = 0;
  int                    quick_dumps = 0;  // dumps made while the read before was answered
  int                    stale_channel = -1;  // channel of the host write in progress
  longint                start_open    [Channels];  // clock a start request of the channel began
  bit                    counts_synced [Channels];  // a sync moved the counts since the start
  longint                stale_cycles  [Channels][$];
  info_check_t           info_pipe     [3];
  logic                  read_valid_d;
  logic           [ 5:0] read_channel_d;
  svr_eng_event_t        pipe          [ Engines] [MaxLatency];
  int unsigned           latency = 5;
  svr_chcmd_t            code_queue    [       $];
  svr_chcmd_t            engine_queue  [       $];  // starts and stops the engine took, in order
  svr_chcmd_t            code_pend     [Channels];  // start or arm the code unit holds pending
  bit                    code_pend_valid[Channels];
  int                    code_checks = 0;
  int                    errors = 0;
  int                    commands = 0;
  logic                  accept_q;
  logic                  code_accept_q;
  logic           [ 5:0] read_channel_q[       2];
  logic                  read_valid_q  [       2];

  function automatic int period_of(int unsigned code_inc);
    return (code_inc[15:0] < 16) ? 16 : int'(code_inc[15:0]);
  endfunction

  function automatic bit [15:0] advance(bit [15:0] count, bit [15:0] modulus);
    int primary = count[7:0] + 1;
    int secondary = count[15:8];
    int primary_limit = (modulus[7:0] == 0) ? 256 : modulus[7:0];
    int secondary_limit = (modulus[15:8] == 0) ? 256 : modulus[15:8];
    if (primary >= primary_limit) begin
      primary   = 0;
      secondary = (secondary + 1 >= secondary_limit) ? 0 : secondary + 1;
    end
    return {8'(secondary), 8'(primary)};
  endfunction

  // HANDSHAKES
  assign corr_ready_o = rst_n && corr_valid_i && (accept_q || prompt) && !hold_i &&
                        32'(corr_cmd_i.channel) % SlotsPerSample == 32'(time_i.slot);
  assign code_ready_o = rst_n && code_valid_i && code_accept_q;

  always @(posedge clk) begin
    accept_q      <= ($urandom % 4) != 0;
    code_accept_q <= ($urandom % 3) != 0;
  end

  // COMMANDS
  // The engine applies a command after the sample of its slot clock, so the
  // commands are taken at the end of the sample step below.
  always @(posedge clk) begin
    if (rst_n && code_valid_i && code_ready_o) begin
      if (!(code_cmd_i.op inside {CmdStart, CmdArm, CmdStop})) begin
        $display("ERROR stub: code unit got command %s", code_cmd_i.op.name());
        errors++;
      end
      if (code_cmd_i.op inside {CmdStart, CmdStop}) begin
        if (engine_queue.size() == 0 || engine_queue[0] != code_cmd_i) begin
          $display("ERROR stub: code unit got %s for channel %0d before the engine",
                   code_cmd_i.op.name(), int'(code_cmd_i.channel));
          errors++;
        end else begin
          void'(engine_queue.pop_front());
        end
      end else begin
        code_queue.push_back(code_cmd_i);
      end
      code_pend[code_cmd_i.channel] = code_cmd_i;
      code_pend_valid[code_cmd_i.channel] = code_cmd_i.op != CmdStop;
    end
  end

  task automatic take_command();
    if (corr_valid_i && corr_ready_o) begin
      automatic int c = int'(corr_cmd_i.channel);
      commands++;
      if (corr_cmd_i.op inside {CmdStart, CmdStop}) begin
        engine_queue.push_back(corr_cmd_i);
      end else if (corr_cmd_i.op == CmdArm) begin
        if (code_queue.size() == 0 || code_queue[0] != corr_cmd_i) begin
          $display("ERROR stub: engine got %s for channel %0d before the code unit",
                   corr_cmd_i.op.name(), c);
          errors++;
        end else begin
          void'(code_queue.pop_front());
        end
      end
      unique case (corr_cmd_i.op)
        CmdStart: begin
          chan[c].running        = 1'b0;
          chan[c].start_pending  = 1'b1;
          chan[c].start_sample   = longint'(corr_cmd_i.start_sample);
          chan[c].start_chip     = int'(corr_cmd_i.start_chip);
          chan[c].period         = period_of(corr_cmd_i.words.code_inc);
          chan[c].carr_inc       = corr_cmd_i.words.carr_inc;
          chan[c].gen            = corr_cmd_i.gen;
          chan[c].commit_armed   = 1'b0;
          chan[c].primary        = '0;
          chan[c].secondary      = '0;
          chan[c].pending_moduli = stage_moduli_i[c];
          chan[c].code_inc       = corr_cmd_i.words.code_inc;
          chan[c].start_cycle    = cycle;
          counts_synced[c]       = 1'b0;
          if (longint'(corr_cmd_i.start_sample) <= longint'(time_i.sample)) begin
            $display("ERROR stub: start for channel %0d arrived after its start sample", c);
            errors++;
          end
        end
        CmdArm: begin
          chan[c].commit_armed   = 1'b1;
          chan[c].arm_sample     = longint'(time_i.sample);
          chan[c].arm_gen        = corr_cmd_i.gen;
          chan[c].arm_period     = period_of(corr_cmd_i.words.code_inc);
          chan[c].arm_carr       = corr_cmd_i.words.carr_inc;
          chan[c].arm_rate       = corr_cmd_i.words.code_inc;
          chan[c].pending_moduli = stage_moduli_i[c];
        end
        CmdStop: begin
          chan[c].running       = 1'b0;
          chan[c].start_pending = 1'b0;
          chan[c].commit_armed  = 1'b0;
          chan[c].gen           = corr_cmd_i.gen;
        end
        CmdImmCarr: begin
          chan[c].carr_inc = corr_cmd_i.words.carr_inc;
        end
        CmdImmCode: begin
          chan[c].code_inc = corr_cmd_i.words.code_inc;
        end
        default: ;
      endcase
    end
  endtask

  // The code unit's pending code must be the one the engine loads or commits,
  // else the engine would take the length of another command's code
  task automatic check_code_pend(int c, svr_cmd_op_e op, byte unsigned gen);
    code_checks++;
    if (!code_pend_valid[c] || code_pend[c].op != op || code_pend[c].gen != gen) begin
      $display("ERROR stub: channel %0d %s of gen %0d with the code unit holding %s of gen %0d",
               c, op.name(), gen, code_pend[c].op.name(), code_pend[c].gen);
      errors++;
    end
  endtask

  // DUMPS
  // A dump finds the holding register free or is an overrun. Each dump stands
  // for a loop update, so the NCO words move. The holding register is read
  // by the loop side at a random time after the dump's event has reached the
  // context unit.
  task automatic make_dump(int c, inout svr_eng_event_t engine_event);
    if (chan[c].hold_full) begin
      engine_event.overrun = 1'b1;
      chan[c].overrun = 1'b1;
      overruns++;
      return;
    end
    dumps++;
    if (cycle - chan[c].read_cycle <= 2) quick_dumps++;
    engine_event.dump = 1'b1;
    if (make_faults && $urandom % 16 == 0) begin
      engine_event.saturated = 1'b1;
      chan[c].saturated = 1'b1;
    end
    chan[c].carr_inc += 32'h0000_0113;
    chan[c].code_inc += 32'h0001_0000;
    chan[c].hold_full        = 1'b1;
    chan[c].dump_cycle       = cycle;
    chan[c].prev_event_cycle = chan[c].event_cycle;
    chan[c].event_cycle      = cycle + longint'(latency) + 1;
    chan[c].read_at          = chan[c].event_cycle + longint'($urandom % (read_delay_max + 1));
    chan[c].dump_epoch       = {chan[c].secondary, chan[c].primary};
  endtask

  // One read a clock, the lowest channel due first. The read frees the
  // holding register for the next clock's samples. The answer seen in the
  // clock ending now belongs to the read issued three edges ago, which was
  // visible two clocks before. A stale write counts for a dump when the
  // context unit refused it in a clock from the previous dump's event to the
  // clock before this one's.
  task automatic serve_dump_reads();
    int picked = -1;
    if (info_pipe[2].valid) begin
      automatic info_check_t expected = info_pipe[2];
      automatic int c = expected.channel;
      automatic bit stale = 1'b0;
      foreach (stale_cycles[c][k]) begin
        if (stale_cycles[c][k] >= expected.prev_event_cycle &&
            stale_cycles[c][k] < expected.event_cycle) begin
          stale = 1'b1;
        end
      end
      info_checks++;
      if (dump_info_i.stale_write !== stale) begin
        $display("ERROR stub: dump info of channel %0d has stale %0b, expected %0b", c,
                 dump_info_i.stale_write, stale);
        errors++;
      end
      // A dump of the previous use that the context unit takes after it has
      // applied a start has the counts the start left, so it is not checked
      if (!counts_synced[c] && !(expected.event_cycle >= start_open[c] &&
            (chan[c].start_cycle < start_open[c] || expected.dump_cycle <= chan[c].start_cycle)) &&
          {dump_info_i.secondary, dump_info_i.primary} !== expected.epoch) begin
        $display("ERROR stub: dump info of channel %0d has counts %h, expected %h", c,
                 {dump_info_i.secondary, dump_info_i.primary}, expected.epoch);
        errors++;
      end
    end
    if (stale_write_i && stale_channel >= 0) stale_cycles[stale_channel].push_back(cycle);

    for (int c = Channels - 1; c >= 0; c--) begin
      if (chan[c].hold_full && chan[c].read_at <= cycle) picked = c;
    end
    info_pipe[2] = info_pipe[1];
    info_pipe[1] = info_pipe[0];
    info_pipe[0] = '{default: 0};
    read_valid_d   <= picked >= 0;
    read_channel_d <= (picked >= 0) ? 6'(picked) : '0;
    if (picked >= 0) begin
      chan[picked].hold_full  = 1'b0;
      chan[picked].read_cycle = cycle;
      info_pipe[0] = '{
          valid: 1'b1,
          channel: picked,
          dump_cycle: chan[picked].dump_cycle,
          event_cycle: chan[picked].event_cycle,
          prev_event_cycle: chan[picked].prev_event_cycle,
          epoch: chan[picked].dump_epoch
      };
    end
    cycle++;
  endtask

  assign dump_rd_valid_o   = read_valid_d;
  assign dump_rd_channel_o = read_channel_d;

  // SAMPLES
  // Each channel runs in its engine's clock of its slot. The start sample
  // loads the phase, a prompt epoch is a wrap of the sample phase, and the
  // first epoch after a start reports the start as committed.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < Engines; e++) begin
        for (int stage = 0; stage < MaxLatency; stage++) begin
          pipe[e][stage] = '0;
        end
        event_o[e] <= '0;
      end
      for (int c = 0; c < Channels; c++) begin
        chan[c] = '{default: 0};
      end
      for (int stage = 0; stage < 3; stage++) begin
        info_pipe[stage] = '{default: 0};
      end
      read_valid_d <= 1'b0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        automatic int c = e * SlotsPerSample + int'(time_i.slot);
        automatic longint n = longint'(time_i.sample);
        automatic svr_eng_event_t engine_event = '0;
        engine_event.slot   = time_i.slot;
        engine_event.sample = time_i.sample;

        if (chan[c].start_pending && n == chan[c].start_sample) begin
          check_code_pend(c, CmdStart, chan[c].gen);
          chan[c].start_pending = 1'b0;
          chan[c].running       = 1'b1;
          chan[c].phase         = chan[c].start_chip % chan[c].period;
          chan[c].first_pending = 1'b1;
          chan[c].carr_phase    = 0;
          chan[c].carr_cycles   = 0;
          engine_event.valid    = 1'b1;
        end else if (chan[c].running) begin
          automatic int unsigned previous = chan[c].carr_phase;
          chan[c].carr_phase += chan[c].carr_inc;
          if (chan[c].carr_phase < previous) begin
            chan[c].carr_cycles++;
          end
          chan[c].phase++;
          engine_event.valid = 1'b1;
          if (chan[c].phase >= chan[c].period) begin
            chan[c].phase      = 0;
            engine_event.epoch = 1'b1;
            if (chan[c].first_pending) begin
              chan[c].first_pending = 1'b0;
              chan[c].first_epochs++;
              engine_event.committed               = 1'b1;
              {chan[c].secondary, chan[c].primary} = '0;
              chan[c].moduli                       = chan[c].pending_moduli;
            end else begin
              {chan[c].secondary, chan[c].primary} =
                  advance({chan[c].secondary, chan[c].primary}, chan[c].moduli);
              make_dump(c, engine_event);
              if (chan[c].commit_armed && n >= chan[c].arm_sample + Guard) begin
                check_code_pend(c, CmdArm, chan[c].arm_gen);
                engine_event.committed = 1'b1;
                chan[c].commit_armed   = 1'b0;
                chan[c].gen            = chan[c].arm_gen;
                chan[c].period         = chan[c].arm_period;
                chan[c].carr_inc       = chan[c].arm_carr;
                chan[c].code_inc       = chan[c].arm_rate;
                chan[c].moduli         = chan[c].pending_moduli;
                chan[c].commits++;
              end
            end
          end
        end else if (chan[c].start_pending && n > chan[c].start_sample) begin
          $display("ERROR stub: channel %0d missed its start sample", c);
          errors++;
          chan[c].start_pending = 1'b0;
        end
        engine_event.chip = ChipW'(chan[c].phase);

        if (time_i.tic) begin
          snapshot[c]             = '0;
          snapshot[c].chip        = ChipW'(chan[c].phase);
          snapshot[c].frac        = 32'(c) * 32'h0101_0101 ^ chan[c].carr_cycles;
          snapshot[c].carr_phase  = chan[c].carr_phase;
          snapshot[c].carr_cycles = chan[c].carr_cycles;
          snapshot[c].gen         = chan[c].gen;
          snapshot[c].running     = chan[c].running;
          snapshot[c].carr_inc    = chan[c].carr_inc;
          snapshot[c].code_inc    = chan[c].code_inc;
          tic_epoch[c]            = {chan[c].secondary, chan[c].primary};
          tic_carr[c]             = chan[c].carr_inc;
          tic_rate[c]             = chan[c].code_inc;
        end

        for (int stage = MaxLatency - 1; stage > 0; stage--) begin
          pipe[e][stage] = pipe[e][stage-1];
        end
        pipe[e][0] = engine_event;
        event_o[e] <= pipe[e][latency-1];
      end
      take_command();
      serve_dump_reads();
    end
  end

  // SNAPSHOT READS
  always @(posedge clk) begin
    read_valid_q[0]   <= rst_n && snap_rd_valid_i;
    read_channel_q[0] <= snap_rd_channel_i;
    read_valid_q[1]   <= read_valid_q[0];
    read_channel_q[1] <= read_channel_q[0];
  end

  assign snap_rd_data_o = read_valid_q[1] ? snapshot[read_channel_q[1]] : 'x;

  initial begin
    if ($value$plusargs("event_latency=%d", latency)) begin
      if (latency < 1 || latency > MaxLatency) begin
        $fatal(1, "event latency must lie between 1 and %0d", MaxLatency);
      end
    end
    for (int c = 0; c < Channels; c++) begin
      start_open[c] = 0;
      counts_synced[c] = 1'b0;
      chan[c]     = '{default: 0};
      snapshot[c] = '0;
      code_pend[c] = '0;
      code_pend_valid[c] = 1'b0;
    end
  end

endmodule
