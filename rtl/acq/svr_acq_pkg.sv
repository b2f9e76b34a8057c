// Search engine types and constants shared by the svr_acq modules.
package svr_acq_pkg;

  import svr_pkg::*;

  // FIXED WIDTHS
  // Fields are sized for the largest build and sliced by Cfg.FftLog2Max.
  localparam int unsigned LagW = FftLog2Top;  // code phase in samples
  localparam int unsigned SpecAddrW = FftLog2Top + 1;  // signal spectrum RAM
  localparam int unsigned DoppW = 16;  // signed bins
  localparam int unsigned MaskW = FftStagesMax;
  localparam int unsigned ValueW = PowerW;
  localparam int unsigned SumW = PowerW + FftLog2Top;  // row sum
  localparam int unsigned TagW = 8;
  localparam int unsigned FreqW = 32;  // 2^-12 bin, signed
  localparam int unsigned FreqFracW = 12;
  localparam int unsigned RateW = 2;
  localparam int unsigned Log2W = 4;
  localparam int unsigned CodeLenW = ChipW + 1;  // 1 to 16,384 chips
  localparam int unsigned NcohW = 4;
  localparam int unsigned RetryW = 2;
  localparam int unsigned LagFracW = 7;  // code phase fraction, 2^-7 sample

  // ARITHMETIC CONSTANTS
  localparam int unsigned RepShiftBpsk = 12;  // replica level of BPSK and SinBOC chips
  localparam int unsigned RepShiftCboc = 8;  // replica level unit of CBOC chips
  localparam int unsigned RepStoreShift = 7;
  localparam int unsigned PowerBaseShift = 7;
  localparam int unsigned StoreLimit = 127;
  localparam int unsigned MaxRetries = 3;
  localparam int unsigned MaxRate = 2;
  localparam int unsigned MaxNcohBlocksMs = 8;
  localparam logic [25:0] CarrPerBin = 26'd33587232;  // 2^40 / 32,736, for 1 ms bins
  // fs_out / fs_in in 2^-32 units. Above one the field holds the fraction
  // and svr_rsmp adds the implied whole sample.
  localparam logic [31:0] CapRatio[3] = '{32'd1074791425, 32'd2149582850, 32'd4198404};

  // SUBMITTED SEARCH
  typedef struct packed {
    logic [CodeSlotW-1:0]    slot;
    svr_mod_e                modulation;
    logic [BandW-1:0]        band;
    logic                    sinboc;
    svr_comp_e               comp;
    logic [RateW-1:0]        rate;
    logic [1:0]              code_log2;      // code period, log2 ms
    logic [1:0]              coh_log2;       // coherent block, log2 ms
    logic [NcohW-1:0]        ncoh;
    logic                    half;
    logic signed [DoppW-1:0] dopp_start;
    logic signed [DoppW-1:0] dopp_stop;
    logic [DoppW-1:0]        dopp_step;
    logic [MaskW-1:0]        sig_mask;
    logic [3:0]              sig_shift;
    logic [MaskW-1:0]        inv_mask;
    logic [7:0]              ratio;          // 1/16 per LSB
    logic [7:0]              fraction;       // 1/256 per LSB
    logic                    require_clean;
    logic [ChannelW-1:0]     channel;
    logic                    handoff;
    logic                    hardware;
    logic [1:0]              coef_set;
    logic [1:0]              lock_set;
    svr_arm_offsets_t        offsets;
    logic [CarrPhaseW-1:0]   carr_base;
    logic [CodeFracW-1:0]    rate_base;
    logic [31:0]             aid;
    logic [15:0]             margin;
    logic [TagW-1:0]         tag;
  } acq_search_t;

  // Sizes that follow from a search, fixed while it runs.
  typedef struct packed {
    logic [Log2W-1:0]     block_log2;    // m, coherent block
    logic [Log2W-1:0]     code_log2;     // n, one code period
    logic [1:0]           fold_log2;     // code periods per block
    logic [1:0]           power_shift;   // extra power shift for ncoh
    logic [CapIndexW-1:0] cap_count;
    logic [31:0]          half_inc;      // offset NCO word of a half bin
    logic [SpecAddrW-1:0] aligned_base;  // block played with the peak's pass
    logic [SpecAddrW-1:0] other_base;    // block played with the other pass
  } acq_geom_t;

  // FRAMES
  typedef enum logic [2:0] {
    FrameReplica,
    FrameSignal,
    FrameAligned,
    FrameSweep,
    FrameRecompute,
    FrameFive
  } acq_frame_e;

  typedef struct packed {
    acq_frame_e              kind;
    logic [SpecAddrW-1:0]    base;         // forward frames, first spectrum word
    logic                    first_block;
    logic                    last_block;
    logic signed [DoppW-1:0] dopp;
    logic                    pass;
    logic [2:0]              five;         // row of the five, 0 is one bin below
  } acq_tag_t;

  typedef enum logic [1:0] {
    FeedReplica,
    FeedSweep,
    FeedRecompute,
    FeedFive
  } acq_feed_e;

  // Statistics of one row around a known code phase.
  typedef struct packed {
    logic [ValueW-1:0] peak;
    logic [ValueW-1:0] runner;
    logic [SumW-1:0]   sum;
    logic [ValueW-1:0] left;
    logic [ValueW-1:0] right;
    logic [ValueW-1:0] below;   // one sample below the centre
    logic [ValueW-1:0] above;   // one sample above the centre
  } acq_stats_t;

  // RECORD FLAGS
  typedef struct packed {
    logic reserved;
    logic too_long;       // code longer than one code period of samples
    logic gap;            // playback gap filled with zeros
    logic store_clip;     // a spectrum rail clipped to 8 bits
    logic rep_saturated;
    logic row_saturated;
    logic sig_saturated;
    logic late;           // a handoff was answered late
    logic accepted;
    logic attempted;
    logic clean;
    logic ratio_pass;
  } acq_flags_t;

endpackage
