// Shared configuration, constants and unit boundary types of the baseband.
package svr_pkg;

  // Not every unit or build reads every constant of the package.
  /* verilator lint_off UNUSEDPARAM */

  // CONFIGURATION
  typedef struct packed {
    int unsigned Engines;     // correlator engines, 1 to 16
    int unsigned Bands;       // sample ports, 1 or 2
    int unsigned FftLog2Max;  // largest transform, 13 to 15
    int unsigned AxilAddrW;   // register port address bits
    int unsigned AxiAddrW;    // record master address bits
    int unsigned AxiDataW;    // record master data bits
    int unsigned AxiIdW;      // record master id bits
  } svr_cfg_t;

  localparam svr_cfg_t SvrCfgDefault = '{
      Engines: 16,
      Bands: 2,
      FftLog2Max: 15,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };

  localparam svr_cfg_t SvrCfgSmall = '{
      Engines: 1,
      Bands: 1,
      FftLog2Max: 13,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };

  localparam svr_cfg_t SvrCfgLayout = '{
      Engines: 2,
      Bands: 1,
      FftLog2Max: 13,
      AxilAddrW: 20,
      AxiAddrW: 32,
      AxiDataW: 64,
      AxiIdW: 4
  };

  // FIXED DIMENSIONS
  localparam int unsigned SlotsPerSample = 3;
  localparam int unsigned MaxEngines = 16;
  localparam int unsigned MaxBands = 2;
  localparam int unsigned MaxChannels = SlotsPerSample * MaxEngines;
  localparam int unsigned ChannelW = 6;
  localparam int unsigned EngineW = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned BandW = 1;
  localparam int unsigned SampleW = 48;  // sample counter
  localparam int unsigned GenW = 8;  // channel generation
  localparam int unsigned RawW = 4;  // port sample rail
  localparam int unsigned QuantW = 3;  // requantized rail
  localparam int unsigned AgcW = 6;
  localparam int unsigned DfeLatency = 4;  // port period to bus sample
  localparam int unsigned StartLead = 64;  // samples a start must lead

  // NCOs
  localparam int unsigned CarrPhaseW = 32;
  localparam int unsigned CarrCycleW = 32;
  localparam int unsigned CodeFracW = 32;
  localparam int unsigned ChipW = 14;  // chip index, codes up to 16,384 chips
  localparam int unsigned SlewW = 44;  // signed, units of 2^-32 chip
  localparam int unsigned ArmOffW = 13;  // units of 2^-12 chip, below two chips
  localparam int unsigned MaxSlewStep = 32'h1000_0000;  // 1/16 chip per sample
  localparam int unsigned CommitGuardChips = 64;  // G of the commit rule

  // CORRELATOR
  localparam int unsigned NumArms = 7;
  localparam int unsigned NumAccs = 2 * NumArms;
  localparam int unsigned AccW = 26;
  localparam int unsigned BlankCountW = 16;
  localparam int unsigned WinWords = 4;  // chip window depth per component
  localparam int unsigned CodeWordW = 32;  // chips per code word
  localparam int unsigned CodeWordIdxW = 9;  // word index within a code
  localparam int unsigned CodeSlots = 64;
  localparam int unsigned CodeSlotW = 6;
  localparam int unsigned CodeMemWords = 16384;
  localparam int unsigned CodeMemAddrW = 14;
  localparam int unsigned SecChipsMax = 128;
  localparam int unsigned SecLenW = 8;
  localparam int unsigned SecIdxW = 7;
  localparam int unsigned LfsrW = 14;

  typedef enum logic [2:0] {
    ArmVe = 3'd0,
    ArmE  = 3'd1,
    ArmP  = 3'd2,
    ArmL  = 3'd3,
    ArmVl = 3'd4,
    ArmDp = 3'd5,  // data prompt
    ArmN  = 3'd6   // noise arm
  } svr_arm_e;

  typedef enum logic [1:0] {
    ModBpsk1   = 2'd0,
    ModBpsk10  = 2'd1,
    ModSinBoc  = 2'd2,
    ModCboc    = 2'd3
  } svr_mod_e;

  typedef enum logic [0:0] {
    CompPilot = 1'b0,
    CompData  = 1'b1
  } svr_comp_e;

  // ACQUISITION
  localparam int unsigned FftLog2Min = 13;
  localparam int unsigned FftLog2Top = 15;
  localparam int unsigned FftStagesMax = FftLog2Top;
  localparam int unsigned FftSampleW = 16;  // per rail inside the transform
  localparam int unsigned FftExpW = 6;  // block exponent, signed
  localparam int unsigned SearchQueueDepth = 4;
  localparam int unsigned PowerW = 24;  // noncoherent buffer word

  // RECORDS
  localparam int unsigned RecBeatW = 128;
  localparam int unsigned NumRings = 3;
  localparam int unsigned DumpRecBeats = 8;  // 128 bytes
  localparam int unsigned MeasRecBeats = 4;  // 64 bytes
  localparam int unsigned AcqRecBeats = 4;  // 64 bytes
  localparam int unsigned RecDropW = 7;  // records dropped upstream in one clock

  typedef enum logic [1:0] {
    RingDump = 2'd0,
    RingMeas = 2'd1,
    RingAcq  = 2'd2
  } svr_ring_e;

  typedef enum logic [3:0] {
    RecTypeDump = 4'd1,
    RecTypeMeas = 4'd2,
    RecTypeAcq  = 4'd3
  } svr_rec_type_e;

  // REGISTER BUS
  localparam int unsigned RegAddrW = 20;
  localparam int unsigned RegDataW = 32;

  typedef struct packed {
    logic                  write;
    logic [RegAddrW-1:0]   addr;   // byte address in the register window
    logic [RegDataW-1:0]   wdata;
    logic [RegDataW/8-1:0] strb;
  } svr_reg_req_t;

  typedef struct packed {
    logic [RegDataW-1:0] rdata;
    logic                error;  // answered as SLVERR
  } svr_reg_rsp_t;

  // SAMPLES AND TIME
  typedef struct packed {
    logic              blank;
    logic [QuantW-1:0] i;  // level is 2*i+1, i two's complement
    logic [QuantW-1:0] q;
  } svr_smp_t;

  typedef struct packed {
    logic [SampleW-1:0] sample;  // sample index of the current period
    logic [SlotW-1:0]   slot;    // 0, 1, 2 inside the period
    logic               tic;     // this sample is a TIC sample
  } svr_time_t;

  // CHANNEL COMMANDS
  typedef enum logic [2:0] {
    CmdStart   = 3'd0,  // fenced start at an absolute sample
    CmdStop    = 3'd1,
    CmdArm     = 3'd2,  // load the pending bank and arm a commit
    CmdSlew    = 3'd3,  // add to the pending slew
    CmdImmCarr = 3'd4,  // immediate carrier increment
    CmdImmCode = 3'd5   // immediate code increment
  } svr_cmd_op_e;

  typedef struct packed {
    logic [ArmOffW-1:0] early_late;  // E and L offset from P
    logic [ArmOffW-1:0] very;        // VE and VL offset from P
  } svr_arm_offsets_t;

  typedef struct packed {
    logic [CodeSlotW-1:0] code_slot;
    svr_mod_e             modulation;
    logic                 band;
    logic                 sinboc_replica;  // SinBOC(1,1) replica on a CBOC signal
    logic [CarrPhaseW-1:0] carr_inc;
    logic [CodeFracW-1:0]  code_inc;
    svr_arm_offsets_t      offsets;
  } svr_chan_words_t;

  typedef struct packed {
    svr_cmd_op_e          op;
    logic [ChannelW-1:0]  channel;
    logic [GenW-1:0]      gen;          // generation the command belongs to
    svr_chan_words_t      words;        // start and arm
    logic [SampleW-1:0]   start_sample; // start
    logic [ChipW-1:0]     start_chip;   // start
    logic [CodeFracW-1:0] start_frac;   // start
    logic [SlewW-1:0]     slew;         // slew, signed
  } svr_chcmd_t;

  // LOOP UPDATE
  typedef struct packed {
    logic [ChannelW-1:0]   channel;
    logic [GenW-1:0]       gen;
    logic [CarrPhaseW-1:0] carr_inc;
    logic [CodeFracW-1:0]  code_inc;
  } svr_upd_req_t;

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic                written;  // false when the generation was stale
    logic [SampleW-1:0]  sample;   // first sample run with the new words
  } svr_upd_rsp_t;

  // DUMPS AND SNAPSHOTS
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [SampleW-1:0]  sample;  // last sample of the integration
  } svr_dump_tag_t;

  typedef struct packed {
    logic [NumAccs-1:0][AccW-1:0] acc;  // index 2*arm is I, 2*arm+1 is Q
    logic [BlankCountW-1:0]        blanked;
    logic                          saturated;
    logic                          overrun;  // a dump was dropped before this one
    logic [GenW-1:0]               gen;
    logic [SampleW-1:0]            sample;
    logic [CarrPhaseW-1:0]         carr_inc;  // words in force at the epoch
    logic [CodeFracW-1:0]          code_inc;
  } svr_dump_t;

  typedef struct packed {
    logic [ChipW-1:0]      chip;
    logic [CodeFracW-1:0]  frac;
    logic [CarrPhaseW-1:0] carr_phase;
    logic [CarrCycleW-1:0] carr_cycles;
    logic [CarrPhaseW-1:0] carr_inc;  // words in force after the TIC sample
    logic [CodeFracW-1:0]  code_inc;
    logic [GenW-1:0]       gen;
    logic                  running;
  } svr_snapshot_t;

  // Per engine, per clock: what happened to the channel of that slot.
  typedef struct packed {
    logic                valid;
    logic [SlotW-1:0]    slot;
    logic                epoch;      // prompt epoch in this sample
    logic                dump;       // a dump was written to the holding register
    logic                committed;  // a commit or start took effect at this epoch
    logic                overrun;    // a dump was dropped on a full holding register
    logic                saturated;  // the dump written in this sample saturated
    logic [ChipW-1:0]    chip;       // prompt chip after the sample
    logic [SampleW-1:0]  sample;
  } svr_eng_event_t;

  // What svr_ctx held for a channel at its last dump written to the holding
  // register, read beside the holding register.
  typedef struct packed {
    logic [7:0] primary;      // epoch counts after the dump's epoch
    logic [7:0] secondary;
    logic       stale_write;  // a stale host write was refused since the dump before
  } svr_dump_info_t;

  // CODE WORD SERVICE
  // A stamp counts the starts and arms that svr_code has taken for a channel,
  // modulo 2^StampW. The current and the pending code of a channel each carry
  // the stamp of the start or arm that loaded them.
  localparam int unsigned StampW = 8;
  localparam int unsigned LandingWords = 2;  // landing entries per engine
  localparam int unsigned WordQueueDepth = 24;  // per engine, 12 pending words and 12 queued current words
  localparam int unsigned WordDueW = 11;  // clock count of the request due times

  typedef enum logic [0:0] {
    BankCurrent = 1'b0,
    BankPending = 1'b1
  } svr_bank_e;

  // Each engine keeps which assignment of its channels is current, which are
  // live and the code slot each one names. It sends them with its request
  // port, for the channel of the request head and for the channel at its
  // stage 0, which steps through the three slots one clock each.
  typedef struct packed {
    logic [1:0]                head_live;  // of the head's channel, after this clock
    logic [SlotW-1:0]          turn_slot;  // channel at stage 0
    logic                      turn_cur;
    logic [1:0]                turn_live;
    logic [1:0][CodeSlotW-1:0] turn_code;
  } svr_word_chan_t;

  typedef struct packed {
    svr_word_chan_t          chan;   // request only, zero in a returned word
    logic [SlotW-1:0]        slot;   // channel within its engine
    svr_comp_e               comp;
    logic [CodeWordIdxW-1:0] index;  // word of the code
    svr_bank_e               bank;
    logic [StampW-1:0]       stamp;  // stamp of that bank
  } svr_word_tag_t;

  typedef struct packed {
    svr_word_tag_t        tag;
    logic [CodeWordW-1:0] chips;  // bit k is chip 32*index+k, 1 means -1
  } svr_word_t;

  // What svr_code tells an engine once it holds a start's or arm's pending
  // assignment, so the engine can request the pending code's first words.
  typedef struct packed {
    logic [SlotW-1:0]  slot;
    logic [StampW-1:0] stamp;
    logic [ChipW-1:0]  length;  // 0 means 16,384
    logic              single;  // the data arm reads the pilot code
    logic [CodeSlotW-1:0] code_slot;
  } svr_code_armed_t;

  // CHIP WINDOWS
  // The window of a channel is part of its state in its correlator engine.
  typedef struct packed {
    logic                    valid;
    logic [CodeWordIdxW-1:0] index;
    logic [CodeWordW-1:0]    chips;
  } svr_ring_word_t;

  typedef struct packed {
    logic                 valid;
    logic [CodeWordW-1:0] chips;
  } svr_first_word_t;

  typedef struct packed {
    svr_ring_word_t [1:0][WinWords-1:0] ring;        // by component, current code
    svr_first_word_t [1:0][1:0]         first;       // words 0 and 1 of the pending code
    logic [StampW-1:0]                  stamp;
    logic                               single;      // the data arm reads the pilot ring
    logic [StampW-1:0]                  next_stamp;
    logic [ChipW:0]                     next_length;
    logic                               next_single;
    logic                               next_known;  // an armed notice waits for its epoch
    logic                               lead_valid;
    logic [CodeWordIdxW-1:0]            lead;        // word of the earliest arm
    logic [1:0][1:0]                    want_first;  // by component and word
    logic                               start_wait;  // a far start holds the wanted words
    logic [WordDueW-1:0]                first_due;   // due times of the pending words 0 and 1
    logic [WordDueW-1:0]                second_due;
    logic [1:0]                         want_rest;   // current code's word 1, by component
    logic [WordDueW-1:0]                rest_due;
    logic [1:0]                         want_ahead;  // by component
    logic [WordDueW-1:0]                ahead_due;
    logic [CodeWordIdxW-1:0]            ahead;
    logic                               cur;         // assignment of the current code
    logic [1:0]                         live;        // assignments in use
    logic [1:0][CodeSlotW-1:0]          code;        // code slot of each assignment
  } svr_chip_window_t;

  typedef struct packed {
    logic [CodeSlotW-1:0] slot;
    svr_comp_e            comp;
    logic [SecIdxW-1:0]   index;
  } svr_sec_req_t;

  typedef struct packed {
    logic                 chip;  // 1 means -1
    logic [SecLenW-1:0]   length;
  } svr_sec_rsp_t;

  typedef struct packed {
    logic [CodeSlotW-1:0] slot;
    svr_comp_e            comp;
  } svr_replica_req_t;

  typedef struct packed {
    logic [CodeWordW-1:0] chips;
    logic [5:0]           count;  // valid chips in this word, 1 to 32
    logic                 last;
  } svr_replica_rsp_t;

  // LOOP AND LOCK
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [GenW-1:0]     gen;
    logic [SlewW-1:0]    slew;
  } svr_slew_req_t;

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [GenW-1:0]     gen;
    logic                hardware;     // loops closed in hardware
    logic [1:0]          coef_set;
    logic [1:0]          lock_set;
    logic                stop;         // channel released
  } svr_reseed_t;

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic [GenW-1:0]     gen;
    logic [7:0]          primary;  // new primary epoch counter value
    logic                bit_sync;
    logic                sec_sync;
  } svr_sync_t;

  // One dump or reseed as svr_loop passes it to svr_lock, in service order.
  typedef struct packed {
    logic                         reseed;
    logic                         live;  // a dump of the channel's current generation
    logic [ChannelW-1:0]          channel;
    logic [GenW-1:0]              gen;
    logic [1:0]                   lock_set;
    logic                         stop;
    logic [SampleW-1:0]           sample;
    logic [NumAccs-1:0][AccW-1:0] acc;
  } svr_lock_in_t;

  // What svr_lock returns for one dump, a fixed number of clocks later.
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic                phase_lock;
    logic                code_lock;
    logic                bit_sync;
    logic                sec_sync;
    logic [15:0]         cn0;          // dB-Hz, 8.8 unsigned
    logic [7:0]          epoch_index;  // position in the bit or secondary code
    logic                sec_chip;     // secondary chip of this epoch, 1 means -1
    logic                block_end;    // closes an extended coherent block
    logic                jumped;       // a bump-jump slew was issued
  } svr_lock_out_t;

  localparam int unsigned LockLatency = 16;  // clocks from lock input to output

  // Secondary slots that svr_lock reads for its channels, one bit a slot.
  typedef logic [CodeSlots-1:0] svr_sec_held_t;

  // SEARCH
  typedef struct packed {
    logic                 first;
    logic                 inverse;
    logic [3:0]           log2_size;
    logic [FftStagesMax-1:0] scale;  // shift right after radix-2 stage k
    logic [FftSampleW-1:0] re;
    logic [FftSampleW-1:0] im;
  } svr_fft_in_t;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [15:0]           index;     // natural-order bin of this output
    logic [FftSampleW-1:0] re;
    logic [FftSampleW-1:0] im;
    logic [FftExpW-1:0]    exponent;  // frame block exponent, on every sample
    logic [15:0]           saturations;
  } svr_fft_out_t;

  localparam int unsigned CapIndexW = FftLog2Top + 2;  // 2 x N_max samples and a count

  typedef struct packed {
    logic [BandW-1:0]     band;
    logic [1:0]           rate;   // fs_out = 8.192 x 2^rate Msps
    logic [31:0]          ratio;  // output samples per input sample, 2^-32 units
    logic [CapIndexW-1:0] count;  // samples to store
  } svr_cap_req_t;

  typedef struct packed {
    logic [SampleW-1:0] t_cap;       // input sample that stored sample 0 shows
    logic [15:0]        t_cap_frac;  // and its fraction, 2^-16 sample
  } svr_cap_rsp_t;

  typedef struct packed {
    logic [CapIndexW-1:0] start;       // first stored sample
    logic [CapIndexW-1:0] count;       // samples to play
    logic [31:0]          offset_inc;  // offset NCO, cycles per output sample, 2^-32 units
  } svr_play_req_t;

  typedef struct packed {
    logic [FftSampleW-1:0] re;
    logic [FftSampleW-1:0] im;
    logic                  last;
  } svr_play_beat_t;

  typedef struct packed {
    logic [ChannelW-1:0]  channel;
    logic [GenW-1:0]      gen;       // filled by svr_ctx
    svr_chan_words_t      words;
    logic [SampleW-1:0]   start_sample;
    logic [ChipW-1:0]     start_chip;
    logic [CodeFracW-1:0] start_frac;
    svr_reseed_t          loops;
  } svr_start_req_t;

  typedef struct packed {
    logic               accepted;  // false when the start sample had passed
    logic [GenW-1:0]    gen;
    logic [SampleW-1:0] now;       // sample counter when answered
  } svr_start_rsp_t;

  // RECORDS
  typedef struct packed {
    logic [RecBeatW-1:0] data;
    logic                last;
  } svr_rec_beat_t;

  // EVENTS TO THE HOST
  typedef struct packed {
    logic [MaxBands-1:0] slip;
    logic                search_done;
    logic                search_refused;
    logic                overrun;
    logic                stale_write;
    logic                saturation;
    logic                tic;
  } svr_event_t;

  // INTERRUPT SOURCES
  typedef enum int unsigned {
    IrqRingThreshold0 = 0,
    IrqRingThreshold1 = 1,
    IrqRingThreshold2 = 2,
    IrqRingTimeout0   = 3,
    IrqRingTimeout1   = 4,
    IrqRingTimeout2   = 5,
    IrqRingError      = 6,
    IrqRecordLost     = 7,
    IrqAcqDone        = 8,
    IrqSlip           = 9,
    IrqChannelError   = 10,
    IrqTic            = 11
  } svr_irq_e;
  localparam int unsigned NumIrq = 12;

  /* verilator lint_on UNUSEDPARAM */

endpackage
