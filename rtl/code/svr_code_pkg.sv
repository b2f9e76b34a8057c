// Internal types of the code unit and the Gold generator step.
package svr_code_pkg;

  import svr_pkg::*;

  // DIMENSIONS
  localparam int unsigned Comps = 2;
  localparam int unsigned Entries = 2;  // assignments per channel, current and pending
  localparam int unsigned WordBitW = 5;  // chip inside a 32-chip word
  localparam int unsigned MinCodeChips = 128;
  localparam int unsigned StreamsPerEngine = SlotsPerSample * Comps * Entries;
  localparam int unsigned StreamW = 4;
  localparam int unsigned JobFanoutW = 2;  // generators fed by one copy of the job, log2

  // TABLE MEMORY
  // Slot words sit at slot x 16 + word, the secondary chips from 1,024 on.
  localparam int unsigned TableAddrW = 11;
  localparam int unsigned TableDepth = 1536;
  localparam int unsigned SlotWordW = 4;
  localparam int unsigned SecWordW = 9;
  localparam logic [TableAddrW-1:0] TableSecBase = 11'd1024;

  localparam logic [SlotWordW-1:0] WordCode = 4'd0;
  localparam logic [SlotWordW-1:0] WordPilotSec = 4'd1;
  localparam logic [SlotWordW-1:0] WordDataSec = 4'd2;
  localparam logic [SlotWordW-1:0] WordPilotSource = 4'd4;
  localparam logic [SlotWordW-1:0] WordDataSource = 4'd9;
  localparam int unsigned CompWords = 5;  // source, A taps, A init, B taps, B init

  localparam logic [RegDataW-1:0] MaskCode = 32'h0001_3FFF;
  localparam logic [RegDataW-1:0] MaskSec = 32'h0000_00FF;
  localparam logic [RegDataW-1:0] MaskSource = 32'h0001_3FFF;
  localparam logic [RegDataW-1:0] MaskTaps = 32'h0000_3FFF;
  localparam logic [RegDataW-1:0] MaskInit = 32'h3FFF_3FFF;
  localparam int unsigned FlagBit = 16;  // single in CODE, LFSR in SOURCE
  localparam int unsigned CycleLsb = 16;

  // REGISTER WINDOWS
  localparam logic [RegAddrW-1:0] SlotTableBase = 20'h0_5000;
  localparam logic [RegAddrW-1:0] SecBase = 20'h0_6000;
  localparam logic [RegAddrW-1:0] CodeMemBase = 20'h1_0000;

  // GOLD GENERATOR
  typedef struct packed {
    logic [LfsrW-1:0] taps;
    logic [LfsrW-1:0] init;
    logic             short_cycle;
    logic [LfsrW-1:0] cycle_last;   // short cycle minus one
  } svr_code_lfsr_reg_t;

  typedef struct packed {
    svr_code_lfsr_reg_t a;
    svr_code_lfsr_reg_t b;
  } svr_code_lfsr_desc_t;

  typedef struct packed {
    logic [LfsrW-1:0] a;
    logic [LfsrW-1:0] b;
    logic [LfsrW-1:0] count_a;  // chips since A was loaded
    logic [LfsrW-1:0] count_b;
    logic [ChipW-1:0] chip;     // index of the chip this state produces
  } svr_code_lfsr_state_t;

  // Two chips of a word and the state after them
  typedef struct packed {
    svr_code_lfsr_state_t state;
    logic [CodeWordW-1:0] chips;
    logic                 done;   // the word ended on one of the two chips
  } svr_code_lfsr_pair_t;

  // ASSIGNMENTS
  typedef struct packed {
    logic                    lfsr;
    logic [CodeMemAddrW-1:0] base;
  } svr_code_src_t;

  typedef struct packed {
    svr_code_src_t       src;
    svr_code_lfsr_desc_t gold;
  } svr_code_comp_t;

  // A slot entry as a start or arm copied it, with the stamp it was taken under
  typedef struct packed {
    logic [StampW-1:0]          stamp;
    logic [CodeSlotW-1:0]       slot;
    logic [ChipW-1:0]           length;  // 0 stands for 16,384
    logic                       single;
    svr_code_comp_t [Comps-1:0] comp;
  } svr_code_entry_t;

  typedef struct packed {
    logic [StampW-1:0]             latest;  // stamp of the last start or arm
    svr_code_entry_t [Entries-1:0] entry;
  } svr_code_row_t;

  // GOLD STREAMS
  // Generator state at the start of the word a stream serves next
  typedef struct packed {
    logic [StampW-1:0]       stamp;
    logic [CodeWordIdxW-1:0] next;
    logic [LfsrW-1:0]        a;
    logic [LfsrW-1:0]        b;
    logic [LfsrW-1:0]        count_a;
    logic [LfsrW-1:0]        count_b;
  } svr_code_ctx_t;

  typedef struct packed {
    svr_word_tag_t       tag;
    logic                entry;
    svr_code_lfsr_desc_t desc;
    logic [ChipW-1:0]    last_chip;
    svr_code_ctx_t       ctx;        // as read with the request
  } svr_code_job_t;

  // A code SRAM read for an engine
  typedef struct packed {
    logic [EngineW-1:0]      engine;
    svr_word_tag_t           tag;
    logic [CodeMemAddrW-1:0] addr;
  } svr_code_mem_req_t;

  function automatic logic [StreamW-1:0] stream_of(logic [SlotW-1:0] slot, logic comp, logic entry);
    return {slot, comp, entry};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the register words are ignored
  function automatic svr_code_lfsr_reg_t lfsr_reg_decode(logic [RegDataW-1:0] taps_word,
                                                         logic [RegDataW-1:0] init_word);
    svr_code_lfsr_reg_t decoded;
    logic [LfsrW-1:0] cycle;
    cycle               = init_word[CycleLsb+:LfsrW];
    decoded.taps        = taps_word[LfsrW-1:0];
    decoded.init        = init_word[LfsrW-1:0];
    decoded.short_cycle = cycle != '0;
    decoded.cycle_last  = cycle - 1'b1;
    return decoded;
  endfunction

  // Source word of a table row
  function automatic svr_code_src_t source_decode(logic [RegDataW-1:0] word);
    return '{lfsr: word[FlagBit], base: word[CodeMemAddrW-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Output stage of a register: the highest stage that feeds back
  function automatic logic [LfsrW-1:0] lfsr_output_stage(logic [LfsrW-1:0] taps);
    logic [LfsrW-1:0] above;
    above[LfsrW-1] = 1'b0;
    for (int stage = LfsrW - 2; stage >= 0; stage--) begin
      above[stage] = above[stage+1] | taps[stage+1];
    end
    return taps & ~above;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the chip depends on the taps and the two registers only
  function automatic logic lfsr_chip(svr_code_lfsr_desc_t desc, svr_code_lfsr_state_t state);
    return
        ^(state.a & lfsr_output_stage(desc.a.taps)) ^ ^(state.b & lfsr_output_stage(desc.b.taps));
  endfunction

  function automatic logic [CodeWordIdxW-1:0] word_of(logic [ChipW-1:0] chip);
    return chip[ChipW-1:WordBitW];
  endfunction

  // Code memory word inside a code of up to 512 words, across the top of memory
  function automatic logic word_in_code(logic [CodeMemAddrW-1:0] word,
                                        logic [CodeMemAddrW-1:0] base,
                                        logic [CodeWordIdxW-1:0] last_word);
    logic [CodeMemAddrW-1:0] offset;
    offset = word - base;
    return offset[CodeMemAddrW-1:CodeWordIdxW] == '0 && offset[CodeWordIdxW-1:0] <= last_word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic svr_code_lfsr_state_t lfsr_start(svr_code_lfsr_desc_t desc);
    svr_code_lfsr_state_t state;
    state.a       = desc.a.init;
    state.b       = desc.b.init;
    state.count_a = '0;
    state.count_b = '0;
    state.chip    = '0;
    return state;
  endfunction

  function automatic svr_code_lfsr_state_t lfsr_next(
      svr_code_lfsr_desc_t desc, logic [ChipW-1:0] last_chip, svr_code_lfsr_state_t state);
    svr_code_lfsr_state_t next;
    if (state.chip == last_chip) begin
      next = lfsr_start(desc);
    end else begin
      next.chip = state.chip + 1'b1;

      if (desc.a.short_cycle && state.count_a == desc.a.cycle_last) begin
        next.a       = desc.a.init;
        next.count_a = '0;
      end else begin
        next.a       = {state.a[LfsrW-2:0], ^(state.a & desc.a.taps)};
        next.count_a = state.count_a + 1'b1;
      end

      if (desc.b.short_cycle && state.count_b == desc.b.cycle_last) begin
        next.b       = desc.b.init;
        next.count_b = '0;
      end else begin
        next.b       = {state.b[LfsrW-2:0], ^(state.b & desc.b.taps)};
        next.count_b = state.count_b + 1'b1;
      end
    end
    return next;
  endfunction

  // A word can end on the first of the two chips. The second step is then
  // dropped, so the state saved with the word stays exact.
  function automatic svr_code_lfsr_pair_t lfsr_two_chips(
      svr_code_lfsr_desc_t desc, logic [ChipW-1:0] last_chip, svr_code_lfsr_state_t state,
      logic [CodeWordW-1:0] chips);
    svr_code_lfsr_pair_t  pair;
    svr_code_lfsr_state_t step_one;
    svr_code_lfsr_state_t step_two;
    logic                 end_one;
    logic                 end_two;

    step_one = lfsr_next(desc, last_chip, state);
    step_two = lfsr_next(desc, last_chip, step_one);
    end_one  = &state.chip[WordBitW-1:0] || state.chip == last_chip;
    end_two  = &step_one.chip[WordBitW-1:0] || step_one.chip == last_chip;

    pair.chips = chips;
    pair.chips[state.chip[WordBitW-1:0]] = lfsr_chip(desc, state);
    if (!end_one) begin
      pair.chips[step_one.chip[WordBitW-1:0]] = lfsr_chip(desc, step_one);
    end
    pair.state = end_one ? step_one : step_two;
    pair.done  = end_one || end_two;
    return pair;
  endfunction

endpackage
