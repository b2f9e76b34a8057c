// Sample-level reference model of one correlator channel.
package svr_corr_ref_pkg;
  import svr_pkg::*;

  localparam longint ChipOne = 64'd1 << 32;
  localparam longint AccHigh = (64'sd1 <<< (AccW - 1)) - 1;
  localparam longint AccLow = -(64'sd1 <<< (AccW - 1));
  localparam longint SlewHigh = (64'sd1 <<< (SlewW - 1)) - 1;
  localparam longint SlewLow = -(64'sd1 <<< (SlewW - 1));
  localparam int unsigned BlankMax = (1 << BlankCountW) - 1;

  typedef enum int {
    RefIdle,
    RefWait,
    RefDry,
    RefTrack
  } ref_mode_e;

  // A code with its pilot and data chips, 1 meaning -1.
  class ref_code;
    int unsigned length;
    bit single;  // the data component is the pilot code
    bit gold[2];  // components served by a Gold stream, which cannot seek
    bit pilot[];
    bit data[];

    function new(int unsigned length, bit two_components);
      this.length = length;
      single = !two_components;
      gold = '{0, 0};
      pilot = new[length];
      data = new[length];
      foreach (pilot[chip]) begin
        pilot[chip] = 1'($urandom);
        data[chip]  = single ? pilot[chip] : 1'($urandom);
      end
    endfunction

    // Word of 32 chips as svr_code presents it. Chips past the end are noise.
    function logic [CodeWordW-1:0] word(int unsigned index);
      logic [CodeWordW-1:0] chips;
      for (int unsigned bit_index = 0; bit_index < CodeWordW; bit_index++) begin
        int unsigned chip = index * CodeWordW + bit_index;
        chips[bit_index] = chip < length ? pilot[chip] : 1'($urandom);
      end
      return chips;
    endfunction

    function logic [CodeWordW-1:0] data_word(int unsigned index);
      logic [CodeWordW-1:0] chips;
      for (int unsigned bit_index = 0; bit_index < CodeWordW; bit_index++) begin
        int unsigned chip = index * CodeWordW + bit_index;
        chips[bit_index] = chip < length ? data[chip] : 1'($urandom);
      end
      return chips;
    endfunction

    function int unsigned words();
      return (length + CodeWordW - 1) / CodeWordW;
    endfunction
  endclass

  typedef struct {
    bit valid;
    bit epoch;
    bit dump;
    bit committed;
    bit overrun;
    bit saturated;
    int unsigned chip;
  } ref_event_t;

  typedef struct {
    bit blank;
    int i;
    int q;
  } ref_sample_t;

  function automatic longint saturate(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  class ref_channel;
    int unsigned channel;

    // channel state
    ref_mode_e mode;
    bit [GenW-1:0] gen;
    bit [31:0] carr_phase;
    bit [31:0] carr_cycles;
    bit [31:0] carr_inc;
    bit [31:0] code_inc;
    longint position;  // chip * 2^32 + fraction
    ref_code code;
    longint remainder;
    longint pending;
    bit [14:0] noise;
    svr_chan_words_t words;
    bit new_code;

    // start and commit
    svr_chan_words_t staged;
    ref_code staged_code;
    longint start_sample;
    longint start_position;
    bit armed;
    int unsigned guard;

    // integration and holding register
    longint acc[NumAccs];
    int unsigned blanked;
    bit saturated;
    bit overrun;
    bit hold_full;
    svr_dump_t hold;

    // Words lost on their way to the window, by ring (0 pilot, 1 data), until
    // every arm has passed them.
    int lost_word[2];
    bit lost_seen[2];
    bit missed;  // an arm needed a lost word in the last sample

    // counts for the checks
    int unsigned dumps;
    int unsigned drops;
    int unsigned saturations;
    int unsigned commits;

    function new(int unsigned channel);
      this.channel = channel;
      mode = RefIdle;
      gen = '0;
      carr_phase = '0;
      carr_cycles = '0;
      carr_inc = '0;
      code_inc = '0;
      position = 0;
      code = null;
      staged_code = null;
      remainder = 0;
      pending = 0;
      noise = '0;
      words = '0;
      staged = '0;
      new_code = 1'b0;
      armed = 1'b0;
      guard = 0;
      hold_full = 1'b0;
      hold = '0;
      overrun = 1'b0;
      lost_word = '{-1, -1};
      lost_seen = '{0, 0};
      missed = 1'b0;
      clear_integration();
    endfunction

    function void lose(int unsigned ring, int unsigned index);
      lost_word[ring] = int'(index);
      lost_seen[ring] = 1'b0;
    endfunction

    function void forget_losses();
      lost_word = '{-1, -1};
      lost_seen = '{0, 0};
    endfunction

    function void clear_integration();
      foreach (acc[index]) acc[index] = 0;
      blanked   = 0;
      saturated = 1'b0;
    endfunction

    function bit running();
      return mode == RefDry || mode == RefTrack;
    endfunction

    function int unsigned length();
      return code == null ? 1 : code.length;
    endfunction

    function int unsigned chip();
      return int'(position >> 32);
    endfunction

    // CARRIER TABLE
    static function void carrier(int unsigned k, output int cosine, output int sine);
      int table_cos[16] = '{8, 7, 6, 3, 0, -3, -6, -7, -8, -7, -6, -3, 0, 3, 6, 7};
      int table_sin[16] = '{0, 3, 6, 7, 8, 7, 6, 3, 0, -3, -6, -7, -8, -7, -6, -3};
      cosine = table_cos[k];
      sine   = table_sin[k];
    endfunction

    // Code phase of one arm, or -1 where the arm sees no chip.
    function longint arm_phase(svr_arm_e arm);
      longint offset;
      longint phase;
      longint span = longint'(length()) * ChipOne;
      unique case (arm)
        ArmVe: offset = longint'(words.offsets.very) <<< 20;
        ArmE: offset = longint'(words.offsets.early_late) <<< 20;
        ArmL: offset = -(longint'(words.offsets.early_late) <<< 20);
        ArmVl: offset = -(longint'(words.offsets.very) <<< 20);
        default: offset = 0;
      endcase
      phase = position + offset;
      if (phase < 0) begin
        if (new_code) return -1;
        phase += span;
      end
      if (phase >= span) phase -= span;
      return phase;
    endfunction

    function int unsigned arm_ring(svr_arm_e arm);
      return arm == ArmDp && !code.single ? 1 : 0;
    endfunction

    // An arm reads a lost word.
    function bit arm_lost(svr_arm_e arm);
      longint phase = arm_phase(arm);
      int unsigned ring = arm_ring(arm);
      if (phase < 0 || lost_word[ring] < 0) return 1'b0;
      return int'((phase >> 32) / CodeWordW) == lost_word[ring];
    endfunction

    // Replica of one arm, zero where the arm sees no chip.
    function int replica(svr_arm_e arm);
      longint phase = arm_phase(arm);
      bit chip_bit;
      longint fraction;
      int sign_chip;
      int s1;
      int s6;
      int value;

      if (phase < 0) return 0;
      chip_bit = arm == ArmDp ? code.data[phase>>32] : code.pilot[phase>>32];
      fraction = phase & (ChipOne - 1);
      sign_chip = chip_bit ? -1 : 1;
      s1 = fraction >= (ChipOne >> 1) ? -1 : 1;
      s6 = ((12 * fraction) >> 32) % 2 == 0 ? 1 : -1;

      unique case (words.modulation)
        ModBpsk1, ModBpsk10: value = sign_chip;
        ModSinBoc: value = sign_chip * s1;
        default: begin
          if (words.sinboc_replica) value = 19 * sign_chip * s1;
          else if (arm == ArmDp) value = sign_chip * (19 * s1 + 6 * s6);
          else value = sign_chip * (19 * s1 - 6 * s6);
        end
      endcase

      if (arm == ArmN) begin
        value = value * (noise[14] ? -1 : 1);
      end
      return value;
    endfunction

    // Marks the misses of this sample, and ends a loss once every arm has passed its word.
    function void check_losses();
      bit reading[2] = '{0, 0};
      missed = 1'b0;
      for (int arm = 0; arm < NumArms; arm++) begin
        if (arm_lost(svr_arm_e'(arm))) begin
          missed = 1'b1;
          reading[arm_ring(svr_arm_e'(arm))] = 1'b1;
        end
      end
      for (int ring = 0; ring < 2; ring++) begin
        if (reading[ring]) lost_seen[ring] = 1'b1;
        else if (lost_seen[ring]) begin
          lost_word[ring] = -1;
          lost_seen[ring] = 1'b0;
        end
      end
    endfunction

    function void correlate(ref_sample_t sample);
      int level_i;
      int level_q;
      int cosine;
      int sine;
      int wiped_i;
      int wiped_q;

      if (sample.blank) begin
        if (blanked < BlankMax) blanked++;
        return;
      end
      level_i = 2 * sample.i + 1;
      level_q = 2 * sample.q + 1;
      carrier(carr_phase[31:28], cosine, sine);
      wiped_i = level_i * cosine + level_q * sine;
      wiped_q = level_q * cosine - level_i * sine;
      for (int arm = 0; arm < NumArms; arm++) begin
        int r = arm_lost(svr_arm_e'(arm)) ? 0 : replica(svr_arm_e'(arm));
        for (int rail = 0; rail < 2; rail++) begin
          longint total = acc[2*arm+rail] + longint'(r * (rail == 0 ? wiped_i : wiped_q));
          if (total > AccHigh || total < AccLow) saturated = 1'b1;
          acc[2*arm+rail] = saturate(total, AccLow, AccHigh);
        end
      end
    endfunction

    function void close_integration(longint sample, output bit written);
      written = 1'b0;
      if (saturated) saturations++;
      if (hold_full) begin
        overrun = 1'b1;
        drops++;
      end else begin
        foreach (acc[index]) hold.acc[index] = AccW'(acc[index]);
        hold.blanked = BlankCountW'(blanked);
        hold.saturated = saturated;
        hold.overrun = overrun;
        hold.gen = gen;
        hold.sample = SampleW'(sample);
        hold.carr_inc = carr_inc;
        hold.code_inc = code_inc;
        hold_full = 1'b1;
        overrun = 1'b0;
        written = 1'b1;
        dumps++;
      end
      clear_integration();
    endfunction

    function void take_words(svr_chan_words_t source, ref_code source_code);
      forget_losses();
      words = source;
      carr_inc = source.carr_inc;
      code_inc = source.code_inc;
      code = source_code;
    endfunction

    // One sample: steps 1 to 5 of the channel order, then the snapshot.
    function void step(longint sample, ref_sample_t band_sample[MaxBands],
                       output ref_event_t event_out);
      event_out = '{default: 0};
      missed = 1'b0;

      if (mode == RefWait && sample == start_sample) begin
        mode = RefDry;
        take_words(staged, staged_code);
        carr_phase = '0;
        carr_cycles = '0;
        position = start_position;
        remainder = 0;
        noise = 15'(channel + 1);
        armed = 1'b0;
        new_code = 1'b0;
        event_out.valid = 1'b1;
        event_out.chip = chip();
        return;
      end

      if (running()) begin
        longint step_size;
        longint moved;
        int unsigned crossed;
        bit [32:0] carr_sum;

        event_out.valid = 1'b1;
        if (mode == RefTrack) begin
          check_losses();
          correlate(band_sample[words.band]);
        end

        // advance
        step_size = slew_step(remainder);
        remainder -= step_size;
        moved   = (position & (ChipOne - 1)) + longint'(code_inc) + step_size;
        crossed = int'(moved >> 32);
        position += longint'(code_inc) + step_size;

        carr_sum = {1'b0, carr_phase} + {1'b0, carr_inc};
        if (!carr_inc[31] && carr_sum[32]) carr_cycles++;
        if (carr_inc[31] && !carr_sum[32]) carr_cycles--;
        carr_phase = carr_sum[31:0];

        if (crossed != 0) noise = {noise[13:0], noise[14] ^ noise[13]};
        if (armed) guard = guard + crossed > CommitGuardChips ? CommitGuardChips : guard + crossed;

        // epoch
        if (position >= longint'(length()) * ChipOne) begin
          position -= longint'(length()) * ChipOne;
          event_out.epoch = 1'b1;
          new_code = 1'b0;
          if (mode == RefDry) begin
            forget_losses();
            mode = RefTrack;
            new_code = 1'b1;
            event_out.committed = 1'b1;
          end else begin
            bit written;
            close_integration(sample, written);
            event_out.dump = written;
            event_out.overrun = !written;
            event_out.saturated = written && hold.saturated;
            if (armed && guard >= CommitGuardChips) begin
              take_words(staged, staged_code);
              gen++;
              remainder = 0;
              pending = 0;
              armed = 1'b0;
              new_code = 1'b1;
              event_out.committed = 1'b1;
              commits++;
            end else begin
              remainder = saturate(remainder + pending, SlewLow, SlewHigh);
              pending   = 0;
            end
          end
        end
      end
      event_out.chip = chip();
    endfunction

    function svr_snapshot_t snapshot();
      svr_snapshot_t value;
      value = '0;
      value.gen = gen;
      value.running = running();
      if (running()) begin
        value.chip = ChipW'(chip());
        value.frac = position[31:0];
        value.carr_phase = carr_phase;
        value.carr_cycles = carr_cycles;
        value.carr_inc = carr_inc;
        value.code_inc = code_inc;
      end
      return value;
    endfunction

    // COMMANDS, APPLIED AFTER THE SAMPLE IN WHICH THEY WERE TAKEN
    function void start(bit [GenW-1:0] new_gen, svr_chan_words_t start_words, ref_code start_code,
                        longint at_sample, int unsigned chip_index, bit [31:0] fraction);
      mode = RefWait;
      gen = new_gen;
      armed = 1'b0;
      new_code = 1'b0;
      remainder = 0;
      pending = 0;
      staged = start_words;
      staged_code = start_code;
      start_sample = at_sample;
      start_position = longint'(chip_index) * ChipOne + longint'(fraction);
      clear_integration();
    endfunction

    function void stop(bit [GenW-1:0] new_gen);
      mode = RefIdle;
      gen = new_gen;
      armed = 1'b0;
      new_code = 1'b0;
      remainder = 0;
      pending = 0;
      clear_integration();
    endfunction

    function void arm(svr_chan_words_t commit_words, ref_code commit_code);
      staged = commit_words;
      staged_code = commit_code;
      armed = 1'b1;
      guard = 0;
    endfunction

    function void slew(bit [GenW-1:0] command_gen, longint amount);
      if (command_gen != gen) return;
      pending = saturate(pending + amount, SlewLow, SlewHigh);
    endfunction

    function void immediate(bit [GenW-1:0] command_gen, bit carrier_word, bit [31:0] value);
      if (command_gen != gen) return;
      if (carrier_word) carr_inc = value;
      else code_inc = value;
    endfunction

    function bit update(bit [GenW-1:0] update_gen, bit [31:0] carrier, bit [31:0] rate);
      if (update_gen != gen) return 1'b0;
      carr_inc = carrier;
      code_inc = rate;
      return 1'b1;
    endfunction

    // Step taken from a slew remainder in one sample
    function longint slew_step(longint from_remainder);
      if (from_remainder < -longint'(code_inc)) return -longint'(code_inc);
      if (from_remainder > longint'(MaxSlewStep)) return longint'(MaxSlewStep);
      return from_remainder;
    endfunction

    // One sample of a probe of the code phase, wrapped at the code length. Returns 1 at the wrap.
    function bit probe_sample(inout longint probe_position, inout longint probe_remainder);
      longint step_size = slew_step(probe_remainder);
      probe_remainder -= step_size;
      probe_position += longint'(code_inc) + step_size;
      if (probe_position < longint'(length()) * ChipOne) return 1'b0;
      probe_position -= longint'(length()) * ChipOne;
      return 1'b1;
    endfunction

    // Samples until the prompt first sits on the given chip after a sample, or -1.
    function int samples_to_chip(int unsigned target, int limit);
      longint probe_position = position;
      longint probe_remainder = remainder;
      for (int count = 0; count < limit; count++) begin
        void'(probe_sample(probe_position, probe_remainder));
        if (int'(probe_position >> 32) == int'(target)) return count;
      end
      return -1;
    endfunction

    // Samples from the next one until an arm this far ahead of the prompt
    // (units of 2^-12 chip) starts a sample at the given chip or beyond, or -1.
    function int samples_to_lead(int unsigned target, int unsigned offset, int limit);
      longint probe_position = position;
      longint probe_remainder = remainder;
      for (int count = 0; count < limit; count++) begin
        if ((probe_position + (longint'(offset) <<< 20)) >>> 32 >= longint'(target)) return count;
        void'(probe_sample(probe_position, probe_remainder));
      end
      return -1;
    endfunction

    // Samples to the next prompt epoch if nothing else happens, or -1 past the limit.
    function int samples_to_epoch(int limit);
      longint probe_position = position;
      longint probe_remainder = remainder;
      for (int count = 0; count < limit; count++) begin
        if (probe_sample(probe_position, probe_remainder)) return count;
      end
      return -1;
    endfunction
  endclass

endpackage
