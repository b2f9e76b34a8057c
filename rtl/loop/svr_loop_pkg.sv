// Constants, stage offsets and local types of the loop unit.
package svr_loop_pkg;

  import svr_pkg::*;

  // SERVICE
  localparam int unsigned Interval = 8;  // clocks between two issues
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned ReseedSlots = 8;
  localparam int unsigned TagW = 3;  // entries in flight, one per interval
  localparam int unsigned Tags = 1 << TagW;

  // STAGES, IN CLOCKS AFTER THE ISSUE
  localparam int unsigned StData = 2;  // dump read data at the port
  localparam int unsigned StLockOut = 3;
  localparam int unsigned StLockIn = StLockOut + LockLatency;  // 19, lock result at the port
  localparam int unsigned StSumRead = StLockIn - 1;  // registered a clock before the sum
  localparam int unsigned StSum = StLockIn + 1;  // coherent sum
  localparam int unsigned StCopy = StLockIn + 1;  // set in use copied
  localparam int unsigned StPrompt = StSum + 2;  // saturated sum and its shift
  localparam int unsigned StPrevRead = StSum + 1;
  localparam int unsigned StPllIn = StSum + 3;  // normalized arms, PLL into the CORDIC
  localparam int unsigned StFllIn = StSum + 7;  // FLL into the CORDIC, DLL into the divider
  localparam int unsigned CordicLatency = 16;
  localparam int unsigned DivLatency = 17;
  localparam int unsigned StPll = StPllIn + CordicLatency;  // 39
  localparam int unsigned StFll = StFllIn + CordicLatency;  // 43
  localparam int unsigned StDll = StFllIn + DivLatency;  // 44
  localparam int unsigned StFilterRead = StPll + 3;
  localparam int unsigned StAid = StPll + 8;
  localparam int unsigned StWrite = StPll + 12;  // 51, every state write, update offered
  localparam int unsigned StView = StWrite + 7;  // update response in
  localparam int unsigned StRecord = StView;  // record beats 0 to 7 formed, one a clock
  localparam int unsigned StLast = StRecord + DumpRecBeats;  // 66, last beat written

  // ARITHMETIC
  localparam int unsigned SumW = 32;  // coherent sums, saturating
  localparam int unsigned NormW = 18;  // normalized arm values
  localparam int unsigned ProdW = 2 * NormW + 1;  // sums of two products of 19-bit and 18-bit operands
  localparam int unsigned ErrW = 16;  // discriminator outputs
  localparam int unsigned CoefW = 32;
  localparam int unsigned IntW = 60;  // filter integrators
  localparam int unsigned IntFracW = 28;  // fraction bits below the NCO word
  localparam int unsigned AngleW = 20;  // CORDIC angle, cycles
  localparam int unsigned CordicIters = 16;
  localparam int unsigned CordicW = 24;
  localparam int unsigned DivBits = 15;  // quotient magnitude bits
  localparam int unsigned ShiftW = 5;

  // Arctangent of 2^-i in units of 2^-20 cycle, rounded
  localparam logic [AngleW-1:0] CordicAngle[CordicIters] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  // RECORDS
  localparam int unsigned RecSlots = 32;
  localparam int unsigned RecSlotW = 5;
  localparam int unsigned BeatW = 3;
  localparam int unsigned DroppedW = 16;

  // COEFFICIENT SETS
  localparam int unsigned CoefSets = 4;
  localparam int unsigned CoefWords = 9;  // control word and eight coefficients

  typedef struct packed {
    logic [1:0] sync_set;       // set used once the channel is synchronized
    logic       four_quadrant;  // carrier discriminators on a wiped pilot
    logic       emlp;           // DLL discriminator, 0 dot product
  } svr_loop_ctrl_t;

  typedef struct packed {
    svr_loop_ctrl_t          ctrl;
    logic signed [CoefW-1:0] pll_k1;
    logic signed [CoefW-1:0] pll_k2;
    logic signed [CoefW-1:0] pll_k3;
    logic signed [CoefW-1:0] fll_k1;
    logic signed [CoefW-1:0] fll_k2;
    logic signed [CoefW-1:0] dll_k1;
    logic signed [CoefW-1:0] dll_k2;
    logic signed [CoefW-1:0] aid_k;
  } svr_loop_coef_t;

  // PER-CHANNEL CONTROL
  typedef struct packed {
    logic [7:0]  gen;         // generation of the last reseed issued
    logic        hardware;
    logic        stopped;
    logic [1:0]  coef_set;
    logic [1:0]  lock_set;
    logic        fresh;       // filter state not yet seeded from a dump
    logic        prev_valid;  // previous prompt held for the FLL
    logic        sum_open;    // coherent block in progress
    logic [7:0]  sum_count;
    logic [15:0] dump_count;
  } svr_loop_ctl_t;

  // CONTROL WORD IN THE STATE RAM
  typedef struct packed {
    svr_loop_ctl_t ctl;
    logic          sum_bank;   // copy of the coherent sum in use
    logic          prev_bank;  // copy of the previous prompt in use
  } svr_loop_state_t;

  // WHAT THE LOCK UNIT SAID ABOUT ONE DUMP
  typedef struct packed {
    logic        phase_lock;
    logic        code_lock;
    logic        bit_sync;
    logic        sec_sync;
    logic [15:0] cn0;
    logic [7:0]  epoch_index;
    logic        sec_chip;
    logic        block_end;
    logic        jumped;
  } svr_loop_lock_t;

  // ARMS USED BY THE LOOPS
  localparam int unsigned LoopVals = 6;  // E I, E Q, P I, P Q, L I, L Q
  localparam int unsigned ValEI = 0;
  localparam int unsigned ValEQ = 1;
  localparam int unsigned ValPI = 2;
  localparam int unsigned ValPQ = 3;
  localparam int unsigned ValLI = 4;
  localparam int unsigned ValLQ = 5;

endpackage
