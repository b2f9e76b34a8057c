// Chip window refill of one engine.
module svr_corr_window
  import svr_pkg::*;
#(
    parameter  type         window_t     = svr_chip_window_t,
    parameter  type         word_tag_t   = svr_word_tag_t,
    parameter  type         word_t       = svr_word_t,
    parameter  type         code_armed_t = svr_code_armed_t,
    localparam int unsigned Slots        = SlotsPerSample,
    localparam int unsigned LengthW      = ChipW + 1
) (
    input logic clk,
    input logic rst_n,

    // STAGE 0
    input logic    [       SlotW-1:0] slot_s0_i,
    /* verilator lint_off UNUSEDSIGNAL */  // stage 0 reads the wanted words and the assignment state
    input window_t                    window_s0_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // STAGE 1
    input logic    [       SlotW-1:0] slot_s1_i,
    /* verilator lint_off UNUSEDSIGNAL */  // stage 1 reads the ring, stamps and live bits
    input window_t                    window_s1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [     LengthW-1:0] length_s1_i,
    input logic                       track_s1_i,
    input logic    [CodeWordIdxW-1:0] lead_s1_i,    // word of the earliest arm
    input logic    [CodeWordIdxW-1:0] trail_s1_i,   // word of the latest arm

    // STAGE 2
    input  logic    [SlotW-1:0] slot_s2_i,
    input  window_t             window_s2_i,
    input  logic                switch_s2_i,   // the pending code becomes current after this sample
    input  logic                restart_s2_i,  // a start or stop command is applied in this sample
    input  logic                start_far_s2_i,  // a start waits more than StartLead samples ahead
    output window_t             window_o,

    // CODE WORDS
    output logic        word_req_valid_o,
    input  logic        word_req_ready_i,
    output word_tag_t   word_req_o,
    input  logic        word_valid_i,
    input  word_t       word_i,
    output logic        word_credit_o,
    input  logic        armed_valid_i,
    input  code_armed_t armed_i
);

  localparam int unsigned WordsW = CodeWordIdxW + 1;
  localparam int unsigned BitW = $clog2(CodeWordW);
  localparam int unsigned Comps = 2;
  localparam int unsigned Needed = 4;  // words the arms read or will read next
  // Two queued requests per channel and component, because those made at the
  // old code's wrap are still queued when the new code's follow at a commit.
  localparam int unsigned QueueDepth = WordQueueDepth / 2;
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);

  // Due times in clocks at the fastest code (0.4375 chip a sample), each less
  // the service of a Gold word: a start's word 0 by its first epoch at the
  // least lead, an arm's word 0 by the end of the commit guard, a word 1 one
  // word after its word 0, and a current word within the 34 chips before an
  // arm can read it. Both components of a current word share the due time
  // of the entry that asks for them.
  localparam logic [WordDueW-1:0] DueFirst = WordDueW'(120);
  localparam logic [WordDueW-1:0] DueArmFirst = WordDueW'(390);
  localparam logic [WordDueW-1:0] DueSecond = WordDueW'(218);  // after the word 0
  localparam logic [WordDueW-1:0] DueCurrent = WordDueW'(205);

  function automatic logic earlier(logic [WordDueW-1:0] due, logic [WordDueW-1:0] other);
    logic [WordDueW-1:0] difference;
    difference = due - other;
    return difference[WordDueW-1];
  endfunction

  // LANDING BUFFER
  word_t [LandingWords-1:0] landing_q;
  logic  [LandingWords-1:0] landing_valid_q;
  logic  [LandingWords-1:0] landing_fill;
  logic  [LandingWords-1:0] landing_free;

  always_comb begin
    landing_fill = '0;
    for (int unsigned entry = 0; entry < LandingWords; entry++) begin
      if (word_valid_i && !landing_valid_q[entry] && landing_fill == '0) begin
        landing_fill[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < LandingWords; entry++) begin
      if (landing_fill[entry]) begin
        landing_q[entry] <= word_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_valid_q <= '0;
      word_credit_o <= 1'b0;
    end else begin
      landing_valid_q <= (landing_valid_q & ~landing_free) | landing_fill;
      word_credit_o <= |landing_free;
    end
  end

  // ARMED NOTICES
  // A notice waits in its slot's register for the channel's next stage-2
  // clock. A newer notice of the same slot replaces it, because the words of
  // the older one would be stale.
  code_armed_t             notice_q      [Slots];
  logic        [Slots-1:0] notice_valid_q;
  logic                    notice_take;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot was decoded on arrival
  code_armed_t             notice;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    notice_take = 1'b0;
    notice = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (slot_s2_i == SlotW'(slot)) begin
        notice_take = notice_valid_q[slot];
        notice = notice_q[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (armed_valid_i && armed_i.slot == SlotW'(slot)) begin
        notice_q[slot] <= armed_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (armed_valid_i && armed_i.slot == SlotW'(slot)) begin
          notice_valid_q[slot] <= 1'b1;
        end else if (notice_take && slot_s2_i == SlotW'(slot)) begin
          notice_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  // STAGE 1 LANDING CHOICE
  logic [LandingWords-1:0] pick_s1;
  word_t                   landed_s1;
  logic [ WordsW-1:0]      words_s1;
  logic                    to_first_s1;
  logic                    to_ring_s1;
  logic [WinWords-1:0]     victim_s1;

  always_comb begin
    pick_s1   = '0;
    landed_s1 = '0;
    for (int unsigned entry = 0; entry < LandingWords; entry++) begin
      if (landing_valid_q[entry] && landing_q[entry].tag.slot == slot_s1_i && pick_s1 == '0) begin
        pick_s1[entry] = 1'b1;
        landed_s1 = landing_q[entry];
      end
    end
    words_s1 = WordsW'(length_s1_i[LengthW-1:BitW]) + WordsW'(|length_s1_i[BitW-1:0]);
    to_first_s1 = |pick_s1 && landed_s1.tag.bank == BankPending && window_s1_i.next_known &&
        landed_s1.tag.stamp == window_s1_i.next_stamp && landed_s1.tag.index < CodeWordIdxW'(2);
    to_ring_s1 = |pick_s1 && !to_first_s1 && landed_s1.tag.stamp == window_s1_i.stamp &&
        victim_s1 != '0;
  end

  // The landing word may replace any entry outside the words from the latest
  // arm's through two ahead of the earliest arm's. Across a last word of two
  // or three chips the latest arm can be two words behind. The word two ahead
  // is then not kept, because its request waits until the latest arm catches
  // up, so four entries always hold the kept words. An entry of the same word
  // comes first, then an empty one. A word that finds no such entry came too
  // late for its pass and is dropped.
  logic [Needed-1:0][CodeWordIdxW-1:0] needed_s1;  // one behind the earliest arm to two ahead
  logic                                defer_s1;   // the latest arm is two words behind

  always_comb begin
    logic [CodeWordIdxW-1:0] last;
    logic [WordsW-1:0] next;
    logic [WordsW-1:0] plus_two;
    last = CodeWordIdxW'(words_s1 - 1'b1);
    next = WordsW'(lead_s1_i) + 1'b1;
    plus_two = WordsW'(lead_s1_i) + WordsW'(2);
    needed_s1[0] = lead_s1_i == '0 ? last : lead_s1_i - 1'b1;
    needed_s1[1] = lead_s1_i;
    needed_s1[2] = next >= words_s1 ? CodeWordIdxW'(next - words_s1) : CodeWordIdxW'(next);
    if (plus_two >= words_s1) begin
      needed_s1[3] = CodeWordIdxW'(plus_two - words_s1);
    end else begin
      needed_s1[3] = CodeWordIdxW'(plus_two);
    end
    defer_s1 = trail_s1_i != lead_s1_i && trail_s1_i != needed_s1[0];
  end

  always_comb begin
    logic [WinWords-1:0] same;
    logic [WinWords-1:0] spare;
    svr_ring_word_t [WinWords-1:0] ring;

    ring = window_s1_i.ring[landed_s1.tag.comp];
    for (int unsigned entry = 0; entry < WinWords; entry++) begin
      logic kept;
      kept = ring[entry].index == trail_s1_i || ring[entry].index == needed_s1[0] ||
          ring[entry].index == needed_s1[1] || ring[entry].index == needed_s1[2] ||
          (ring[entry].index == needed_s1[3] && !defer_s1);
      same[entry]  = ring[entry].valid && ring[entry].index == landed_s1.tag.index;
      spare[entry] = !ring[entry].valid || !kept;
    end
    victim_s1 = '0;
    for (int unsigned entry = 0; entry < WinWords; entry++) begin
      if (same[entry] && victim_s1 == '0) victim_s1[entry] = 1'b1;
    end
    for (int unsigned entry = 0; entry < WinWords; entry++) begin
      if (!ring[entry].valid && victim_s1 == '0) victim_s1[entry] = 1'b1;
    end
    for (int unsigned entry = 0; entry < WinWords; entry++) begin
      if (spare[entry] && victim_s1 == '0) victim_s1[entry] = 1'b1;
    end
  end

  // STAGE 1 REFILL CHECK
  // Entering word k asks for word k+2 of the period, even when the ring still
  // holds it from the previous pass. A Gold stream cannot seek, so every
  // component must ask for every word of every pass in order. The entry
  // waits, and the recorded lead stays, while the latest arm is two words
  // behind or a request of the previous entry is not yet queued. Words 0 and
  // 1 of a notice are queued first and can hold such a request back across a
  // last word of 2 chips.
  logic                                entering_s1;
  logic [CodeWordIdxW-1:0]             ahead_s1;
  logic [       Comps-1:0]             wanted_s1;

  always_comb begin
    entering_s1 = track_s1_i && (!window_s1_i.lead_valid || lead_s1_i != window_s1_i.lead) &&
        !defer_s1 && window_s1_i.want_ahead == '0;
    ahead_s1 = needed_s1[3];
    wanted_s1[CompPilot] = entering_s1;
    wanted_s1[CompData] = entering_s1 && !window_s1_i.single;
  end

  // STAGE 1 REGISTERS
  logic [LandingWords-1:0] pick_s2_q;
  word_t                   landed_s2_q;
  logic                    to_first_s2_q;
  logic                    to_ring_s2_q;
  logic [    WinWords-1:0] victim_s2_q;
  logic                    entering_s2_q;
  logic [CodeWordIdxW-1:0] lead_s2_q;
  logic [CodeWordIdxW-1:0] ahead_s2_q;
  logic [       Comps-1:0] wanted_s2_q;

  always_ff @(posedge clk) begin
    landed_s2_q <= landed_s1;
    victim_s2_q <= victim_s1;
    lead_s2_q <= lead_s1_i;
    ahead_s2_q <= ahead_s1;
    wanted_s2_q <= wanted_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_s2_q <= '0;
      to_first_s2_q <= 1'b0;
      to_ring_s2_q <= 1'b0;
      entering_s2_q <= 1'b0;
    end else begin
      pick_s2_q <= pick_s1;
      to_first_s2_q <= to_first_s1;
      to_ring_s2_q <= to_ring_s1;
      entering_s2_q <= entering_s1;
    end
  end

  // Every picked word leaves the buffer, written or dropped as stale.
  assign landing_free = pick_s2_q;

  // CURRENT-WORD QUEUE
  // One request per channel and sample leaves stage 2, the pilot's first.
  typedef struct packed {
    word_tag_t           tag;
    logic [WordDueW-1:0] due;
  } queued_t;

  logic [WordDueW-1:0] now_q;
  logic [   Comps-1:0] push_select;
  logic [   Comps-1:0] pushed;
  logic                queue_ready;
  logic                queue_room;
  logic [  LevelW-1:0] queue_level;
  logic                queue_valid;
  logic                queue_take;
  queued_t             queue_in;
  queued_t             queue_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Room is taken from the level alone, so the push does not wait on this
  // clock's choice of request.
  assign queue_room = queue_level != LevelW'(QueueDepth);

  always_comb begin
    push_select = '0;
    for (int unsigned comp = 0; comp < Comps; comp++) begin
      if (window_s2_i.want_ahead[comp] && push_select == '0) push_select[comp] = 1'b1;
    end
    pushed = queue_room ? push_select : '0;

    queue_in = '0;
    queue_in.tag.slot = slot_s2_i;
    queue_in.tag.comp = push_select[CompData] ? CompData : CompPilot;
    queue_in.tag.index = window_s2_i.ahead;
    queue_in.tag.bank = BankCurrent;
    queue_in.tag.stamp = window_s2_i.stamp;
    queue_in.due = window_s2_i.ahead_due;
  end

  svr_fifo #(
      .data_t     (queued_t),
      .Depth      (QueueDepth),
      .FallThrough(1'b0)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (pushed != '0),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_take),
      .out_data_o (queue_head),
      .level_o    (queue_level)
  );

  // REQUEST CANDIDATES
  // The pending and rest words of the three channels are presented straight
  // from their state in the stage registers, so a newer notice, start or stop
  // withdraws the words not yet asked for. A word asked for at stage 0 or 1
  // travels in the taken bits of the next stage until the channel's stage-2
  // write-back clears it in the state, so the stage-0 state never holds one.
  localparam int unsigned Stages = 3;
  localparam int unsigned Candidates = Stages + 1;  // the stages and the queue head
  localparam int unsigned FromQueue = Stages;

  logic      [       1:0][1:0] taken_q         [1:Stages-1];  // by stage
  logic      [       1:0]      rest_taken_q    [1:Stages-1];
  logic      [ SlotW-1:0]      stage_slot      [    Stages];
  window_t                     stage_window    [    Stages];
  logic      [       1:0][1:0] stage_taken     [    Stages];
  logic      [       1:0]      stage_rest_taken[    Stages];
  logic      [       1:0][1:0] stage_first     [    Stages];  // the word a stage candidate asks for
  logic      [       1:0]      stage_rest      [    Stages];
  logic      [Candidates-1:0]  candidate_valid;
  word_tag_t                   candidate_tag   [Candidates];
  logic      [  WordDueW-1:0]  candidate_due   [Candidates];

  // The stage-0 slot is the one after stage 1's, which keeps the port's slot
  // off the path to the queue.
  logic [SlotW-1:0] slot_after_s1;

  assign slot_after_s1 = slot_s1_i == SlotW'(Slots - 1) ? '0 : slot_s1_i + 1'b1;

  always_comb begin
    stage_slot       = '{slot_after_s1, slot_s1_i, slot_s2_i};
    stage_window     = '{window_s0_i, window_s1_i, window_s2_i};
    stage_taken      = '{'0, taken_q[1], taken_q[2]};
    stage_rest_taken = '{'0, rest_taken_q[1], rest_taken_q[2]};
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      logic [1:0][1:0] first;
      logic [1:0] rest;
      logic second;

      // A rest word goes first, then words 0 of both components, then words 1
      first = stage_window[stage].want_first & ~stage_taken[stage];
      rest = stage_window[stage].want_rest & ~stage_rest_taken[stage];
      if (notice_valid_q[stage_slot[stage]] || stage_window[stage].start_wait || rest != '0) begin
        first = '0;
      end
      stage_first[stage] = '0;
      for (int unsigned word = 0; word < 2; word++) begin
        for (int unsigned comp = 0; comp < Comps; comp++) begin
          if (first[comp][word] && stage_first[stage] == '0) stage_first[stage][comp][word] = 1'b1;
        end
      end
      second = stage_first[stage][CompPilot][1] || stage_first[stage][CompData][1];
      stage_rest[stage] = '0;
      for (int unsigned comp = 0; comp < Comps; comp++) begin
        if (rest[comp] && stage_rest[stage] == '0) stage_rest[stage][comp] = 1'b1;
      end

      candidate_valid[stage] = first != '0 || rest != '0;
      candidate_tag[stage] = '0;
      candidate_tag[stage].slot = stage_slot[stage];
      if (rest != '0) begin
        candidate_tag[stage].comp = stage_rest[stage][CompData] ? CompData : CompPilot;
        candidate_tag[stage].index = CodeWordIdxW'(1);
        candidate_tag[stage].bank = BankCurrent;
        candidate_tag[stage].stamp = stage_window[stage].stamp;
        candidate_due[stage] = stage_window[stage].rest_due;
      end else begin
        candidate_tag[stage].comp =
            stage_first[stage][CompData][0] || stage_first[stage][CompData][1] ? CompData : CompPilot;
        candidate_tag[stage].index = CodeWordIdxW'(second);
        candidate_tag[stage].bank = BankPending;
        candidate_tag[stage].stamp = stage_window[stage].next_stamp;
        candidate_due[stage] = second ? stage_window[stage].second_due : stage_window[stage].first_due;
      end
    end
  end

  // A queued request of a code that is no longer current is dropped at the
  // head, and one of a channel whose current code still owes its word 1 waits
  // behind it.
  /* verilator lint_off UNUSEDSIGNAL */  // stamps, live bits and the rest of the head's channel
  window_t head_window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] head_rest_taken;
  logic       head_stale;
  logic       head_behind;

  always_comb begin
    if (queue_head.tag.slot == slot_s2_i) begin
      head_window = window_s2_i;
      head_rest_taken = rest_taken_q[2];
    end else if (queue_head.tag.slot == slot_s1_i) begin
      head_window = window_s1_i;
      head_rest_taken = rest_taken_q[1];
    end else begin
      head_window = window_s0_i;
      head_rest_taken = '0;
    end
    head_stale = !head_window.live[head_window.cur] || head_window.stamp != queue_head.tag.stamp;
    head_behind = (head_window.want_rest & ~head_rest_taken) != '0;

    candidate_valid[FromQueue] = queue_valid && !head_stale && !head_behind;
    candidate_tag[FromQueue] = queue_head.tag;
    candidate_due[FromQueue] = queue_head.due;
  end

  // REQUEST CHOICE
  // The candidate due first is presented, a lower stage ahead of a higher one
  // and any stage ahead of the queue on a tie. The head is registered, so a
  // request is never replaced while it waits for ready.
  logic                  out_load;
  logic [Candidates-1:0] chosen;
  word_tag_t             request_q;

  assign out_load = !word_req_valid_o || word_req_ready_i;

  function automatic logic second_wins(logic first_valid, logic [WordDueW-1:0] first_due,
                                       logic second_valid, logic [WordDueW-1:0] second_due);
    return second_valid && (!first_valid || earlier(second_due, first_due));
  endfunction

  always_comb begin
    logic                low_second;
    logic                high_second;
    logic                low_valid;
    logic                high_valid;
    logic [WordDueW-1:0] low_due;
    logic [WordDueW-1:0] high_due;

    low_second = second_wins(candidate_valid[0], candidate_due[0], candidate_valid[1], candidate_due[1]);
    high_second = second_wins(candidate_valid[2], candidate_due[2], candidate_valid[3], candidate_due[3]);
    low_valid = candidate_valid[0] || candidate_valid[1];
    high_valid = candidate_valid[2] || candidate_valid[3];
    low_due = low_second ? candidate_due[1] : candidate_due[0];
    high_due = high_second ? candidate_due[3] : candidate_due[2];

    chosen = '0;
    if (second_wins(low_valid, low_due, high_valid, high_due)) begin
      chosen[high_second ? 3 : 2] = 1'b1;
    end else if (low_valid) begin
      chosen[low_second ? 1 : 0] = 1'b1;
    end
    if (!out_load) begin
      chosen = '0;
    end
    queue_take = queue_valid && (head_stale || chosen[FromQueue]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_req_valid_o <= 1'b0;
    end else if (out_load) begin
      word_req_valid_o <= candidate_valid != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      if (chosen[candidate]) begin
        request_q <= candidate_tag[candidate];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q[1] <= '0;
      taken_q[2] <= '0;
      rest_taken_q[1] <= '0;
      rest_taken_q[2] <= '0;
    end else begin
      taken_q[1] <= chosen[0] ? stage_first[0] : '0;
      taken_q[2] <= taken_q[1] | (chosen[1] ? stage_first[1] : '0);
      rest_taken_q[1] <= chosen[0] ? stage_rest[0] : '0;
      rest_taken_q[2] <= rest_taken_q[1] | (chosen[1] ? stage_rest[1] : '0);
    end
  end

  // ASSIGNMENT STATE
  // The live bits of the head's channel are taken from the stage that holds
  // it, after this clock's commit, start or stop. The stage-0 channel's state
  // has no change pending in this clock.
  logic [1:0] head_live;

  always_comb begin
    if (request_q.slot == slot_s2_i) begin
      head_live = window_o.live;
    end else if (request_q.slot == slot_s1_i) begin
      head_live = window_s1_i.live;
    end else begin
      head_live = window_s0_i.live;
    end
    word_req_o = request_q;
    word_req_o.chan = '{
        head_live: head_live,
        turn_slot: slot_s0_i,
        turn_cur: window_s0_i.cur,
        turn_live: window_s0_i.live,
        turn_code: window_s0_i.code
    };
  end

  // STAGE 2 WINDOW
  logic [Comps-1:0][1:0] first_landed;

  always_comb begin
    window_o = window_s2_i;

    // landing
    first_landed = '0;
    if (to_first_s2_q) begin
      first_landed[landed_s2_q.tag.comp][landed_s2_q.tag.index[0]] = 1'b1;
    end
    for (int unsigned comp = 0; comp < Comps; comp++) begin
      for (int unsigned word = 0; word < 2; word++) begin
        if (first_landed[comp][word]) begin
          window_o.first[comp][word].valid = 1'b1;
          window_o.first[comp][word].chips = landed_s2_q.chips;
        end
      end
      for (int unsigned entry = 0; entry < WinWords; entry++) begin
        if (to_ring_s2_q && !switch_s2_i && landed_s2_q.tag.comp == svr_comp_e'(comp) &&
            victim_s2_q[entry]) begin
          window_o.ring[comp][entry].valid = 1'b1;
          window_o.ring[comp][entry].index = landed_s2_q.tag.index;
          window_o.ring[comp][entry].chips = landed_s2_q.chips;
        end
      end
    end

    // commit or first epoch
    if (switch_s2_i) begin
      for (int unsigned comp = 0; comp < Comps; comp++) begin
        for (int unsigned entry = 0; entry < WinWords; entry++) begin
          if (entry < 2) begin
            window_o.ring[comp][entry].valid = window_o.first[comp][entry].valid;
            window_o.ring[comp][entry].index = CodeWordIdxW'(entry);
            window_o.ring[comp][entry].chips = window_o.first[comp][entry].chips;
          end else begin
            window_o.ring[comp][entry].valid = 1'b0;
          end
        end
        window_o.first[comp][0].valid = 1'b0;
        window_o.first[comp][1].valid = 1'b0;
      end
      window_o.stamp = window_s2_i.next_stamp;
      window_o.single = window_s2_i.next_single;
      window_o.cur = !window_s2_i.cur;
      window_o.live[window_s2_i.cur] = 1'b0;
      window_o.next_known = 1'b0;
      window_o.lead_valid = 1'b0;
    end else if (entering_s2_q) begin
      window_o.lead_valid = 1'b1;
      window_o.lead = lead_s2_q;
    end

    // requests
    // A word 1 that the switching code has not asked for becomes a word of the
    // current code, so that a later notice does not withdraw it. Its word 0
    // is asked for by then (a_first_asked).
    window_o.want_first = window_s2_i.want_first & ~taken_q[2];
    window_o.want_rest = window_s2_i.want_rest & ~rest_taken_q[2];
    if (chosen[2]) begin
      window_o.want_first = window_o.want_first & ~stage_first[2];
      window_o.want_rest = window_o.want_rest & ~stage_rest[2];
    end
    window_o.want_ahead = window_s2_i.want_ahead & ~pushed;
    if (switch_s2_i) begin
      for (int unsigned comp = 0; comp < Comps; comp++) begin
        window_o.want_rest[comp] = window_o.want_first[comp][1] && !window_o.want_first[comp][0];
      end
      window_o.rest_due = window_s2_i.second_due;
      window_o.want_first = '0;
      window_o.want_ahead = '0;
    end else if (entering_s2_q && wanted_s2_q != '0) begin
      window_o.want_ahead = wanted_s2_q;
      window_o.ahead = ahead_s2_q;
      window_o.ahead_due = now_q + DueCurrent;
    end

    // A held start's words are due from the sample that releases them
    window_o.start_wait = start_far_s2_i;
    if (window_s2_i.start_wait && !start_far_s2_i) begin
      window_o.first_due = now_q + DueFirst;
      window_o.second_due = now_q + DueFirst + DueSecond;
    end

    // notice
    // A start or stop forgets the notice of an earlier arm. The notice of a
    // start always follows the command, because svr_ctx sends a start to the
    // engine before svr_code.
    if (restart_s2_i) begin
      window_o.next_known = 1'b0;
      window_o.live = '0;
      window_o.want_first = '0;
      window_o.want_rest = '0;
      window_o.want_ahead = '0;
    end
    if (notice_take) begin
      window_o.next_stamp = notice.stamp;
      window_o.next_length = {notice.length == '0, notice.length};
      window_o.next_single = notice.single;
      window_o.next_known = 1'b1;
      window_o.first = '0;
      if (window_o.live[window_s2_i.cur]) begin
        window_o.first_due = now_q + DueArmFirst;
        window_o.second_due = now_q + DueArmFirst + DueSecond;
      end else begin
        window_o.first_due = now_q + DueFirst;
        window_o.second_due = now_q + DueFirst + DueSecond;
      end
      window_o.want_first[CompPilot] = 2'b11;
      window_o.want_first[CompData] = notice.single ? 2'b00 : 2'b11;
      // svr_code wrote the assignment that was not current in the channel's
      // last stage-0 clock, and a commit falls only in stage 2.
      window_o.live[!window_s2_i.cur] = 1'b1;
      window_o.code[!window_s2_i.cur] = notice.code_slot;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The refill check asks for a word only on entering a new one, and its
  // only record is a request not yet queued. That is safe because a negative
  // slew step is clamped at the code increment, so the lead never moves back
  // a word, and the fastest code moves less than a chip per sample.
  logic [CodeWordIdxW-1:0] lead_following;

  assign lead_following = WordsW'(window_s1_i.lead) + 1'b1 >= words_s1 ? '0 : window_s1_i.lead + 1'b1;

  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  a_lead_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_s1_i && window_s1_i.lead_valid |-> lead_s1_i == window_s1_i.lead || lead_s1_i == lead_following)
  else $error("earliest arm moved back or skipped a word");

  a_defer_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_s1_i && defer_s1 |-> lead_s1_i == '0 && WordsW'(trail_s1_i) + WordsW'(2) == words_s1)
  else $error("latest arm two words behind away from the code wrap");

  // A landing word takes the entry that holds its index, so no index is held twice.
  logic [Comps-1:0] ring_repeat;

  always_comb begin
    ring_repeat = '0;
    for (int unsigned comp = 0; comp < Comps; comp++) begin
      for (int unsigned entry = 0; entry < WinWords; entry++) begin
        for (int unsigned other = entry + 1; other < WinWords; other++) begin
          if (window_o.ring[comp][entry].valid && window_o.ring[comp][other].valid &&
              window_o.ring[comp][entry].index == window_o.ring[comp][other].index) begin
            ring_repeat[comp] = 1'b1;
          end
        end
      end
    end
  end

  a_ring_once :
  assert property (@(posedge clk) disable iff (!rst_n) ring_repeat == '0)
  else $error("window ring holds a word index twice");

  a_landing_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid_i |-> !(&landing_valid_q))
  else $error("code word returned without a free landing entry");

  // A word 0 not asked for by the first or commit epoch cannot be in the ring
  // when the arms first read it.
  logic [1:0][1:0] first_left;

  assign first_left = window_s2_i.want_first & ~taken_q[2];

  a_first_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    switch_s2_i |-> !first_left[CompPilot][0] && !first_left[CompData][0])
  else $error("word 0 not asked for by the epoch that reads it");

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pushed != '0 |-> queue_ready)
  else $error("current-word request pushed into a full queue");

  a_ahead_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    entering_s2_q && !switch_s2_i && wanted_s2_q != '0 |-> (window_s2_i.want_ahead & ~pushed) == '0)
  else $error("word request replaced before it was queued");

  // Every component asks for its words under one stamp in stream order: word
  // 0, or the word after the one asked for last.
  localparam int unsigned Stamps = 2 ** StampW;

  logic [Slots-1:0][Comps-1:0][Stamps-1:0] stream_known_q;
  logic [CodeWordIdxW-1:0] stream_next_q[Slots][Comps][Stamps];
  logic request_taken;
  logic request_in_order;

  assign request_taken = word_req_valid_o && word_req_ready_i;
  assign request_in_order = request_q.index == '0 ||
      (stream_known_q[request_q.slot][request_q.comp][request_q.stamp] &&
       stream_next_q[request_q.slot][request_q.comp][request_q.stamp] == request_q.index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_known_q <= '0;
    end else if (request_taken) begin
      stream_known_q[request_q.slot][request_q.comp][request_q.stamp] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_taken) begin
      stream_next_q[request_q.slot][request_q.comp][request_q.stamp] <= request_q.index + 1'b1;
    end
  end

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |-> request_in_order)
  else $error("word request out of its stream order");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_req_valid_o && !word_req_ready_i |=> word_req_valid_o && $stable(
      request_q
  ))
  else $error("word request withdrawn before it was taken");

  // Stage 1 holds a slot of the reset period in the first clock after reset.
  logic turn_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_known_q <= 1'b0;
    end else begin
      turn_known_q <= 1'b1;
    end
  end

  a_slot_turn :
  assert property (@(posedge clk) disable iff (!rst_n) turn_known_q |-> slot_s0_i == slot_after_s1)
  else $error("stage-0 slot does not follow the stage-1 slot");

  a_notice_apart :
  assert property (@(posedge clk) disable iff (!rst_n) notice_take |-> !switch_s2_i)
  else $error("armed notice taken in the clock of a commit");

  a_notice_slot :
  assert property (@(posedge clk) disable iff (!rst_n) armed_valid_i |-> armed_i.slot < SlotW'(Slots))
  else $error("armed notice for a slot outside the engine");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
