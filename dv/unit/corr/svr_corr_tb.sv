// Unit testbench of the correlator engines against the channel reference model.
module svr_corr_tb #(
    parameter int unsigned Engines = 1
);
  import svr_pkg::*;
  import svr_corr_ref_pkg::*;

  // engines, bands, FFT size and bus widths, in the order of svr_cfg_t
  localparam svr_cfg_t Cfg = '{Engines, Engines > 1 ? 2 : 1, 13, 20, 32, 64, 4};
  localparam int unsigned Channels = SlotsPerSample * Engines;
  localparam int unsigned NumBands = Cfg.Bands;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned ResetCycles = 6;
  localparam int unsigned Watchdog = 2_000_000;

  typedef enum int {
    GenCurrent,
    GenStale,
    GenNext
  } gen_choice_e;

  class tb_command;
    svr_chcmd_t  cmd;
    gen_choice_e gen_choice;
    ref_code     code;
    longint      not_before;
    int unsigned start_lead;  // start sample after the accepting sample, 0 keeps cmd.start_sample
  endclass

  class tb_update;
    svr_upd_req_t upd;
    gen_choice_e  gen_choice;
    longint       not_before;
  endclass

  typedef struct {
    bit           valid;
    svr_upd_rsp_t rsp;
  } expected_rsp_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  svr_time_t                     time_i;
  svr_smp_t                      smp_i             [NumBands];
  logic                          cmd_valid_i;
  logic                          cmd_ready_o;
  svr_chcmd_t                    cmd_i;
  logic                          upd_valid_i;
  logic                          upd_ready_o;
  svr_upd_req_t                  upd_i;
  logic                          upd_rsp_valid_o;
  svr_upd_rsp_t                  upd_rsp_o;
  svr_eng_event_t                event_o           [ Engines];
  logic [Engines-1:0] word_req_valid_o;
  logic [Engines-1:0] word_req_ready_i;
  svr_word_tag_t                 word_req_o        [ Engines];
  logic [Engines-1:0] word_valid_i;
  svr_word_t                     word_i            [ Engines];
  logic [Engines-1:0] word_credit_o;
  logic [Engines-1:0] armed_valid_i;
  svr_code_armed_t               armed_i           [ Engines];
  logic                          dump_rd_valid_i;
  logic           [ChannelW-1:0] dump_rd_channel_i;
  svr_dump_t                     dump_rd_data_o;
  logic                          snap_rd_valid_i;
  logic           [ChannelW-1:0] snap_rd_channel_i;
  svr_snapshot_t                 snap_rd_data_o;
  logic                          overrun_o;
  logic                          saturation_o;
  logic                          window_miss_o;
  logic           [        15:0] window_misses_o;

  svr_corr #(
      .Cfg(Cfg)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_i),
      .smp_i            (smp_i),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .upd_valid_i      (upd_valid_i),
      .upd_ready_o      (upd_ready_o),
      .upd_i            (upd_i),
      .upd_rsp_valid_o  (upd_rsp_valid_o),
      .upd_rsp_o        (upd_rsp_o),
      .event_o          (event_o),
      .word_req_valid_o (word_req_valid_o),
      .word_req_ready_i (word_req_ready_i),
      .word_req_o       (word_req_o),
      .word_valid_i     (word_valid_i),
      .word_i           (word_i),
      .word_credit_o    (word_credit_o),
      .armed_valid_i    (armed_valid_i),
      .armed_i          (armed_i),
      .dump_rd_valid_i  (dump_rd_valid_i),
      .dump_rd_channel_i(dump_rd_channel_i),
      .dump_rd_data_o   (dump_rd_data_o),
      .snap_rd_valid_i  (snap_rd_valid_i),
      .snap_rd_channel_i(snap_rd_channel_i),
      .snap_rd_data_o   (snap_rd_data_o),
      .overrun_o        (overrun_o),
      .saturation_o     (saturation_o),
      .window_miss_o    (window_miss_o),
      .window_misses_o  (window_misses_o)
  );

  // TESTBENCH STATE
  string test_name;
  int unsigned errors = 0;
  longint cycle = 0;
  longint now_sample = 0;  // sample of the cycle being driven
  ref_channel model[Channels];
  longint stepped[Channels];
  int unsigned epochs[Channels];  // epochs the model has stepped through
  ref_sample_t history[HistoryDepth][MaxBands];
  bit tic_samples[longint];
  tb_command cmd_queue[Channels][$];
  tb_update upd_queue[Channels][$];
  tb_command cmd_taken[4];
  tb_update upd_taken[4];
  expected_rsp_t rsp_expected[4];
  bit withhold[Channels];
  int unsigned dump_reads[$];
  int unsigned snap_reads[$];
  svr_dump_t dump_expected[4];
  bit dump_pending[4];
  int unsigned dump_channel[4];
  svr_snapshot_t snap_expected[4];
  bit snap_pending[4];
  svr_snapshot_t snap_model[Channels];
  bit pulse_overrun[4];
  bit pulse_saturation[4];
  bit pulse_miss[4];
  int follow_channel = -1;  // band 0 follows this channel's prompt replica
  int unsigned follow_turn = 1000;  // per mille of the code after which band 0 opposes the replica
  bit blank_all = 1'b0;
  longint timed_read[Channels];
  int unsigned blank_percent = 1;
  int unsigned blank_burst[MaxBands];
  int unsigned pick_offset = 0;
  int unsigned dumps_checked = 0;
  int unsigned snaps_checked = 0;
  int unsigned events_checked = 0;
  int unsigned responses_checked = 0;
  int unsigned stale_updates = 0;
  int unsigned misses_expected = 0;
  int unsigned drops_expected = 0;
  int unsigned saturations_seen = 0;
  int unsigned commits_seen = 0;
  int unsigned full_blank_dumps = 0;  // blanked count at its limit
  int unsigned sticky_dumps = 0;  // saturated, with the prompt back off the rail
  int unsigned races_checked = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("MISMATCH cycle %0d: %s", cycle, text);
  endfunction

  // STIMULUS HELPERS
  // A length of 1 modulo 32 is refused by svr_code, so it is moved one chip up.
  function automatic int unsigned code_length(int unsigned low, int unsigned high);
    int unsigned length = low + $urandom % (high - low + 1);
    return length % CodeWordW == 1 ? length + 1 : length;
  endfunction

  function automatic ref_code random_code(int unsigned low, int unsigned high);
    ref_code code = new(code_length(low, high), 1'($urandom));
    return code;
  endfunction

  function automatic logic [31:0] chip_rate(int unsigned milli_low, int unsigned milli_high);
    longint milli = longint'(milli_low + $urandom % (milli_high - milli_low + 1));
    return 32'((milli << 32) / 1000);
  endfunction

  function automatic svr_chan_words_t random_words(svr_mod_e modulation);
    svr_chan_words_t words;
    words.code_slot = CodeSlotW'($urandom);
    words.modulation = modulation;
    words.band = NumBands > 1 ? 1'($urandom) : 1'b0;
    words.sinboc_replica = 1'($urandom);
    words.carr_inc = $urandom;
    words.code_inc = chip_rate(100, 900);
    words.offsets.early_late = ArmOffW'($urandom % 4097);
    words.offsets.very = ArmOffW'($urandom % 4097);
    return words;
  endfunction

  function automatic svr_mod_e random_modulation();
    return svr_mod_e'($urandom % 4);
  endfunction

  function automatic tb_command new_command(int unsigned channel, svr_cmd_op_e op,
                                            longint not_before);
    tb_command item = new();
    item.cmd = '0;
    item.cmd.op = op;
    item.cmd.channel = ChannelW'(channel);
    item.gen_choice = GenCurrent;
    item.code = null;
    item.not_before = not_before;
    item.start_lead = 0;
    return item;
  endfunction

  function automatic void queue_start(int unsigned channel, svr_chan_words_t words, ref_code code,
                                      int unsigned lead, longint at_sample, int unsigned chip,
                                      logic [31:0] frac, longint not_before);
    tb_command item = new_command(channel, CmdStart, not_before);
    item.cmd.words = words;
    item.code = code;
    item.start_lead = lead;
    item.cmd.start_sample = SampleW'(at_sample);
    item.cmd.start_chip = ChipW'(chip);
    item.cmd.start_frac = frac;
    item.gen_choice = GenNext;
    cmd_queue[channel].push_back(item);
  endfunction

  function automatic void queue_random_start(int unsigned channel, svr_mod_e modulation,
                                             longint not_before);
    ref_code code = random_code(40, 240);
    queue_start(channel, random_words(modulation), code, 64 + $urandom % 40, 0,
                $urandom % code.length, $urandom, not_before);
  endfunction

  function automatic void queue_stop(int unsigned channel, longint not_before);
    tb_command item = new_command(channel, CmdStop, not_before);
    item.gen_choice = GenNext;
    cmd_queue[channel].push_back(item);
  endfunction

  function automatic void queue_arm(int unsigned channel, svr_chan_words_t words, ref_code code,
                                    longint not_before);
    tb_command item = new_command(channel, CmdArm, not_before);
    item.cmd.words = words;
    item.code = code;
    cmd_queue[channel].push_back(item);
  endfunction

  function automatic void queue_slew(int unsigned channel, longint amount, gen_choice_e choice,
                                     longint not_before);
    tb_command item = new_command(channel, CmdSlew, not_before);
    item.cmd.slew   = SlewW'(amount);
    item.gen_choice = choice;
    cmd_queue[channel].push_back(item);
  endfunction

  function automatic void queue_immediate(int unsigned channel, bit carrier_word,
                                          logic [31:0] value, gen_choice_e choice,
                                          longint not_before);
    tb_command item = new_command(channel, carrier_word ? CmdImmCarr : CmdImmCode, not_before);
    if (carrier_word) item.cmd.words.carr_inc = value;
    else item.cmd.words.code_inc = value;
    item.gen_choice = choice;
    cmd_queue[channel].push_back(item);
  endfunction

  function automatic void queue_update(int unsigned channel, logic [31:0] carrier,
                                       logic [31:0] rate, gen_choice_e choice, longint not_before);
    tb_update item = new();
    item.upd = '0;
    item.upd.channel = ChannelW'(channel);
    item.upd.carr_inc = carrier;
    item.upd.code_inc = rate;
    item.gen_choice = choice;
    item.not_before = not_before;
    upd_queue[channel].push_back(item);
  endfunction

  function automatic logic [GenW-1:0] choose_gen(int unsigned channel, gen_choice_e choice);
    unique case (choice)
      GenStale: return model[channel].gen - 1'b1;
      GenNext:  return model[channel].gen + 1'b1;
      default:  return model[channel].gen;
    endcase
  endfunction

  // SAMPLES
  function automatic void make_samples(longint sample);
    for (int band = 0; band < MaxBands; band++) begin
      ref_sample_t value;
      if (blank_burst[band] > 0) begin
        blank_burst[band]--;
        value.blank = 1'b1;
      end else if ($urandom % 1000 < blank_percent * 10) begin
        blank_burst[band] = $urandom % (blank_percent > 5 ? 400 : 4);
        value.blank = 1'b1;
      end else begin
        value.blank = 1'b0;
      end
      value.i = int'($urandom % 8) - 4;
      value.q = int'($urandom % 8) - 4;
      if (band == 0 && follow_channel >= 0 && model[follow_channel].mode == RefTrack) begin
        int prompt = model[follow_channel].replica(ArmP);
        if (model[follow_channel].chip() * 1000 > follow_turn * model[follow_channel].length()) begin
          prompt = -prompt;
        end
        value.blank = 1'b0;
        value.i = prompt >= 0 ? 3 : -4;
        value.q = value.i;
      end
      if (blank_all) value.blank = 1'b1;
      history[sample%HistoryDepth][band] = value;
    end
    for (int band = 0; band < NumBands; band++) begin
      smp_i[band].blank = history[sample%HistoryDepth][band].blank;
      smp_i[band].i = QuantW'(history[sample%HistoryDepth][band].i);
      smp_i[band].q = QuantW'(history[sample%HistoryDepth][band].q);
    end
  endfunction

  // WORD SERVER
  // A behavioural svr_code: it answers word requests from the stamped codes
  // it was given at each start and arm, with random latency and order, within
  // the engine's landing credits. Gold mode serves one word at a time at
  // two chips per clock, as a shared generator would. A component marked Gold
  // follows the stream rule of svr_code whatever the mode. A request whose
  // stamp is in no live assignment of its channel is taken and dropped.
  typedef struct {
    svr_word_t word;
    longint    due;
  } flight_t;

  typedef struct {
    svr_code_armed_t notice;
    longint          due;
  } notice_t;

  ref_code issued[Channels][int unsigned];  // codes by stamp
  logic [StampW-1:0] issued_stamp[Channels];
  logic [StampW-1:0] entry_stamp[Channels][2];  // stamp of each assignment, by entry
  flight_t flight[Engines][$];
  notice_t notices[Engines][$];
  bit outstanding[Engines][int unsigned];
  int unsigned credits[Engines];
  longint generator_free[Engines];
  bit gold_mode = 1'b0;
  int unsigned gold_low = 1 + CodeWordW / 2;  // clocks per generated word
  int unsigned gold_high = 1 + CodeWordW / 2;
  int unsigned gold_lag = 0;  // clocks a made word may wait before it is returned
  int unsigned ready_percent = 70;
  int unsigned latency_low = 2;
  int unsigned latency_high = 24;
  int unsigned notice_low = 1;
  int unsigned notice_high = 20;
  int unsigned stale_percent = 0;  // per mille of clocks with a spare credit
  int lose_index[Channels];  // the next current pilot request for this word is lost
  int unsigned words_served = 0;
  int unsigned words_lost = 0;
  int unsigned stale_sent = 0;
  int unsigned requests_seen = 0;
  int unsigned requests_dropped = 0;  // stale, taken without a word
  int gold_next[Channels][2][int unsigned];  // next word of each Gold stream, by stamp
  int unsigned gold_misses = 0;

  function automatic int unsigned tag_key(svr_word_tag_t tag);
    tag.chan = '0;
    return int'(tag);
  endfunction

  function automatic void issue_stamp(int unsigned channel, ref_code code, longint this_cycle);
    notice_t item;
    int unsigned engine = channel / SlotsPerSample;
    issued_stamp[channel] = issued_stamp[channel] + 1'b1;
    issued[channel][int'(issued_stamp[channel])] = code;
    for (int comp = 0; comp < 2; comp++) gold_next[channel][comp].delete(int'(issued_stamp[channel]));
    item.notice.slot = SlotW'(channel % SlotsPerSample);
    item.notice.stamp = issued_stamp[channel];
    item.notice.length = ChipW'(code.length);
    item.notice.single = code.single;
    item.due = this_cycle + notice_low + $urandom % (notice_high - notice_low + 1);
    // notices of one engine leave in order
    if (notices[engine].size() > 0 && notices[engine][$].due >= item.due) begin
      item.due = notices[engine][$].due + 1;
    end
    notices[engine].push_back(item);
  endfunction

  function automatic logic [CodeWordW-1:0] served_chips(svr_word_tag_t tag, int unsigned engine,
                                                         output bit known);
    int unsigned channel = SlotsPerSample * engine + tag.slot;
    ref_code code;
    known = issued[channel].exists(int'(tag.stamp));
    if (!known) return '0;
    code = issued[channel][int'(tag.stamp)];
    return tag.comp == CompData ? code.data_word(tag.index) : code.word(tag.index);
  endfunction

  // A Gold stream takes word 0, which starts it again, or the word after the
  // last one it made. Any other request is a Gold miss, which is taken and
  // returns no word.
  function automatic bit gold_in_order(svr_word_tag_t tag, int unsigned channel);
    int unsigned comp = int'(tag.comp);
    int unsigned stamp = int'(tag.stamp);
    ref_code code;
    if (!issued[channel].exists(stamp)) return 1'b1;
    code = issued[channel][stamp];
    if (!code.gold[code.single ? 0 : comp]) return 1'b1;
    if (tag.index != '0 && !(gold_next[channel][comp].exists(stamp) &&
                             gold_next[channel][comp][stamp] == int'(tag.index))) begin
      if (gold_misses < 10) begin
        $display("GOLD MISS cycle %0d channel %0d comp %0d stamp %0d word %0d, stream at word %0d",
                 cycle, channel, comp, stamp, tag.index,
                 gold_next[channel][comp].exists(stamp) ? gold_next[channel][comp][stamp] : -1);
      end
      return 1'b0;
    end
    gold_next[channel][comp][stamp] = (int'(tag.index) + 1) % code.words();
    return 1'b1;
  endfunction

  // The stamp belongs to an assignment of the channel that the engine shows live.
  function automatic bit assigned(svr_word_tag_t tag, int unsigned channel);
    for (int entry = 0; entry < 2; entry++) begin
      if (tag.chan.head_live[entry] === 1'b1 && entry_stamp[channel][entry] == tag.stamp) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void serve(longint this_cycle);
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      // credits back
      if (word_credit_o[engine] === 1'b1) begin
        credits[engine]++;
        if (credits[engine] > LandingWords) fail($sformatf("engine %0d returned a credit it did not hold", engine));
      end

      // one returned word a clock, any of those due
      word_valid_i[engine] = 1'b0;
      word_i[engine] = '0;
      begin
        int due[$];
        foreach (flight[engine][index]) if (flight[engine][index].due <= this_cycle) due.push_back(index);
        if (due.size() > 0) begin
          int pick = gold_mode ? due[0] : due[$urandom%due.size()];
          word_valid_i[engine] = 1'b1;
          word_i[engine] = flight[engine][pick].word;
          outstanding[engine].delete(tag_key(flight[engine][pick].word.tag));
          flight[engine].delete(pick);
          words_served++;
        end
      end

      // a word no channel can take, so it must be dropped with its credit returned
      if (credits[engine] > 0 && stale_percent > 0 && $urandom % 1000 < stale_percent) begin
        flight_t item;
        int unsigned slot = $urandom % SlotsPerSample;
        item.word.tag.slot = SlotW'(slot);
        item.word.tag.comp = svr_comp_e'($urandom % 2);
        item.word.tag.index = CodeWordIdxW'($urandom % 4);
        item.word.tag.bank = svr_bank_e'($urandom % 2);
        item.word.tag.stamp = issued_stamp[SlotsPerSample*engine+slot] ^ 8'h80;
        item.word.chips = $urandom;
        item.due = this_cycle + 1;
        credits[engine]--;
        flight[engine].push_back(item);
        stale_sent++;
      end
    end
  endfunction

  // Requests and notices are decided on the engine's outputs after the inputs
  // of the clock have settled, because the chan field follows the slot counter.
  function automatic void serve_requests(longint this_cycle);
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      // A request is taken only with a credit in hand (and, in gold mode, with
      // the generator free), as svr_code grants the port or starts a word.
      word_req_ready_i[engine] = credits[engine] > 0 &&
          (gold_mode ? generator_free[engine] <= this_cycle : $urandom % 100 < ready_percent);
      if (word_req_valid_o[engine] === 1'b1 && word_req_ready_i[engine]) begin
        svr_word_tag_t tag = word_req_o[engine];
        int unsigned channel = SlotsPerSample * engine + tag.slot;
        requests_seen++;
        a_tag_once :
        assert (!outstanding[engine].exists(tag_key(tag)))
        else $error("engine %0d requested slot %0d comp %0d word %0d bank %0d stamp %0d twice", engine,
                    tag.slot, tag.comp, tag.index, tag.bank, tag.stamp);
        if (!issued[channel].exists(int'(tag.stamp))) begin
          fail($sformatf("engine %0d requested a word under stamp %0d, never issued", engine, tag.stamp));
        end else if (!assigned(tag, channel)) begin
          requests_dropped++;
        end else if (!gold_in_order(tag, channel)) begin
          gold_misses++;
        end else if (lose_index[channel] == int'(tag.index) && tag.comp == CompPilot &&
                     tag.bank == BankCurrent) begin
          model[channel].lose(0, tag.index);
          lose_index[channel] = -1;
          words_lost++;
        end else begin
          flight_t item;
          bit known;
          item.word.tag = tag;
          item.word.tag.chan = '0;
          item.word.chips = served_chips(tag, engine, known);
          outstanding[engine][tag_key(tag)] = 1'b1;
          credits[engine]--;
          if (gold_mode) begin
            generator_free[engine] = this_cycle + gold_low + $urandom % (gold_high - gold_low + 1);
            item.due = generator_free[engine] + $urandom % (gold_lag + 1);
          end else begin
            item.due = this_cycle + 1 + latency_low + $urandom % (latency_high - latency_low + 1);
          end
          flight[engine].push_back(item);
        end
      end

      // Armed notices go out in the clock in which the engine's stage 0 holds
      // the channel, because that clock's current bit names the entry written.
      armed_valid_i[engine] = 1'b0;
      armed_i[engine] = '0;
      if (notices[engine].size() > 0 && notices[engine][0].due <= this_cycle &&
          word_req_o[engine].chan.turn_slot === notices[engine][0].notice.slot) begin
        svr_code_armed_t notice = notices[engine].pop_front().notice;
        int unsigned channel = SlotsPerSample * engine + notice.slot;
        entry_stamp[channel][!word_req_o[engine].chan.turn_cur] = notice.stamp;
        armed_valid_i[engine] = 1'b1;
        armed_i[engine] = notice;
      end
    end
  endfunction

  // MODEL UPDATE AND EVENT CHECK FOR THE SLOT CLOCK TWO CYCLES BACK
  function automatic void check_events(longint slot_cycle);
    longint sample = slot_cycle / SlotsPerSample;
    int unsigned slot = int'(slot_cycle % SlotsPerSample);
    bit any_drop = 1'b0;
    bit any_saturation = 1'b0;
    bit any_miss = 1'b0;

    for (int unsigned engine = 0; engine < Engines; engine++) begin
      int unsigned channel = SlotsPerSample * engine + slot;
      ref_channel chan = model[channel];
      ref_event_t expected;
      int unsigned drops_before = chan.drops;
      int unsigned saturations_before = chan.saturations;
      int unsigned commits_before = chan.commits;
      bit track_before = chan.mode == RefTrack;
      svr_eng_event_t seen = event_o[engine];

      chan.step(sample, history[sample%HistoryDepth], expected);
      stepped[channel] = sample;
      if (expected.epoch) epochs[channel]++;
      if (chan.drops != drops_before) any_drop = 1'b1;
      if (chan.saturations != saturations_before) any_saturation = 1'b1;
      if (chan.commits != commits_before) commits_seen++;
      if (track_before && chan.missed) begin
        any_miss = 1'b1;
        misses_expected++;
      end
      drops_expected += chan.drops - drops_before;

      events_checked++;
      if (seen.valid !== expected.valid) begin
        fail($sformatf(
             "channel %0d sample %0d event valid %0b, model %0b",
             channel,
             sample,
             seen.valid,
             expected.valid
             ));
      end else if (expected.valid) begin
        if (seen.slot !== SlotW'(slot) || seen.sample !== SampleW'(sample) ||
            seen.epoch !== expected.epoch || seen.dump !== expected.dump ||
            seen.committed !== expected.committed || seen.overrun !== expected.overrun ||
            seen.saturated !== expected.saturated || seen.chip !== ChipW'(expected.chip)) begin
          fail($sformatf(
               "channel %0d sample %0d event slot %0d sample %0d epoch %0b dump %0b committed %0b overrun %0b saturated %0b chip %0d, model epoch %0b dump %0b committed %0b overrun %0b saturated %0b chip %0d",
               channel,
               sample,
               seen.slot,
               seen.sample,
               seen.epoch,
               seen.dump,
               seen.committed,
               seen.overrun,
               seen.saturated,
               seen.chip,
               expected.epoch,
               expected.dump,
               expected.committed,
               expected.overrun,
               expected.saturated,
               expected.chip
               ));
        end
      end
      if (expected.dump && !withhold[channel]) dump_reads.push_back(channel);
      if (tic_samples.exists(sample)) begin
        snap_model[channel] = chan.snapshot();
        snap_reads.push_back(channel);
      end
    end

    // commands and updates taken in that clock act after its sample
    if (cmd_taken[slot_cycle%4] != null) begin
      tb_command   item = cmd_taken[slot_cycle%4];
      int unsigned channel = item.cmd.channel;
      cmd_taken[slot_cycle%4] = null;
      unique case (item.cmd.op)
        CmdStart:
        model[channel].start(item.cmd.gen, item.cmd.words, item.code,
                             longint'(item.cmd.start_sample), item.cmd.start_chip,
                             item.cmd.start_frac);
        CmdStop: model[channel].stop(item.cmd.gen);
        CmdArm: model[channel].arm(item.cmd.words, item.code);
        CmdSlew: model[channel].slew(item.cmd.gen, longint'($signed(item.cmd.slew)));
        CmdImmCarr: model[channel].immediate(item.cmd.gen, 1'b1, item.cmd.words.carr_inc);
        default: model[channel].immediate(item.cmd.gen, 1'b0, item.cmd.words.code_inc);
      endcase
    end
    rsp_expected[(slot_cycle+3)%4].valid = 1'b0;
    if (upd_taken[slot_cycle%4] != null) begin
      tb_update item = upd_taken[slot_cycle%4];
      int unsigned channel = item.upd.channel;
      upd_taken[slot_cycle%4] = null;
      rsp_expected[(slot_cycle+3)%4].valid = 1'b1;
      rsp_expected[(slot_cycle+3)%4].rsp.channel = item.upd.channel;
      rsp_expected[(slot_cycle+3)%4].rsp.written =
          model[channel].update(item.upd.gen, item.upd.carr_inc, item.upd.code_inc);
      rsp_expected[(slot_cycle+3)%4].rsp.sample = SampleW'(sample + 1);
      if (!rsp_expected[(slot_cycle+3)%4].rsp.written) stale_updates++;
    end

    // a snapshot shows the increments after the command and update of its sample
    if (tic_samples.exists(sample)) begin
      for (int unsigned engine = 0; engine < Engines; engine++) begin
        int unsigned channel = SlotsPerSample * engine + slot;
        if (snap_model[channel].running) begin
          snap_model[channel].carr_inc = model[channel].carr_inc;
          snap_model[channel].code_inc = model[channel].code_inc;
        end
      end
    end

    pulse_overrun[(slot_cycle+3)%4] = any_drop;
    pulse_saturation[(slot_cycle+3)%4] = any_saturation;
    pulse_miss[(slot_cycle+3)%4] = any_miss;
  endfunction

  // OUTPUT CHECKS OF THIS CYCLE
  function automatic void check_outputs(longint this_cycle);
    int unsigned index = int'(this_cycle % 4);

    if (upd_rsp_valid_o !== rsp_expected[index].valid) begin
      fail($sformatf(
           "update response valid %0b, model %0b", upd_rsp_valid_o, rsp_expected[index].valid));
    end else if (rsp_expected[index].valid) begin
      responses_checked++;
      if (upd_rsp_o !== rsp_expected[index].rsp) begin
        fail($sformatf(
             "update response channel %0d written %0b sample %0d, model %0d %0b %0d",
             upd_rsp_o.channel,
             upd_rsp_o.written,
             upd_rsp_o.sample,
             rsp_expected[index].rsp.channel,
             rsp_expected[index].rsp.written,
             rsp_expected[index].rsp.sample
             ));
      end
    end
    rsp_expected[index].valid = 1'b0;

    if (dump_pending[index]) begin
      dumps_checked++;
      if (dump_expected[index].blanked == '1) full_blank_dumps++;
      if (dump_expected[index].saturated && $signed(
              dump_expected[index].acc[2*ArmP]
          ) < $signed(
              AccW'(AccHigh)
          )) begin
        sticky_dumps++;
      end
      if (dump_rd_data_o !== dump_expected[index]) begin
        string text = $sformatf(
            "dump of channel %0d sample %0d:", dump_channel[index], dump_expected[index].sample
        );
        for (int acc = 0; acc < NumAccs; acc++) begin
          if (dump_rd_data_o.acc[acc] !== dump_expected[index].acc[acc]) begin
            text = {
              text,
              $sformatf(
                  " acc%0d %h/%h", acc, dump_rd_data_o.acc[acc], dump_expected[index].acc[acc]
              )
            };
          end
        end
        text = {
          text,
          $sformatf(
              " blanked %0d/%0d sat %0b/%0b over %0b/%0b gen %0d/%0d sample %0d",
              dump_rd_data_o.blanked,
              dump_expected[index].blanked,
              dump_rd_data_o.saturated,
              dump_expected[index].saturated,
              dump_rd_data_o.overrun,
              dump_expected[index].overrun,
              dump_rd_data_o.gen,
              dump_expected[index].gen,
              dump_rd_data_o.sample
          )
        };
        fail(text);
      end
    end
    dump_pending[index] = 1'b0;

    if (snap_pending[index]) begin
      snaps_checked++;
      if (snap_rd_data_o !== snap_expected[index]) begin
        fail($sformatf(
             "snapshot chip %0d frac %h phase %h cycles %h incs %h %h gen %0d run %0b, model %0d %h %h %h %h %h %0d %0b",
             snap_rd_data_o.chip,
             snap_rd_data_o.frac,
             snap_rd_data_o.carr_phase,
             snap_rd_data_o.carr_cycles,
             snap_rd_data_o.carr_inc,
             snap_rd_data_o.code_inc,
             snap_rd_data_o.gen,
             snap_rd_data_o.running,
             snap_expected[index].chip,
             snap_expected[index].frac,
             snap_expected[index].carr_phase,
             snap_expected[index].carr_cycles,
             snap_expected[index].carr_inc,
             snap_expected[index].code_inc,
             snap_expected[index].gen,
             snap_expected[index].running
             ));
      end
    end
    snap_pending[index] = 1'b0;

    if (overrun_o !== pulse_overrun[index] || saturation_o !== pulse_saturation[index] ||
        window_miss_o !== pulse_miss[index]) begin
      fail($sformatf(
           "pulses overrun %0b saturation %0b miss %0b, model %0b %0b %0b",
           overrun_o,
           saturation_o,
           window_miss_o,
           pulse_overrun[index],
           pulse_saturation[index],
           pulse_miss[index]
           ));
    end
    if (saturation_o === 1'b1) saturations_seen++;
    pulse_overrun[index] = 1'b0;
    pulse_saturation[index] = 1'b0;
    pulse_miss[index] = 1'b0;
  endfunction

  // INPUTS OF THIS CYCLE
  task automatic drive(longint this_cycle);
    longint sample = this_cycle / SlotsPerSample;
    int unsigned slot = int'(this_cycle % SlotsPerSample);
    int unsigned index = int'(this_cycle % 4);
    tb_command command = null;
    tb_update update = null;

    now_sample = sample;
    time_i.sample = SampleW'(sample);
    time_i.slot = SlotW'(slot);
    time_i.tic = tic_samples.exists(sample);
    if (slot == 0) make_samples(sample);
    serve(this_cycle);

    // one command and one update among the channels of this slot, those aimed at
    // exactly this sample first
    pick_offset++;
    for (int unsigned step = 0; step < Engines; step++) begin
      int unsigned channel = SlotsPerSample * ((step + pick_offset) % Engines) + slot;
      if (command == null && cmd_queue[channel].size() > 0 &&
          cmd_queue[channel][0].not_before == sample) begin
        command = cmd_queue[channel].pop_front();
      end
    end
    for (int unsigned step = 0; step < Engines; step++) begin
      int unsigned channel = SlotsPerSample * ((step + pick_offset) % Engines) + slot;
      if (command == null && cmd_queue[channel].size() > 0 &&
          cmd_queue[channel][0].not_before <= sample) begin
        command = cmd_queue[channel].pop_front();
      end
      if (update == null && upd_queue[channel].size() > 0 &&
          upd_queue[channel][0].not_before <= sample) begin
        update = upd_queue[channel].pop_front();
      end
    end

    cmd_valid_i = 1'b0;
    cmd_i = '0;
    if (command != null) begin
      command.cmd.gen = choose_gen(command.cmd.channel, command.gen_choice);
      if (command.cmd.op == CmdStart && command.start_lead != 0) begin
        command.cmd.start_sample = SampleW'(sample + command.start_lead);
      end
      cmd_valid_i = 1'b1;
      cmd_i = command.cmd;
    end

    upd_valid_i = 1'b0;
    upd_i = '0;
    if (update != null) begin
      update.upd.gen = choose_gen(update.upd.channel, update.gen_choice);
      upd_valid_i = 1'b1;
      upd_i = update.upd;
    end

    dump_rd_valid_i   = 1'b0;
    dump_rd_channel_i = '0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (timed_read[channel] == this_cycle) begin
        dump_reads.push_front(channel);
        timed_read[channel] = -1;
      end
    end
    if (dump_reads.size() > 0) begin
      int unsigned channel = dump_reads.pop_front();
      dump_rd_valid_i = 1'b1;
      dump_rd_channel_i = ChannelW'(channel);
      dump_expected[(this_cycle+2)%4] = model[channel].hold;
      dump_pending[(this_cycle+2)%4] = 1'b1;
      dump_channel[(this_cycle+2)%4] = channel;
      model[channel].hold_full = 1'b0;
    end

    snap_rd_valid_i   = 1'b0;
    snap_rd_channel_i = '0;
    if (snap_reads.size() > 0) begin
      int unsigned channel = snap_reads.pop_front();
      snap_rd_valid_i = 1'b1;
      snap_rd_channel_i = ChannelW'(channel);
      snap_expected[(this_cycle+2)%4] = snap_model[channel];
      snap_pending[(this_cycle+2)%4] = 1'b1;
    end

    #1;
    serve_requests(this_cycle);
    cmd_taken[index] = null;
    upd_taken[index] = null;
    if (command != null) begin
      if (cmd_ready_o !== 1'b1) fail("command not taken in its slot");
      cmd_taken[index] = command;
      if (command.cmd.op == CmdStart || command.cmd.op == CmdArm) begin
        issue_stamp(command.cmd.channel, command.code, this_cycle);
      end
    end
    if (update != null) begin
      if (upd_ready_o !== 1'b1) fail("update not taken in its slot");
      upd_taken[index] = update;
    end
  endtask

  task automatic drive_reset();
    time_i = '0;
    for (int band = 0; band < NumBands; band++) smp_i[band] = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      word_req_ready_i[engine] = 1'b0;
      word_valid_i[engine] = 1'b0;
      word_i[engine] = '0;
      armed_valid_i[engine] = 1'b0;
      armed_i[engine] = '0;
    end
    cmd_valid_i = 1'b0;
    cmd_i = '0;
    upd_valid_i = 1'b0;
    upd_i = '0;
    dump_rd_valid_i = 1'b0;
    dump_rd_channel_i = '0;
    snap_rd_valid_i = 1'b0;
    snap_rd_channel_i = '0;
  endtask

  // CLOCK LOOP
  bit running = 1'b0;



  always @(negedge clk) begin
    if (!running) begin
      drive_reset();
    end else begin
      if (cycle >= 2) check_events(cycle - 2);
      check_outputs(cycle);
      drive(cycle);
      cycle++;
      if (cycle > Watchdog) $fatal(1, "watchdog expired");
    end
  end

  task automatic wait_sample(longint sample);
    while (now_sample < sample) @(negedge clk);
  endtask

  // Sample at which the channel's next epoch falls, counted from the next sample it will run.
  function automatic longint next_epoch(int unsigned channel);
    int ahead = model[channel].samples_to_epoch(200_000);
    return ahead < 0 ? -1 : stepped[channel] + 1 + ahead;
  endfunction

  function automatic bit all_tracking();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (model[channel].mode != RefTrack) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_tracking();
    while (!all_tracking()) @(negedge clk);
  endtask

  task automatic start_all(svr_mod_e modulation, bit mixed);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      queue_random_start(channel, mixed ? random_modulation() : modulation, 4 + channel % 7);
    end
    wait_tracking();
  endtask

  task automatic random_updates(int unsigned count, int unsigned stale_percent);
    for (int unsigned round = 0; round < count; round++) begin
      int unsigned channel = $urandom % Channels;
      gen_choice_e choice = $urandom % 100 < stale_percent ? GenStale : GenCurrent;
      queue_update(channel, $urandom, chip_rate(100, 900), choice, now_sample + $urandom % 20);
      wait_sample(now_sample + 1 + $urandom % 8);
    end
  endtask

  task automatic drain(int unsigned samples);
    wait_sample(now_sample + samples);
  endtask

  // ROUNDS PER CHANNEL
  typedef enum {
    RoundsRearm,
    RoundsBackslew
  } rounds_e;

  // TESTS
  task automatic test_bpsk();
    start_all(ModBpsk1, 1'b0);
    random_updates(60, 10);
    drain(5000);
  endtask

  task automatic test_start();
    start_all(ModBpsk1, 1'b1);
    drain(400);
    // restart onto a live channel with a held dump and a pending slew
    for (int round = 0; round < 6; round++) begin
      int unsigned channel = $urandom % Channels;
      longint epoch = next_epoch(channel);
      withhold[channel] = 1'b1;
      wait_sample(epoch + 2);
      queue_slew(channel, 64'sd1 << 31, GenCurrent, now_sample);
      queue_random_start(channel, random_modulation(), now_sample + 3);
      wait_sample(now_sample + 30);
      withhold[channel] = 1'b0;
      if (model[channel].hold_full) dump_reads.push_back(channel);
      drain(100);
    end
    // start chip just before the end of the code
    for (int unsigned channel = 0; channel < Channels; channel += 2) begin
      ref_code code = random_code(40, 120);
      queue_start(channel, random_words(ModBpsk1), code, 70, 0, code.length - 1, 32'hFFFF_FF00,
                  now_sample);
    end
    // a start on a TIC sample, a stop while waiting and a stop while tracking
    tic_samples[now_sample+90] = 1'b1;
    queue_start(0, random_words(ModSinBoc), random_code(40, 120), 0, now_sample + 90, 5, 0,
                now_sample);
    if (Channels > 1) begin
      queue_random_start(1, ModBpsk1, now_sample);
      queue_stop(1, now_sample + 20);
      queue_random_start(1, ModBpsk1, now_sample + 40);
    end
    queue_stop(Channels - 1, now_sample + 10);
    drain(800);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (model[channel].mode == RefIdle) queue_random_start(channel, ModBpsk1, now_sample);
    end
    drain(800);
  endtask

  // Waits until the channel's armed commit has passed its guard. Returns 0 when the
  // commit took effect first or the arm was not taken.
  task automatic wait_guarded(int unsigned channel, output bit guarded);
    int unsigned commits = model[channel].commits;
    longint limit = now_sample + 20_000;
    while (!model[channel].armed && model[channel].commits == commits && now_sample < limit) begin
      @(negedge clk);
    end
    while (model[channel].armed && model[channel].guard < CommitGuardChips && now_sample < limit) begin
      @(negedge clk);
    end
    guarded = model[channel].armed && model[channel].commits == commits;
  endtask

  task automatic commit_rounds(int unsigned channel, int rounds);
    for (int round = 0; round < rounds; round++) begin
      longint epoch;
      bit guarded;
      while (model[channel].armed || model[channel].mode != RefTrack) drain(1);
      // arm either just after an epoch or within the guard of the next one
      epoch = next_epoch(channel);
      if (round % 2 == 0) wait_sample(epoch + 1);
      else wait_sample(epoch - 20 > now_sample ? epoch - 20 : now_sample);
      queue_arm(channel, random_words(random_modulation()), random_code(40, 240), now_sample);
      wait_guarded(channel, guarded);
      if (!guarded) continue;
      // a commit, a slew and a dump in one sample period, and stale writes after it
      epoch = next_epoch(channel);
      queue_slew(channel, 64'sd1 << 30, GenCurrent, epoch - 1);
      queue_slew(channel, -(64'sd1 << 30), GenCurrent, epoch);
      queue_immediate(channel, 1'b1, $urandom, GenCurrent, epoch);
      queue_update(channel, $urandom, chip_rate(100, 900), GenCurrent, epoch);
      queue_update(channel, $urandom, chip_rate(100, 900), GenStale, epoch + 2);
      queue_immediate(channel, 1'b0, chip_rate(100, 900), GenStale, epoch + 3);
      queue_immediate(channel, 1'b0, chip_rate(100, 900), GenCurrent, epoch + 4);
      wait_sample(epoch + 6);
    end
  endtask

  task automatic test_commit();
    start_all(ModBpsk1, 1'b1);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      automatic int unsigned thread_channel = channel;
      fork
        begin
          drain(thread_channel % 17);
          commit_rounds(thread_channel, 6);
        end
      join_none
    end
    wait fork;
    drain(600);
  endtask

  task automatic slew_rounds(int unsigned channel, int rounds);
    for (int round = 0; round < rounds; round++) begin
      longint amount;
      longint epoch = next_epoch(channel);
      int unsigned kind = $urandom % 5;
      int unsigned landing = $urandom % 4;
      unique case (kind)
        0: amount = 64'sd1 << 31;
        1: amount = -(64'sd1 << 31);
        2: amount = longint'($urandom % 4 + 1) <<< 32;
        3: amount = -(longint'($urandom % 4 + 1) <<< 32);
        default: amount = longint'($signed($urandom)) <<< ($urandom % 8);
      endcase
      // land the move on the epoch sample, either side of it, or anywhere
      unique case (landing)
        0: queue_slew(channel, amount, GenCurrent, epoch);
        1: queue_slew(channel, amount, GenCurrent, epoch - 1);
        2: queue_slew(channel, amount, GenCurrent, epoch + 1);
        default: queue_slew(channel, amount, $urandom % 4 == 0 ? GenStale : GenCurrent, now_sample);
      endcase
      if ($urandom % 6 == 0)
        queue_immediate(channel, 1'b0, chip_rate(100, 900), GenCurrent, now_sample);
      wait_sample(epoch + 2 + $urandom % 40);
    end
  endtask

  task automatic test_slew();
    start_all(ModBpsk1, 1'b1);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      automatic int unsigned thread_channel = channel;
      fork
        slew_rounds(thread_channel, 12);
      join_none
    end
    wait fork;
    // slews near the limits of the remainder
    queue_slew(0, SlewHigh, GenCurrent, now_sample);
    queue_slew(0, SlewHigh, GenCurrent, now_sample);
    drain(300);
    queue_slew(0, SlewLow, GenCurrent, now_sample);
    queue_slew(0, SlewLow, GenCurrent, now_sample);
    queue_slew(0, SlewLow, GenCurrent, now_sample);
    drain(1500);
  endtask

  task automatic test_blank();
    blank_percent = 30;
    start_all(ModBpsk1, 1'b1);
    random_updates(20, 0);
    drain(5000);
  endtask

  task automatic test_tic();
    longint epoch;
    start_all(ModBpsk1, 1'b1);
    for (int round = 0; round < 40; round++) begin
      tic_samples[now_sample+20+$urandom%20] = 1'b1;
      drain(45);
    end
    // TICs on the epoch of channel 0, one sample before and one after
    for (int offset = -1; offset <= 1; offset++) begin
      epoch = next_epoch(0);
      if (epoch < now_sample + 4) begin
        drain(10);
        epoch = next_epoch(0);
      end
      tic_samples[epoch+offset] = 1'b1;
      wait_sample(epoch + 30);
    end
    // TICs around a commit epoch and a dry-run epoch
    queue_arm(0, random_words(ModBpsk1), random_code(40, 100), now_sample);
    while (!model[0].armed || model[0].guard < CommitGuardChips) @(negedge clk);
    epoch = next_epoch(0);
    tic_samples[epoch] = 1'b1;
    wait_sample(epoch + 30);
    queue_random_start(0, ModBpsk1, now_sample);
    while (model[0].mode != RefDry) @(negedge clk);
    epoch = next_epoch(0);
    tic_samples[epoch] = 1'b1;
    tic_samples[epoch+25] = 1'b1;
    drain(1000);
  endtask

  task automatic test_boc();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      svr_chan_words_t words;
      ref_code code = random_code(40, 160);
      words = random_words(svr_mod_e'(channel % 4));
      if (channel % 8 >= 4) begin
        words.offsets.very = 13'd2048;
        words.offsets.early_late = 13'd683;
      end
      if (channel % 3 == 2) begin
        words.offsets.very = 13'd8191;
        words.offsets.early_late = 13'd4096;
      end
      queue_start(channel, words, code, 64 + channel % 9, 0, $urandom % code.length, $urandom, 2);
    end
    wait_tracking();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      svr_chan_words_t words = random_words(ModCboc);
      words.sinboc_replica = channel % 2 == 0;
      queue_arm(channel, words, random_code(40, 160), now_sample + 200);
    end
    drain(2500);
  endtask

  task automatic test_overrun();
    start_all(ModBpsk1, 1'b1);
    // hold off the reads of some channels across several epochs
    for (int unsigned channel = 1; channel < Channels; channel += 2) withhold[channel] = 1'b1;
    if (Channels == 3) withhold[2] = 1'b1;
    drain(1500);
    // A read of a full holding register at every offset from the slot clock of an
    // epoch sample, from two clocks before it to six after. Reads up to one clock
    // after the slot clock free the register for that epoch's dump, later ones do not.
    for (int offset = -2; offset <= 6; offset++) begin
      int unsigned channel = offset % 2 == 0 ? 1 : Channels - 1;
      longint epoch;
      withhold[channel] = 1'b1;
      while (!model[channel].hold_full) drain(1);
      epoch = next_epoch(channel);
      while (epoch < now_sample + 4) begin
        drain(1);
        epoch = next_epoch(channel);
      end
      timed_read[channel] = SlotsPerSample * epoch + channel % SlotsPerSample + offset;
      wait_sample(epoch + 3);
      races_checked++;
    end
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (withhold[channel] && model[channel].hold_full) dump_reads.push_back(channel);
      withhold[channel] = 1'b0;
    end
    drain(500);
  endtask

  task automatic test_limits();
    svr_chan_words_t words = random_words(ModCboc);
    ref_code code = new(1023, 1'b0);
    ref_code long_code = new(1023, 1'b1);
    int unsigned dumps;
    words.band = 1'b0;
    words.carr_inc = '0;
    words.sinboc_replica = 1'b0;
    words.code_inc = chip_rate(25, 25);
    // band 0 follows the prompt of channel 0 and turns against it late in the code
    follow_channel = 0;
    follow_turn = 850;
    blank_percent = 0;
    queue_start(0, words, code, 70, 0, 1000, 0, 2);
    words = random_words(ModBpsk1);
    words.band = 1'b0;
    words.code_inc = chip_rate(15, 15);
    queue_start(1, words, long_code, 70, 0, 1010, 0, 2);
    for (int unsigned channel = 2; channel < Channels; channel++) begin
      queue_random_start(channel, ModBpsk1, 4 + channel % 7);
    end
    wait_tracking();
    while (model[0].saturations == 0) drain(1);
    // a whole integration of channel 1 blanked, past the range of the count
    blank_all = 1'b1;
    dumps = model[1].dumps;
    while (model[1].dumps < dumps + 2) drain(1);
    blank_all = 1'b0;
    drain(200);
  endtask

  function automatic bit losses_passed();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (lose_index[channel] >= 0 || model[channel].lost_word[0] >= 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_miss();
    ref_code shared = new(code_length(200, 239), 1'b1);
    svr_chan_words_t words = random_words(ModBpsk1);
    longint at = now_sample + 90;
    words.band = 1'b0;
    words.code_inc = chip_rate(400, 600);
    // slot 1 of every engine runs the same code from the same sample, so their
    // lost words miss in the same clocks
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (channel % SlotsPerSample == 1) begin
        queue_start(channel, words, shared, 0, at, 5, 0, now_sample);
      end else begin
        ref_code code = new(code_length(200, 239), 1'($urandom));
        queue_start(channel, random_words(ModBpsk1), code, 70, 0, $urandom % code.length, $urandom,
                    now_sample);
      end
    end
    wait_tracking();
    drain(100);
    lose_index[Channels-1] = 5;
    drain(700);
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      lose_index[SlotsPerSample*engine+1] = 4;
    end
    drain(700);
    // end only after every loss has passed, so no miss is left uncounted
    while (!losses_passed()) drain(1);
    drain(20);
  endtask

  // W1: arms while the old code's words are in flight on a slow port
  task automatic rearm_rounds(int unsigned channel, int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned commits;
      longint limit;
      svr_chan_words_t words;
      while (model[channel].armed || model[channel].mode != RefTrack) drain(1);
      if (round % 3 == 0) begin
        // arm as the earliest arm enters the last word but one, when the old word 0 is asked for
        int unsigned last = model[channel].code.words();
        int ahead = model[channel].samples_to_chip(last > 2 ? (last - 2) * CodeWordW - 1 : 0, 20_000);
        if (ahead > 0) wait_sample(stepped[channel] + 1 + ahead);
      end else begin
        drain($urandom % 150);
      end
      if (model[channel].armed || model[channel].mode != RefTrack) continue;
      words = random_words(random_modulation());
      words.code_inc = chip_rate(200, 500);
      commits = model[channel].commits;
      queue_arm(channel, words, random_code(40, 240), now_sample);
      if (round % 3 == 1) begin
        // a re-arm inside the guard
        drain(4 + $urandom % 30);
        if (model[channel].armed) queue_arm(channel, words, random_code(40, 240), now_sample);
      end
      limit = now_sample + 5000;
      while (model[channel].commits == commits && now_sample < limit) drain(1);
    end
  endtask

  task automatic test_rearm();
    latency_low = 8;
    latency_high = 40;
    ready_percent = 30;
    stale_percent = 4;
    rounds_on_every_channel(RoundsRearm, 9, 100, 240, 200, 500);
  endtask

  // W2: a lone start on an idle engine, then starts while words are in flight
  task automatic test_landing();
    ref_code code = new(code_length(100, 199), 1'b1);
    ready_percent = 100;
    latency_low = 1;
    latency_high = 1;
    queue_start(0, random_words(ModBpsk1), code, StartLead, 0, $urandom % code.length, $urandom, 2);
    while (model[0].mode != RefTrack) drain(1);
    drain(400);
    latency_low = 10;
    latency_high = 60;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      ref_code other = new(code_length(100, 239), 1'($urandom));
      queue_start(channel, random_words(random_modulation()), other, StartLead + $urandom % 8, 0,
                  $urandom % other.length, $urandom, now_sample + channel % 5);
    end
    wait_tracking();
    drain(1500);
  endtask

  function automatic ref_code gold_code();
    ref_code code = new(1023, 1'b1);
    code.gold = '{1, 1};
    return code;
  endfunction

  // W3: three Gold channels of one engine armed together at BPSK(10), each
  // commit exactly G chips after its arm, and a start at the least lead
  task automatic test_gold();
    ref_code code = gold_code();
    ref_code restart;
    svr_chan_words_t words = random_words(ModBpsk10);
    int unsigned commits[SlotsPerSample];
    longint at;
    gold_mode = 1'b1;
    ready_percent = 100;
    words.code_inc = chip_rate(312, 313);
    words.band = 1'b0;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      if (channel < SlotsPerSample) queue_start(channel, words, code, 0, now_sample + 80, 1000, 0, now_sample);
      else queue_random_start(channel, ModBpsk1, now_sample);
    end
    wait_tracking();
    drain(200);
    do begin
      int ahead = model[0].samples_to_chip(code.length - CommitGuardChips, 20_000);
      at = stepped[0] + 1 + ahead;
      if (at < now_sample + 3) drain(20);
    end while (at < now_sample + 3);
    for (int unsigned channel = 0; channel < SlotsPerSample; channel++) begin
      svr_chan_words_t next = random_words(ModBpsk10);
      ref_code next_code = gold_code();
      next.code_inc = chip_rate(312, 313);
      commits[channel] = model[channel].commits;
      queue_arm(channel, next, next_code, at);
    end
    wait_sample(at + 1);
    wait_sample(next_epoch(0) + 2);
    for (int unsigned channel = 0; channel < SlotsPerSample; channel++) begin
      if (model[channel].commits != commits[channel] + 1) begin
        fail($sformatf("channel %0d did not commit at the epoch %0d chips after its arm", channel,
                       CommitGuardChips));
      end
    end
    restart = gold_code();
    queue_start(1, words, restart, StartLead, 0, 1022, 0, now_sample);
    drain(3000);
  endtask

  // Three Gold channels of one engine started together at the least lead, on
  // a generator that takes 16 to 19 clocks a word. Only word 0 of both
  // components reaches every channel before its first epoch when the engine
  // asks for the words 0 ahead of the words 1.
  task automatic test_goldstart();
    svr_chan_words_t words = random_words(ModBpsk10);
    gold_mode = 1'b1;
    gold_low = 16;
    gold_high = 19;
    words.code_inc = chip_rate(312, 313);
    words.band = 1'b0;
    for (int unsigned channel = SlotsPerSample; channel < Channels; channel++) begin
      queue_random_start(channel, ModBpsk1, now_sample);
    end
    for (int round = 0; round < 4; round++) begin
      for (int unsigned channel = 0; channel < SlotsPerSample; channel++) begin
        ref_code code = gold_code();
        queue_start(channel, words, code, StartLead, 0, 1021 + $urandom % 2, 0, now_sample);
      end
      if (round == 0) wait_tracking();
      drain(700 + $urandom % 200);
    end
    drain(4000);
  endtask

  // Negative slews on a slow code with slow words. The step of a negative
  // slew is clamped at the code increment, so the earliest arm stops at a
  // word boundary but never re-enters the word behind it.
  task automatic backslew_rounds(int unsigned channel, int rounds);
    for (int round = 0; round < rounds; round++) begin
      longint epoch = next_epoch(channel);
      longint amount = -(longint'($urandom % 64 + 1) <<< 28);
      queue_slew(channel, amount, GenCurrent, epoch - 1 + $urandom % 3);
      wait_sample(epoch + 2 + $urandom % 40);
    end
  endtask

  task automatic test_backslew();
    latency_low = 40;
    latency_high = 120;
    rounds_on_every_channel(RoundsBackslew, 4, 128, 160, 31, 32);
  endtask

  // Every channel starts on a BPSK(1) code of the given length and chip rate,
  // then runs its rounds in a thread of its own.
  task automatic rounds_on_every_channel(rounds_e kind, int rounds, int unsigned shortest,
                                         int unsigned longest, int unsigned milli_low,
                                         int unsigned milli_high);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      svr_chan_words_t words = random_words(ModBpsk1);
      ref_code code = random_code(shortest, longest);
      words.code_inc = chip_rate(milli_low, milli_high);
      queue_start(channel, words, code, 70, 0, $urandom % code.length, $urandom,
                  now_sample + 4 + channel % 7);
    end
    wait_tracking();

    for (int unsigned channel = 0; channel < Channels; channel++) begin
      automatic int unsigned thread_channel = channel;
      fork
        if (kind == RoundsRearm) rearm_rounds(thread_channel, rounds);
        else backslew_rounds(thread_channel, rounds);
      join_none
    end
    wait fork;
    drain(600);
  endtask

  // W4: armed notices well behind their commands
  task automatic test_late();
    notice_low = 60;
    notice_high = 120;
    start_all(ModBpsk1, 1'b1);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      automatic int unsigned thread_channel = channel;
      fork
        begin
          drain(thread_channel % 17);
          commit_rounds(thread_channel, 4);
        end
      join_none
    end
    wait fork;
    for (int unsigned channel = 0; channel < Channels; channel += 2) begin
      queue_random_start(channel, random_modulation(), now_sample);
    end
    drain(600);
  endtask

  // Codes whose last word holds two or three chips, so the latest arm can
  // still be two words behind the earliest one after the wrap. Five-word codes
  // of that kind leave no ring entry outside the words the arms read and the
  // next one.
  function automatic ref_code short_word_code();
    int unsigned lengths[5] = '{130, 131, 322, 323, 354};
    ref_code code = new(lengths[$urandom%5], 1'($urandom));
    return code;
  endfunction

  function automatic svr_chan_words_t short_word_words();
    svr_chan_words_t words = random_words(random_modulation());
    int unsigned early_late[4] = '{2048, 4096, 7700, 8191};
    words.code_inc = chip_rate(100, 375);
    words.offsets.very = $urandom % 2 == 0 ? 13'd7700 : 13'd8191;
    words.offsets.early_late = $urandom % 3 == 0 ? ArmOffW'($urandom % 8192) :
        ArmOffW'(early_late[$urandom%4]);
    return words;
  endfunction

  // Two wraps of the current code, then a commit onto another such code.
  task automatic shortword_rounds(int unsigned channel, int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned commits = model[channel].commits;
      longint limit;
      for (int wrap = 0; wrap < 2; wrap++) wait_sample(next_epoch(channel) + 1);
      queue_arm(channel, short_word_words(), short_word_code(), now_sample);
      limit = now_sample + 20_000;
      while (model[channel].commits == commits && now_sample < limit) drain(1);
      if (model[channel].commits == commits) fail($sformatf("channel %0d did not commit", channel));
    end
    for (int wrap = 0; wrap < 2; wrap++) wait_sample(next_epoch(channel) + 1);
  endtask

  // Every channel starts on a code of the test and runs its rounds in a thread of its own
  task automatic wrap_rounds(bit gold, int rounds);
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      ref_code code = gold ? gold_wrap_code(1'b0) : short_word_code();
      queue_start(channel, gold ? gold_wrap_words(1'b0) : short_word_words(), code, 64 + channel % 9, 0,
                  $urandom % code.length, $urandom, now_sample + channel % 5);
    end
    wait_tracking();
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      automatic int unsigned thread_channel = channel;
      fork
        if (gold) goldwrap_rounds(thread_channel, rounds);
        else shortword_rounds(thread_channel, rounds);
      join_none
    end
    wait fork;
    drain(100);
  endtask

  task automatic test_shortword();
    latency_low = 2;
    latency_high = 40;
    ready_percent = 50;
    wrap_rounds(1'b0, 4);
  endtask

  // Gold codes of five words (130 and 131 chips), and now and then of 128 or
  // 132 to 163 chips, in both components or in the pilot alone. With VE and VL
  // 6,600 to 8,191 from the prompt, the latest arm is still in word 3 when the
  // earliest enters word 0. With offsets below a chip, the earliest arm
  // crosses the 2 chips of the last word of 130 before word 1 lands. A slew
  // taken at an epoch moves or stops the code from the wrap on.
  function automatic ref_code gold_wrap_code(bit narrow);
    int unsigned pick = $urandom % 10;
    int unsigned others[4] = '{128, 132 + $urandom % 29, 162, 163};
    int unsigned length = pick < 6 ? 130 + pick % 2 : others[pick-6];
    ref_code code = new(narrow ? 130 : length, narrow || 1'($urandom));
    code.gold = '{1, 1};
    return code;
  endfunction

  function automatic logic [31:0] gold_wrap_rate();
    return $urandom % 4 == 0 ? 32'h5000_0000 : chip_rate(100, 312);
  endfunction

  function automatic svr_chan_words_t gold_wrap_words(bit narrow);
    svr_chan_words_t words = random_words(random_modulation());
    int unsigned very[4] = '{0, 6600, 8191, 6600 + $urandom % 1592};
    int unsigned early_late[5] = '{0, 2048, 4096, 8191, $urandom % 8192};
    words.code_inc = narrow ? 32'h5000_0000 : gold_wrap_rate();
    words.offsets.very = ArmOffW'(narrow ? $urandom % 4097 : very[$urandom%4]);
    words.offsets.early_late = ArmOffW'(narrow ? $urandom % 4097 : early_late[$urandom%5]);
    return words;
  endfunction

  // Sample whose earliest arm is the first to read the last word of the code.
  function automatic longint last_word_entry(int unsigned channel);
    int unsigned last = (model[channel].length() - 1) / CodeWordW * CodeWordW;
    int unsigned lead = model[channel].words.offsets.very > model[channel].words.offsets.early_late ?
        model[channel].words.offsets.very : model[channel].words.offsets.early_late;
    int ahead = model[channel].samples_to_lead(last, lead, 20_000);
    return ahead < 0 ? -1 : stepped[channel] + 1 + ahead;
  endfunction

  // Slews and rate writes over two wraps, then an arm and its commit onto
  // another such code. On a narrow code (130 chips in two components, offsets
  // up to a chip, 0.3125 chip a sample) a slew keeps the code at 0.375 chip a
  // sample through the second pass, and the arm's notice is taken as the
  // earliest arm enters the last word, so that words 0 and 1 of the notice
  // hold back the requests of that entry until the next one.
  task automatic goldwrap_rounds(int unsigned channel, int rounds);
    for (int round = 0; round < rounds; round++) begin
      int unsigned commits = model[channel].commits;
      bit narrow = model[channel].length() == 130 && model[channel].words.code_inc == 32'h5000_0000;
      longint limit;
      longint at;
      for (int wrap = 0; wrap < 2; wrap++) begin
        longint epoch = next_epoch(channel);
        int unsigned kind = narrow ? 0 : $urandom % 4;
        unique case (kind)
          0: queue_slew(channel, longint'(narrow ? 32 : $urandom % 32 + 1) <<< 32, GenCurrent, epoch - 1);
          1: queue_slew(channel, -(longint'($urandom % 8 + 1) <<< 32), GenCurrent, epoch - 1);
          2: queue_immediate(channel, 1'b0, gold_wrap_rate(), GenCurrent, now_sample + $urandom % 20);
          default: ;
        endcase
        wait_sample(epoch + 1);
      end
      at = now_sample + $urandom % 40;
      if (narrow) begin
        longint entry = last_word_entry(channel);
        if (entry > now_sample + 2) at = entry - 1 + $urandom % 3;
      end
      queue_arm(channel, gold_wrap_words(round % 2 == 0), gold_wrap_code(round % 2 == 0), at);
      limit = now_sample + 20_000;
      while (model[channel].commits == commits && now_sample < limit) drain(1);
      if (model[channel].commits == commits) fail($sformatf("channel %0d did not commit", channel));
    end
    for (int wrap = 0; wrap < 3; wrap++) wait_sample(next_epoch(channel) + 1);
  endtask

  // A shared generator at 16 to 19 clocks a word, with notices close behind
  // their commands
  task automatic shared_generator(int unsigned lag);
    gold_mode = 1'b1;
    gold_low = 16;
    gold_high = 19;
    gold_lag = lag;
    notice_low = 1;
    notice_high = 3;
  endtask

  task automatic test_goldwrap();
    shared_generator(10);
    wrap_rounds(1'b1, 6);
  endtask

  // BURSTS OF NOTICES AND RESTART FLOODS
  localparam logic [31:0] FastestRate = 32'h6000_0000;

  int unsigned arms_made = 0;
  int unsigned arms_committed = 0;
  int unsigned restarts = 0;
  longint flood_clocks = 0;
  bit slewing = 1'b0;

  // Gold codes in both components, in one of them or in the single one, and
  // memory codes, of 128 to 1,100 chips or of 1,023.
  function automatic ref_code burst_code();
    int unsigned kind = $urandom % 5;
    int unsigned length = $urandom % 3 == 0 ? 1023 : code_length(128, 1100);
    ref_code code = new(length, kind != 3 && (kind != 4 || 1'($urandom)));
    unique case (kind)
      0, 3: code.gold = '{1, 1};
      1: code.gold = '{1, 0};
      2: code.gold = '{0, 1};
      default: code.gold = '{0, 0};
    endcase
    return code;
  endfunction

  function automatic ref_code flood_code();
    ref_code code = new(code_length(130, 1023), 1'b1);
    code.gold = '{1, 1};
    return code;
  endfunction

  function automatic bit gold_command(ref_code code);
    return code.gold[0] || (!code.single && code.gold[1]);
  endfunction

  function automatic svr_chan_words_t burst_words(bit fastest);
    svr_chan_words_t words = random_words(random_modulation());
    words.code_inc = fastest ? FastestRate : chip_rate(250, 375);
    return words;
  endfunction

  // First clock at or after the given one in which the channel's slot clock falls, as a sample.
  function automatic longint slot_sample(int unsigned channel, longint at_clock);
    longint slot = longint'(channel % SlotsPerSample);
    return (at_clock - slot + SlotsPerSample - 1) / SlotsPerSample;
  endfunction

  // Clocks the command port of svr_code takes for a start or arm of this code.
  function automatic int unsigned command_clocks(ref_code code);
    return gold_command(code) ? 19 + $urandom % 3 : 8 + $urandom % 3;
  endfunction

  // The channels of the other engines run memory codes within the rate of the specification.
  task automatic start_other_engines();
    for (int unsigned channel = SlotsPerSample; channel < Channels; channel++) begin
      svr_chan_words_t words = random_words(ModBpsk1);
      ref_code code = random_code(128, 400);
      words.code_inc = chip_rate(100, 375);
      queue_start(channel, words, code, 70, 0, $urandom % code.length, $urandom, now_sample + channel % 5);
    end
  endtask

  function automatic longint start_chip(ref_code code);
    return $urandom % 3 == 0 ? code.length - 1 - $urandom % 3 : $urandom % code.length;
  endfunction

  task automatic wait_running(int unsigned first, int unsigned count);
    longint limit = now_sample + 20_000;
    for (int unsigned channel = first; channel < first + count; channel++) begin
      while (model[channel].mode != RefTrack && now_sample < limit) drain(1);
      if (model[channel].mode != RefTrack) fail($sformatf("channel %0d did not reach tracking", channel));
    end
  endtask

  // Every channel of engine 0 passes the given number of its epochs.
  task automatic run_periods(int periods);
    for (int unsigned channel = 0; channel < SlotsPerSample; channel++) begin
      int unsigned target = epochs[channel] + periods;
      longint limit = now_sample + 20_000 * periods;
      while (epochs[channel] < target && now_sample < limit) drain(1);
      if (epochs[channel] < target) fail($sformatf("channel %0d passed no epoch", channel));
    end
  endtask

  task automatic wait_commit(int unsigned channel, int unsigned commits);
    longint limit = now_sample + 20_000;
    while (model[channel].commits == commits && now_sample < limit) drain(1);
    if (model[channel].commits == commits) fail($sformatf("channel %0d did not commit", channel));
    else arms_committed++;
  endtask

  // A channel of engine 0 tracking the fastest code of the specification with
  // a forward slew whose steps of 1/16 chip last beyond its next epoch.
  task automatic fastest_with_slew(int unsigned channel);
    longint limit;
    if (model[channel].mode != RefTrack || model[channel].words.code_inc != FastestRate) begin
      ref_code code = burst_code();
      queue_start(channel, burst_words(1'b1), code, StartLead + $urandom % 20, 0, start_chip(code),
                  $urandom, now_sample);
      wait_running(channel, 1);
    end
    queue_slew(channel, longint'(model[channel].length() / 6 + 8) <<< 32, GenCurrent, now_sample);
    limit = now_sample + 20_000;
    while (model[channel].remainder <= 0 && now_sample < limit) drain(1);
  endtask

  // Four to six starts and arms on engine 0, each taken as soon as the command
  // port of svr_code would take it after the one before. One channel gets two
  // or three starts, and in a round with a tracking channel its arm is one of
  // the commands.
  task automatic burst_round(bit with_track);
    int unsigned track = with_track ? $urandom % SlotsPerSample : SlotsPerSample;
    int unsigned count = 4 + $urandom % 3;
    int unsigned order[$];
    int unsigned repeated;
    longint at_clock;
    int unsigned commits = 0;

    if (with_track) begin
      fastest_with_slew(track);
      drain($urandom % 300);
      commits = model[track].commits;
    end

    // starts of every other channel, then repeats, mostly of one channel
    for (int unsigned channel = 0; channel < SlotsPerSample; channel++) begin
      if (channel != track) order.push_back(channel);
    end
    repeated = order[$urandom%order.size()];
    while (order.size() < count - with_track) begin
      int unsigned starts = 0;
      foreach (order[index]) if (order[index] == repeated) starts++;
      order.push_back(starts < 3 ? repeated : order[$urandom%(SlotsPerSample-with_track)]);
    end
    order.shuffle();
    if (with_track) order.insert($urandom % (order.size() + 1), track);

    at_clock = SlotsPerSample * (now_sample + 2);
    foreach (order[index]) begin
      int unsigned channel = order[index];
      ref_code code = burst_code();
      longint at = slot_sample(channel, at_clock);
      if (channel == track) begin
        queue_arm(channel, burst_words(1'b1), code, at);
        arms_made++;
      end else begin
        queue_start(channel, burst_words(1'b0), code, StartLead + $urandom % 24, 0, start_chip(code),
                    $urandom, at);
      end
      at_clock = SlotsPerSample * at + channel % SlotsPerSample + command_clocks(code);
    end

    // every last start runs for a few code periods
    wait_sample(at_clock / SlotsPerSample + 1);
    wait_running(0, SlotsPerSample);
    if (with_track) wait_commit(track, commits);
    run_periods(3);
  endtask

  task automatic test_burst();
    shared_generator(0);
    start_other_engines();
    for (int round = 0; round < 8; round++) burst_round(round % 2 == 1 || $urandom % 4 == 0);
  endtask

  // Forward slews that keep 1/16 chip a sample on top for most of the
  // period, and now and then one back, each taken before an epoch. The wait
  // counts the model's epochs, because the model steps a sample behind the
  // clock and an epoch sample can already be due when it is looked up.
  task automatic flood_slews(int unsigned channel);
    while (slewing) begin
      int unsigned passed = epochs[channel];
      longint amount = $urandom % 4 == 0 ? -(longint'($urandom % 8 + 1) <<< 32) :
          longint'(model[channel].length() / 7 + 4) <<< 32;
      queue_slew(channel, amount, GenCurrent, next_epoch(channel) - 1);
      while (slewing && epochs[channel] == passed) drain(1);
    end
  endtask

  // Gold service, the other engines on memory codes, and the tracking channel
  // started with its slews running
  task automatic flood_begin(int unsigned track, ref_code code, output int unsigned others[2]);
    shared_generator(0);
    start_other_engines();
    others[0] = track == 0 ? 1 : 0;
    others[1] = track == 2 ? 1 : 2;
    queue_start(track, burst_words(1'b1), code, StartLead + $urandom % 20, 0, start_chip(code),
                $urandom, now_sample);
    wait_running(track, 1);
    slewing = 1'b1;
    fork
      flood_slews(track);
    join_none
    drain($urandom % 200);
  endtask

  // One channel tracks the fastest code while the other two channels of
  // engine 0 are started again every 20 to 40 clocks. Their start samples are
  // far enough ahead that no start is reached until the flood ends.
  task automatic test_flood();
    int unsigned track = $urandom % SlotsPerSample;
    int unsigned others[2];
    int unsigned last = 2;
    int unsigned runs = 0;
    int unsigned commits;
    bit armed = 1'b0;
    longint begin_clock;
    longint arm_clock;
    longint at_clock;
    ref_code code = flood_code();

    flood_begin(track, code, others);

    commits = model[track].commits;
    begin_clock = SlotsPerSample * (now_sample + 1);
    arm_clock = begin_clock + 1500 + $urandom % 4000;
    at_clock = begin_clock;
    while (at_clock < begin_clock + 8400) begin
      int unsigned pick = $urandom % 2;
      int unsigned channel;
      longint at;
      if (last != 2 && runs >= 3) pick = 1 - last;
      runs = pick == last ? runs + 1 : 1;
      last = pick;
      channel = others[pick];
      code = burst_code();
      at = slot_sample(channel, at_clock);
      queue_start(channel, burst_words(1'b0), code, 150 + $urandom % 100, 0, start_chip(code),
                  $urandom, at);
      restarts++;
      at_clock = SlotsPerSample * at + channel % SlotsPerSample + 20 + $urandom % 19;

      // the one arm of the tracking channel takes a turn of the command port
      if (!armed && at_clock >= arm_clock) begin
        ref_code next = flood_code();
        at = slot_sample(track, at_clock);
        queue_arm(track, burst_words(1'b1), next, at);
        arms_made++;
        armed = 1'b1;
        at_clock = SlotsPerSample * at + track % SlotsPerSample + 20 + $urandom % 19;
      end

      wait_sample(at + 1);
      for (int index = 0; index < 2; index++) begin
        if (model[others[index]].mode != RefWait && model[others[index]].mode != RefIdle) begin
          fail($sformatf("channel %0d reached a start during the flood", others[index]));
        end
      end
    end
    flood_clocks = SlotsPerSample * now_sample - begin_clock;

    // the last two starts run
    wait_commit(track, commits);
    wait_running(0, SlotsPerSample);
    run_periods(3);
    slewing = 1'b0;
    wait fork;
  endtask

  // Two-component Gold codes whose last word holds 2 chips, mostly of 130,
  // 162 or 194 chips.
  function automatic ref_code near_code();
    int unsigned words = $urandom % 4 == 0 ? 4 + $urandom % 28 : 4 + $urandom % 3;
    ref_code code = new(CodeWordW * words + 2, 1'b1);
    code.gold = '{1, 1};
    return code;
  endfunction

  // The restart of a flooded channel can be taken once its last start has
  // reached its first epoch and has tracked for the samples asked.
  function automatic bit restartable(int unsigned channel, longint start_at, longint hold);
    if (start_at < 0) return 1'b1;
    return model[channel].start_sample == start_at && model[channel].mode == RefTrack &&
        stepped[channel] >= start_at + hold;
  endfunction

  // Two channels of engine 0 are started again at the least lead as soon as
  // each last start has reached its first epoch, while the third tracks the
  // fastest code and is armed now and then. The start chips lie in the last
  // three chips, so the first epoch follows the start sample within a few
  // samples. About one start in eight tracks into word 1 before its restart,
  // so that the timing of word 1 is checked as well.
  task automatic test_floodnear();
    int unsigned track = $urandom % SlotsPerSample;
    int unsigned others[2];
    longint start_at[2] = '{-1, -1};
    longint hold[2] = '{0, 0};
    int unsigned last = 1;
    int unsigned commits;
    bit arm_open = 1'b0;
    longint arm_sample;
    longint begin_clock;
    longint at_clock;
    longint limit;
    ref_code code = near_code();

    flood_begin(track, code, others);

    begin_clock = SlotsPerSample * (now_sample + 1);
    at_clock = begin_clock;
    arm_sample = now_sample + 100 + $urandom % 400;
    while (SlotsPerSample * now_sample < begin_clock + 8400 || arms_made < 2 || arm_open) begin
      int unsigned pick;
      int unsigned channel;
      longint at;
      svr_chan_words_t words;

      // the other channel when both are ready
      limit = now_sample + 20_000;
      while (!restartable(others[0], start_at[0], hold[0]) &&
             !restartable(others[1], start_at[1], hold[1]) && now_sample < limit) begin
        @(negedge clk);
      end
      if (now_sample >= limit) begin
        fail($sformatf("channels %0d and %0d did not reach their first epochs", others[0], others[1]));
        break;
      end
      pick = restartable(others[1 - last], start_at[1 - last], hold[1 - last]) ? 1 - last : last;
      last = pick;
      channel = others[pick];
      code = flood_code();
      words = burst_words(1'($urandom));
      at = slot_sample(channel, at_clock);
      if (at <= now_sample) at = now_sample + 1;
      queue_start(channel, words, code, StartLead, 0, code.length - 1 - $urandom % 3, $urandom, at);
      start_at[pick] = at + StartLead;
      hold[pick] = $urandom % 8 == 0 ? 150 + $urandom % 50 : 0;
      restarts++;
      at_clock = SlotsPerSample * at + channel % SlotsPerSample + command_clocks(code);

      // an arm of the tracking channel takes the next turn of the command port
      if (arm_open && model[track].commits != commits) begin
        arm_open = 1'b0;
        arms_committed++;
        arm_sample = now_sample + $urandom % 400;
      end
      if (!arm_open && now_sample >= arm_sample) begin
        ref_code next = $urandom % 2 == 0 ? near_code() : flood_code();
        commits = model[track].commits;
        at = slot_sample(track, at_clock);
        queue_arm(track, burst_words(1'b1), next, at);
        arms_made++;
        arm_open = 1'b1;
        at_clock = SlotsPerSample * at + track % SlotsPerSample + command_clocks(next);
      end

      wait_sample(at + 1);
    end
    flood_clocks = SlotsPerSample * now_sample - begin_clock;

    // the last starts run
    wait_running(0, SlotsPerSample);
    run_periods(3);
    slewing = 1'b0;
    wait fork;
  endtask

  // No command of the channel waits in its queue or between the engine and the model.
  function automatic bit settled(int unsigned channel);
    if (cmd_queue[channel].size() > 0) return 1'b0;
    foreach (cmd_taken[index]) begin
      if (cmd_taken[index] != null && cmd_taken[index].cmd.channel == ChannelW'(channel)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_mixed();
    blank_percent = 5;
    start_all(ModBpsk1, 1'b1);
    for (int round = 0; round < 300; round++) begin
      int unsigned channel = $urandom % Channels;
      int unsigned kind = $urandom % 10;
      unique case (kind)
        0:
        if (model[channel].mode == RefTrack && !model[channel].armed && settled(channel)) begin
          queue_arm(channel, random_words(random_modulation()), random_code(40, 240), now_sample);
        end
        1:
        queue_slew(channel, longint'($signed($urandom)) <<< ($urandom % 4), GenCurrent, now_sample);
        2: if ($urandom % 4 == 0) queue_random_start(channel, random_modulation(), now_sample);
        3:
        if ($urandom % 8 == 0) begin
          queue_stop(channel, now_sample);
          queue_random_start(channel, random_modulation(), now_sample + 50);
        end
        4: tic_samples[now_sample+25+$urandom%10] = 1'b1;
        5: queue_immediate(channel, 1'(($urandom)), chip_rate(100, 900), GenCurrent, now_sample);
        default:
        queue_update(channel, $urandom, chip_rate(100, 900),
                     $urandom % 8 == 0 ? GenStale : GenCurrent, now_sample);
      endcase
      drain(1 + $urandom % 12);
    end
    drain(1500);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bpsk";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      model[channel] = new(channel);
      stepped[channel] = -1;
      epochs[channel] = 0;
      withhold[channel] = 1'b0;
      issued_stamp[channel] = '0;
      entry_stamp[channel] = '{'0, '0};
      lose_index[channel] = -1;
      timed_read[channel] = -1;
    end
    for (int index = 0; index < 4; index++) begin
      cmd_taken[index] = null;
      upd_taken[index] = null;
      rsp_expected[index].valid = 1'b0;
      dump_pending[index] = 1'b0;
      snap_pending[index] = 1'b0;
      pulse_overrun[index] = 1'b0;
      pulse_saturation[index] = 1'b0;
      pulse_miss[index] = 1'b0;
    end
    foreach (blank_burst[band]) blank_burst[band] = 0;
    for (int unsigned engine = 0; engine < Engines; engine++) begin
      credits[engine] = LandingWords;
      generator_free[engine] = 0;
    end

    drive_reset();
    repeat (ResetCycles) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    wait_sample(4);

    unique case (test_name)
      "bpsk": test_bpsk();
      "start": test_start();
      "commit": test_commit();
      "slew": test_slew();
      "blank": test_blank();
      "tic": test_tic();
      "boc": test_boc();
      "overrun": test_overrun();
      "limits": test_limits();
      "miss": test_miss();
      "mixed": test_mixed();
      "rearm": test_rearm();
      "landing": test_landing();
      "gold": test_gold();
      "goldstart": test_goldstart();
      "backslew": test_backslew();
      "late": test_late();
      "shortword": test_shortword();
      "goldwrap": test_goldwrap();
      "burst": test_burst();
      "flood": test_flood();
      "floodnear": test_floodnear();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // let every read finish
    while (dump_reads.size() > 0 || snap_reads.size() > 0) @(negedge clk);
    repeat (8) @(negedge clk);

    if (window_misses_o != 16'(misses_expected)) begin
      fail($sformatf("window miss count %0d, model %0d", window_misses_o, misses_expected));
    end
    if (dumps_checked == 0 || events_checked == 0) fail("nothing was checked");
    if (test_name == "overrun" && (drops_expected == 0 || races_checked != 9)) begin
      fail($sformatf("overrun: %0d drops, %0d read offsets", drops_expected, races_checked));
    end
    if (test_name == "limits" && (saturations_seen == 0 || full_blank_dumps == 0 || sticky_dumps == 0)) begin
      fail($sformatf(
           "limits not reached: %0d saturations, %0d fully blanked, %0d sticky",
           saturations_seen,
           full_blank_dumps,
           sticky_dumps
           ));
    end
    if (gold_misses != 0) fail($sformatf("%0d Gold misses", gold_misses));
    if ((test_name == "commit" || test_name == "shortword" || test_name == "goldwrap") &&
        commits_seen == 0) begin
      fail("no commit took effect");
    end
    if (test_name == "tic" && snaps_checked == 0) fail("no snapshot was read");
    if (test_name == "miss" && (misses_expected == 0 || words_lost != Engines + 1)) begin
      fail($sformatf("miss: %0d words lost, %0d misses", words_lost, misses_expected));
    end
    if (test_name != "miss" && misses_expected != 0) fail("a window miss outside the miss test");
    if (test_name == "rearm" && (stale_sent == 0 || commits_seen == 0)) fail("rearm: nothing stale or no commit");
    if ((test_name == "burst" || test_name == "flood" || test_name == "floodnear") &&
        (arms_made == 0 || arms_committed != arms_made)) begin
      fail($sformatf("%0d arms, %0d committed", arms_made, arms_committed));
    end
    if ((test_name == "flood" || test_name == "floodnear") && flood_clocks < 8000) begin
      fail($sformatf("flood of %0d clocks", flood_clocks));
    end
    if (test_name == "floodnear" && arms_made < 2) fail($sformatf("%0d arms in the flood", arms_made));

    $display(
        "SUMMARY test %s engines %0d seed %0d: %0d events, %0d dumps, %0d snapshots, %0d responses (%0d stale), %0d commits, %0d drops, %0d saturations, %0d misses, %0d words (%0d stale, %0d lost), %0d requests dropped, %0d Gold misses, %0d restarts in %0d clocks",
        test_name, Engines, seed, events_checked, dumps_checked, snaps_checked, responses_checked,
        stale_updates, commits_seen, drops_expected, saturations_seen, misses_expected,
        words_served, stale_sent, words_lost, requests_dropped, gold_misses, restarts, flood_clocks);
    $display("EXPECT a_no_overrun %0d", drops_expected);
    $display("EXPECT a_window_word_present %0d", misses_expected);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

endmodule
