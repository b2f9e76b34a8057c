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
    input  logic                           hold_i                        // engines take no command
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
    int unsigned  carr_phase;
    int unsigned  carr_cycles;
    byte unsigned gen;
    bit           commit_armed;
    longint       arm_sample;
    byte unsigned arm_gen;
    int           arm_period;
    int unsigned  arm_carr;
    bit [7:0]     primary;
    bit [7:0]     secondary;
    bit [15:0]    moduli;
    bit [15:0]    pending_moduli;
    int unsigned  force_carr;
    int unsigned  force_rate;
    int unsigned  pending_carr;
    int unsigned  pending_rate;
    int           first_epochs;
    int           commits;
  } chan_t;

  chan_t                 chan          [Channels];
  svr_snapshot_t         snapshot      [Channels];
  bit             [15:0] tic_epoch     [Channels];
  int unsigned           tic_carr      [Channels];
  int unsigned           tic_rate      [Channels];
  svr_eng_event_t        pipe          [ Engines] [MaxLatency];
  int unsigned           latency = 5;
  svr_chcmd_t            code_queue    [       $];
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
  assign corr_ready_o = rst_n && corr_valid_i && accept_q && !hold_i &&
                        32'(corr_cmd_i.channel) % SlotsPerSample == 32'(time_i.slot);
  assign code_ready_o = rst_n && code_valid_i && code_accept_q;

  always @(posedge clk) begin
    accept_q      <= ($urandom % 4) != 0;
    code_accept_q <= ($urandom % 3) != 0;
  end

  // COMMANDS
  always @(posedge clk) begin
    if (rst_n && code_valid_i && code_ready_o) begin
      if (!(code_cmd_i.op inside {CmdStart, CmdArm, CmdStop})) begin
        $display("ERROR stub: code unit got command %s", code_cmd_i.op.name());
        errors++;
      end
      code_queue.push_back(code_cmd_i);
    end

    if (rst_n && corr_valid_i && corr_ready_o) begin
      automatic int c = int'(corr_cmd_i.channel);
      commands++;
      if (corr_cmd_i.op inside {CmdStart, CmdArm, CmdStop}) begin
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
          chan[c].pending_carr   = corr_cmd_i.words.carr_inc;
          chan[c].pending_rate   = corr_cmd_i.words.code_inc;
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
          chan[c].pending_moduli = stage_moduli_i[c];
          chan[c].pending_carr   = corr_cmd_i.words.carr_inc;
          chan[c].pending_rate   = corr_cmd_i.words.code_inc;
        end
        CmdStop: begin
          chan[c].running       = 1'b0;
          chan[c].start_pending = 1'b0;
          chan[c].commit_armed  = 1'b0;
          chan[c].gen           = corr_cmd_i.gen;
        end
        CmdImmCarr: begin
          chan[c].carr_inc   = corr_cmd_i.words.carr_inc;
          chan[c].force_carr = corr_cmd_i.words.carr_inc;
        end
        CmdImmCode: begin
          chan[c].force_rate = corr_cmd_i.words.code_inc;
        end
        default: ;
      endcase
    end
  end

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
    end else begin
      for (int e = 0; e < Engines; e++) begin
        automatic int c = e * SlotsPerSample + int'(time_i.slot);
        automatic longint n = longint'(time_i.sample);
        automatic svr_eng_event_t engine_event = '0;
        engine_event.slot   = time_i.slot;
        engine_event.sample = time_i.sample;

        if (chan[c].start_pending && n == chan[c].start_sample) begin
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
              chan[c].force_carr                   = chan[c].pending_carr;
              chan[c].force_rate                   = chan[c].pending_rate;
            end else begin
              engine_event.dump = 1'b1;
              {chan[c].secondary, chan[c].primary} =
                  advance({chan[c].secondary, chan[c].primary}, chan[c].moduli);
              if (chan[c].commit_armed && n >= chan[c].arm_sample + Guard) begin
                engine_event.committed = 1'b1;
                chan[c].commit_armed   = 1'b0;
                chan[c].gen            = chan[c].arm_gen;
                chan[c].period         = chan[c].arm_period;
                chan[c].carr_inc       = chan[c].arm_carr;
                chan[c].moduli         = chan[c].pending_moduli;
                chan[c].force_carr     = chan[c].pending_carr;
                chan[c].force_rate     = chan[c].pending_rate;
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
          tic_epoch[c]            = {chan[c].secondary, chan[c].primary};
          tic_carr[c]             = chan[c].force_carr;
          tic_rate[c]             = chan[c].force_rate;
        end

        for (int stage = MaxLatency - 1; stage > 0; stage--) begin
          pipe[e][stage] = pipe[e][stage-1];
        end
        pipe[e][0] = engine_event;
        event_o[e] <= pipe[e][latency-1];
      end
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
      chan[c]     = '{default: 0};
      snapshot[c] = '0;
    end
  end

endmodule
