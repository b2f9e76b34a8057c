// Transaction-level reference model of the lock unit, written from the lock section of doc/interface.rst.
package svr_lock_ref_pkg;

  import svr_pkg::*;

  localparam int RefSets = 4;
  localparam int RefBins = 20;
  localparam int RefHistory = 128;

  typedef struct {
    bit bump_enable;
    int sync_mode;
    int bump_ratio;
    int bump_count;
    int bump_down;
    int bump_hold;
    int phase_on;
    int phase_off;
    int phase_shift;
    int code_on;
    int code_off;
    int power_shift;
    int lock_min;
    int block_len;
    int cn0_offset;
    int bit_count;
    int bit_other;
    int bit_limit;
    int sec_slot;
    int sec_comp;
    int sec_min;
  } ref_set_t;

  // Register words of one set, as the host writes them
  function automatic ref_set_t decode_set(logic [31:0] words[8]);
    ref_set_t set;
    set.bump_enable = words[0][0];
    set.sync_mode   = int'(words[0][5:4]);
    set.bump_ratio  = int'(words[1][7:0]);
    set.bump_count  = int'(words[1][15:8]);
    set.bump_down   = int'(words[1][19:16]);
    set.bump_hold   = int'(words[1][27:24]);
    set.phase_on    = int'(words[2][7:0]);
    set.phase_off   = int'(words[2][15:8]);
    set.phase_shift = int'(words[2][19:16]);
    set.code_on     = int'(words[3][7:0]);
    set.code_off    = int'(words[3][15:8]);
    set.power_shift = int'(words[3][19:16]);
    set.lock_min    = int'(words[4][7:0]);
    set.block_len   = int'(words[4][15:8]);
    set.cn0_offset  = int'(words[5][15:0]);
    set.bit_count   = int'(words[6][5:0]);
    set.bit_other   = int'(words[6][13:8]);
    set.bit_limit   = int'(words[6][23:16]);
    set.sec_slot    = int'(words[7][5:0]);
    set.sec_comp    = int'(words[7][8]);
    set.sec_min     = int'(words[7][23:16]);
    return set;
  endfunction

  // SECONDARY CODES
  // The testbench's copy of svr_code's secondary RAM.
  class ref_sec_codes;
    bit chips [CodeSlots][2] [SecChipsMax];
    int length[CodeSlots][2];
  endclass

  // LOG2 AND C/N0
  function automatic int log_table(int m);
    real value;
    value = 1024.0 * $ln(1.0 + real'(m) / 64.0) / $ln(2.0);
    return int'($floor(value + 0.5));
  endfunction

  function automatic int ref_log2(longint unsigned x);
    int e;
    longint unsigned m;
    if (x == 0) return 0;
    e = 63;
    while (x[e] == 1'b0) e--;
    if (e >= 6) m = (x >> (e - 6)) & 63;
    else m = (x << (6 - e)) & 63;
    return 1024 * e + log_table(int'(m));
  endfunction

  function automatic int ref_cn0(longint fp, longint fn, int offset);
    longint d;
    longint delta;
    longint value;
    d = fp - fn;
    if (d <= 0) return 0;
    delta = longint'(ref_log2(d)) - longint'(ref_log2(fn));
    value = ((771 * delta) >>> 10) + longint'(offset);
    if (value < 0) return 0;
    if (value > 65535) return 65535;
    return int'(value);
  endfunction

  // CHANNEL STATE
  class ref_channel;
    bit                            active;
    int                            gen;
    int                            set;
    bit                            reported;
    longint                        fd,                   fw,        fp,       fn;
    int                            count;
    bit                            pl,                   cl;
    int                            ve,                   vl,        hold,     jumps;
    bit     [RefHistory-1:0]       history;
    int                            hist_count;
    int                            counts     [RefBins];
    int                            total;
    bit                            last_sign,            have_last;
    int                            next;
    int                            sec_len;
    int                            mode,                 sec_slot,  sec_comp;
    bit                            synced,               pol,       run;
    int                            block_pos;
    bit                            res_valid,            res_pass,  res_pol;
    int                            res_offset;
    logic   [           3:0][31:0] report;
    logic   [           3:0]       status;

    function void clear();
      fd = 0;
      fw = 0;
      fp = 0;
      fn = 0;
      count = 0;
      pl = 0;
      cl = 0;
      ve = 0;
      vl = 0;
      hold = 0;
      jumps = 0;
      history = '0;
      hist_count = 0;
      total = 0;
      last_sign = 0;
      have_last = 0;
      foreach (counts[b]) counts[b] = 0;
      next = 0;
      sec_len = 0;
      mode = 0;
      sec_slot = 0;
      sec_comp = 0;
      synced = 0;
      pol = 0;
      run = 0;
      block_pos = 0;
      res_valid = 0;
      res_pass = 0;
      res_pol = 0;
      res_offset = 0;
      status = '0;
    endfunction
  endclass

  // What one entry should produce
  typedef struct {
    svr_lock_out_t out;
    bit            slew_valid;
    svr_slew_req_t slew;
    bit            sync_valid;
    svr_sync_t     sync;
    bit            search_valid;
    logic [31:0]   search_report;
  } ref_result_t;

  class ref_lock_model;
    ref_set_t     sets         [RefSets];
    ref_channel   channels     [     ];
    ref_sec_codes codes;
    int           num_channels;

    function new(int num_channels, ref_sec_codes codes);
      this.num_channels = num_channels;
      this.codes = codes;
      channels = new[num_channels];
      foreach (channels[c]) begin
        channels[c] = new();
        channels[c].clear();
        channels[c].active = 0;
        channels[c].gen = 0;
        channels[c].set = 0;
        channels[c].reported = 0;
        channels[c].report = '0;
      end
    endfunction

    function int modulus(ref_channel ch);
      if (ch.mode == 1) return RefBins;
      if (ch.mode == 2 && ch.sec_len >= 2 && ch.sec_len <= RefHistory) return ch.sec_len;
      return 1;
    endfunction

    // Some bin other than the dump's phase holds more than the limit
    function bit crowded(ref_channel ch, int ph, int limit);
      foreach (ch.counts[b]) begin
        if (b != ph && ch.counts[b] > limit) return 1;
      end
      return 0;
    endfunction

    function longint filter(longint y, longint x, int shift);
      return y + ((x - y) >>> shift);
    endfunction

    // Search over every rotation of the secondary code
    function void search(ref_channel ch, int channel, int ph, output logic [31:0] report);
      ref_set_t s = sets[ch.set];
      int       length = ch.sec_len;
      int       best_abs = -1;
      int       best_r = 0;
      int       best_c = 0;
      for (int r = 0; r < length; r++) begin
        int agree = 0;
        int score;
        for (int k = 0; k < length; k++) begin
          int j = (r - k) % length;
          if (j < 0) j += length;
          if (ch.history[k] == codes.chips[ch.sec_slot][ch.sec_comp][j]) agree++;
        end
        score = 2 * agree - length;
        if ((score < 0 ? -score : score) > best_abs) begin
          best_abs = score < 0 ? -score : score;
          best_r   = r;
          best_c   = score;
        end
      end
      ch.res_valid = 1;
      ch.res_pass = best_abs >= s.sec_min;
      ch.res_pol = best_c < 0;
      ch.res_offset = (best_r - ph + length) % length;
      report = {6'd0, ch.res_pol, ch.res_pass, 1'b0, 7'(best_r), 8'(best_abs), 2'd0, 6'(channel)};
    endfunction

    function ref_result_t process(svr_lock_in_t entry);
      ref_result_t r;
      ref_channel  ch;
      ref_set_t    s;
      bit          live;
      r = '{default: '0};
      r.out.channel = entry.channel;
      r.out.block_end = 1'b1;
      ch = channels[entry.channel];

      if (entry.reseed) begin
        ch.clear();
        ch.active = !entry.stop;
        ch.gen = int'(entry.gen);
        ch.set = int'(entry.lock_set);
        s = sets[ch.set];
        ch.mode = s.sync_mode == 3 ? 0 : s.sync_mode;
        ch.sec_slot = s.sec_slot;
        ch.sec_comp = s.sec_comp;
        ch.sec_len = codes.length[s.sec_slot][s.sec_comp];
        ch.reported = 1;
        ch.report = '0;
        ch.report[0] = {8'd0, 8'(ch.gen), 6'd0, 2'(ch.set), 2'd0, ch.active, 5'd0};
        ch.report[3] = {16'd0, 8'(ch.sec_len), 8'd0};
        return r;
      end

      live = ch.active && entry.live;
      if (!live) return r;
      s = sets[ch.set];
      begin
        longint ive = longint'($signed(entry.acc[2*ArmVe]));
        longint qve = longint'($signed(entry.acc[2*ArmVe+1]));
        longint ip = longint'($signed(entry.acc[2*ArmP]));
        longint qp = longint'($signed(entry.acc[2*ArmP+1]));
        longint ivl = longint'($signed(entry.acc[2*ArmVl]));
        longint qvl = longint'($signed(entry.acc[2*ArmVl+1]));
        longint in_ = longint'($signed(entry.acc[2*ArmN]));
        longint qn = longint'($signed(entry.acc[2*ArmN+1]));
        longint pow_ve = ive * ive + qve * qve;
        longint pow_p = ip * ip + qp * qp;
        longint pow_vl = ivl * ivl + qvl * qvl;
        longint pow_n = in_ * in_ + qn * qn;
        longint nbd = ip * ip - qp * qp;
        bit     sign = ip < 0;
        bit     enough;
        bit     jumped = 0;
        bit     early = 0;
        int     m;
        int     ph;
        int     idx;
        bit     declared = 0;
        int     limit;

        // Filters and locks
        ch.fd = filter(ch.fd, nbd, s.phase_shift);
        ch.fw = filter(ch.fw, pow_p, s.phase_shift);
        ch.fp = filter(ch.fp, pow_p, s.power_shift);
        ch.fn = filter(ch.fn, pow_n, s.power_shift);
        ch.count = ch.count < 255 ? ch.count + 1 : 255;
        enough = ch.count >= s.lock_min;
        if (!enough) ch.pl = 0;
        else if (ch.pl) ch.pl = 256 * ch.fd >= longint'(s.phase_off) * ch.fw;
        else ch.pl = 256 * ch.fd > longint'(s.phase_on) * ch.fw;
        if (!enough) ch.cl = 0;
        else if (ch.cl) ch.cl = 16 * ch.fp >= longint'(s.code_off) * ch.fn;
        else ch.cl = 16 * ch.fp > longint'(s.code_on) * ch.fn;
        r.out.cn0 = 16'(ref_cn0(ch.fp, ch.fn, s.cn0_offset));

        // Bump-jumping
        if (!s.bump_enable) begin
          ch.ve   = 0;
          ch.vl   = 0;
          ch.hold = 0;
        end else if (ch.hold > 0) begin
          ch.hold--;
          ch.ve = 0;
          ch.vl = 0;
        end else begin
          bit hit_ve = 16 * pow_ve > longint'(s.bump_ratio) * pow_p;
          bit hit_vl = 16 * pow_vl > longint'(s.bump_ratio) * pow_p;
          ch.ve = hit_ve ? (ch.ve < 255 ? ch.ve + 1 : 255) : (ch.ve > s.bump_down ? ch.ve - s.bump_down : 0);
          ch.vl = hit_vl ? (ch.vl < 255 ? ch.vl + 1 : 255) : (ch.vl > s.bump_down ? ch.vl - s.bump_down : 0);
          limit = s.bump_count > 0 ? s.bump_count : 1;
          if (ch.ve >= limit || ch.vl >= limit) begin
            jumped = 1;
            if (ch.ve >= limit && ch.vl >= limit) early = pow_ve >= pow_vl;
            else early = ch.ve >= limit;
            ch.ve = 0;
            ch.vl = 0;
            ch.hold = s.bump_hold;
            ch.jumps = ch.jumps < 255 ? ch.jumps + 1 : 255;
          end
        end

        // Epoch position and sync
        m   = modulus(ch);
        ph  = ch.next;
        idx = ph;
        if (ch.mode == 2) begin
          if (m > 1 && !ch.synced && ch.res_valid) begin
            ch.res_valid = 0;
            if (ch.res_pass) begin
              ch.synced = 1;
              declared = 1;
              idx = (ph + ch.res_offset) % m;
              ch.pol = ch.res_pol;
            end
          end
          ch.history = {ch.history[RefHistory-2:0], sign};
          ch.hist_count = ch.hist_count < 255 ? ch.hist_count + 1 : 255;
        end else if (ch.mode == 1 && !ch.synced) begin
          bit changed = ch.have_last && ch.last_sign != sign;
          if (changed) begin
            ch.counts[ph] = ch.counts[ph] < 63 ? ch.counts[ph] + 1 : 63;
            ch.total = ch.total < 255 ? ch.total + 1 : 255;
          end
          if (changed && ch.counts[ph] >= s.bit_count && !crowded(ch, ph, s.bit_other)) begin
            ch.synced = 1;
            declared = 1;
            idx = 0;
          end else if (s.bit_limit != 0 && ch.total >= s.bit_limit) begin
            foreach (ch.counts[b]) ch.counts[b] = 0;
            ch.total = 0;
          end
          ch.last_sign = sign;
          ch.have_last = 1;
        end
        ch.next = ch.synced ? idx + 1 : ph + 1;
        if (ch.next >= m) ch.next = 0;

        // Block framing
        if (!ch.synced) begin
          r.out.block_end = 1;
        end else if (!ch.run && idx != 0) begin
          r.out.block_end = 1;
        end else begin
          int k = s.block_len > 0 ? s.block_len : 1;
          int b = idx == 0 ? 0 : ch.block_pos;
          ch.run = 1;
          r.out.block_end = (b + 1 == k) || (idx + 1 == m);
          ch.block_pos = r.out.block_end ? 0 : b + 1;
        end

        // Result
        r.out.phase_lock = ch.pl;
        r.out.code_lock = ch.cl;
        r.out.bit_sync = ch.synced;
        r.out.sec_sync = ch.synced && ch.mode == 2;
        r.out.epoch_index = ch.synced ? 8'(idx) : 8'd0;
        r.out.sec_chip = r.out.sec_sync ? codes.chips[ch.sec_slot][ch.sec_comp][idx] ^ ch.pol : 1'b0;
        r.out.jumped = jumped;
        if (jumped) begin
          r.slew_valid   = 1;
          r.slew.channel = entry.channel;
          r.slew.gen     = entry.gen;
          r.slew.slew    = early ? SlewW'(64'sh8000_0000) : SlewW'(-64'sh8000_0000);
        end
        if (declared) begin
          r.sync_valid    = 1;
          r.sync.channel  = entry.channel;
          r.sync.gen      = entry.gen;
          r.sync.primary  = 8'(ch.next);
          r.sync.bit_sync = 1;
          r.sync.sec_sync = ch.mode == 2;
        end
        ch.status = {r.out.sec_sync, r.out.bit_sync, r.out.code_lock, r.out.phase_lock};
        ch.report[0] = {
          8'd0, 8'(ch.gen), 6'd0, 2'(ch.set), 2'd0, 1'b1, r.out.sec_sync && ch.pol, ch.status
        };
        ch.report[1] = {8'd0, 8'(ch.count), r.out.cn0};
        ch.report[2] = {8'(ch.jumps), 4'd0, 4'(ch.hold), 8'(ch.vl), 8'(ch.ve)};
        ch.report[3] = {8'd0, 8'(ch.total), 8'(ch.sec_len), 1'b0, 7'(r.out.epoch_index)};

        // A new search runs on this dump's history
        if (ch.mode == 2 && m > 1 && !ch.synced && ch.hist_count >= m) begin
          r.search_valid = 1;
          search(ch, int'(entry.channel), ph, r.search_report);
        end
      end
      return r;
    endfunction
  endclass

endpackage
