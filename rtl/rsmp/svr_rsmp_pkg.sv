// Constants and types shared by the capture and playback halves of svr_rsmp.
package svr_rsmp_pkg;

  /* verilator lint_off UNUSEDPARAM */  // each half reads its own subset

  // FILTER
  localparam int unsigned Taps = 16;
  localparam int unsigned PhaseBits = 5;  // 32 branches per input sample
  localparam int unsigned RowW = 5;  // stored branches 0 to 16
  localparam int unsigned CoefW = 12;
  localparam int unsigned LevelW = 4;  // input level 2c+1, or zero when blanked
  localparam int unsigned SumW = 16;  // holds 7 x the largest branch sum of magnitudes
  localparam int unsigned UnityBits = 10;
  localparam int unsigned StoreW = 4;
  localparam int unsigned GroupDelay = Taps / 2;  // input samples

  // SCHEDULE
  localparam int unsigned FracW = 32;
  localparam int unsigned StepW = 35;  // input samples per output, 2^-32 units
  localparam int unsigned TimeW = 36;
  localparam int unsigned DivisorW = 33;
  localparam int unsigned LeadSamples = 20;  // request to phase reset

  // PLAYBACK
  localparam int unsigned TurnBits = 6;  // 64 rotation steps per cycle
  localparam int unsigned TurnW = 13;
  localparam int unsigned RailShift = 11;  // rail value of one stored unit

  typedef struct packed {
    logic signed [LevelW-1:0] re;
    logic signed [LevelW-1:0] im;
  } level_t;

  // Byte of the capture buffer, I in the upper nibble
  typedef struct packed {
    logic signed [StoreW-1:0] re;
    logic signed [StoreW-1:0] im;
  } stored_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
