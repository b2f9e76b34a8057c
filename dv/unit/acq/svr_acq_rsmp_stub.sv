// Capture memory and playback in place of svr_rsmp, filled from a file.
module svr_acq_rsmp_stub
  import svr_pkg::*;
#(
    parameter int unsigned Samples = 1 << 16
) (
    input logic      clk,
    input logic      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the stand-in takes the count and the sample only
    input svr_time_t time_i,

    input  logic         cap_valid_i,
    output logic         cap_ready_o,
    input  svr_cap_req_t cap_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         cap_done_o,
    output svr_cap_rsp_t cap_o,

    input  logic           play_valid_i,
    output logic           play_ready_o,
    input  svr_play_req_t  play_i,
    output logic           beat_valid_o,
    input  logic           beat_ready_i,
    output svr_play_beat_t beat_o
);

  localparam int unsigned TurnBits = 6;

  // Stored 4-bit samples, I in the upper nibble
  logic [ 7:0] memory                                                            [      Samples];
  int          clocks_per_sample;
  logic [15:0] frac_word;
  int          pause_at;  // beat of the next request after which playback pauses
  int          quarter                                                           [           17];
  int          cos_table                                                         [1 << TurnBits];
  int          sin_table                                                         [1 << TurnBits];

  // Turn table of svr_rsmp: a quarter wave at 2^11, unfolded by quadrant
  initial begin
    clocks_per_sample = 1;
    frac_word         = 0;
    pause_at          = -1;
    for (int index = 0; index <= 16; index++) begin
      quarter[index] =
          $rtoi($floor(2048.0 * $cos(2.0 * 3.14159265358979323846 * index / 64.0) + 0.5));
    end
    for (int turn = 0; turn < (1 << TurnBits); turn++) begin
      int index;
      index = turn % 16;
      unique case (turn / 16)
        0: begin
          cos_table[turn] = quarter[index];
          sin_table[turn] = quarter[16-index];
        end
        1: begin
          cos_table[turn] = -quarter[16-index];
          sin_table[turn] = quarter[index];
        end
        2: begin
          cos_table[turn] = -quarter[index];
          sin_table[turn] = -quarter[16-index];
        end
        default: begin
          cos_table[turn] = quarter[16-index];
          sin_table[turn] = -quarter[index];
        end
      endcase
    end
  end

  task automatic load(string path);
    int         file;
    int         count;
    logic [7:0] value;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open capture file %s", path);
    end
    count = 0;
    while (count < int'(Samples) && $fscanf(
        file, "%h", value
    ) == 1) begin
      memory[count] = value;
      count++;
    end
    $fclose(file);
    if (count != int'(Samples)) begin
      $fatal(1, "capture file %s holds %0d samples, %0d needed", path, count, Samples);
    end
  endtask

  // CAPTURE
  logic   capturing;
  longint cap_left;

  assign cap_ready_o = rst_n && !capturing && !playing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capturing  <= 1'b0;
      cap_left   <= 0;
      cap_done_o <= 1'b0;
      cap_o      <= '0;
    end else begin
      cap_done_o <= 1'b0;
      if (cap_valid_i && cap_ready_o) begin
        capturing        <= 1'b1;
        cap_left         <= longint'(cap_i.count) * clocks_per_sample;
        cap_o.t_cap      <= time_i.sample + 48'd5;
        cap_o.t_cap_frac <= frac_word;
      end else if (capturing) begin
        cap_left <= cap_left - 1;
        if (cap_left <= 1) begin
          capturing  <= 1'b0;
          cap_done_o <= 1'b1;
        end
      end
    end
  end

  // PLAYBACK
  // Each sample is turned by exp(-j 2 pi e / 64), e the offset phase rounded
  // to 1/64 cycle, at 2^11 per level as svr_rsmp plays it.
  logic        playing;
  int unsigned play_start;
  int unsigned play_count;
  int unsigned play_index;
  int unsigned play_inc;
  int          pause_left;
  int          pause_beat;

  assign play_ready_o = rst_n && !capturing && !playing;

  function automatic svr_play_beat_t rail(int unsigned index, int unsigned inc, logic last);
    svr_play_beat_t beat;
    int unsigned phase;
    logic [TurnBits-1:0] turn;
    int i_level;
    int q_level;
    logic [15:0] turned_i;
    logic [15:0] turned_q;
    phase     = index * inc;
    turn      = TurnBits'((phase + 32'h0200_0000) >> (32 - TurnBits));
    i_level   = int'($signed(memory[play_start+index][7:4]));
    q_level   = int'($signed(memory[play_start+index][3:0]));
    turned_i  = 16'(i_level * cos_table[turn] + q_level * sin_table[turn]);
    turned_q  = 16'(q_level * cos_table[turn] - i_level * sin_table[turn]);
    beat.re   = turned_i;
    beat.im   = turned_q;
    beat.last = last;
    return beat;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      playing      <= 1'b0;
      play_start   <= 0;
      play_count   <= 0;
      play_index   <= 0;
      play_inc     <= 0;
      pause_left   <= 0;
      pause_beat   <= -1;
      beat_valid_o <= 1'b0;
    end else begin
      if (play_valid_i && play_ready_o) begin
        playing    <= 1'b1;
        play_start <= int'(play_i.start);
        play_count <= int'(play_i.count);
        play_index <= 0;
        play_inc   <= play_i.offset_inc;
        pause_beat <= pause_at;
        pause_at   <= -1;
        pause_left <= 0;
      end else if (playing) begin
        if (beat_valid_o && beat_ready_i) begin
          if (play_index + 1 == play_count) begin
            playing      <= 1'b0;
            beat_valid_o <= 1'b0;
          end else begin
            play_index <= play_index + 1;
            if (int'(play_index) == pause_beat) begin
              pause_left   <= 7;
              beat_valid_o <= 1'b0;
            end
          end
        end else if (pause_left > 0) begin
          pause_left <= pause_left - 1;
          if (pause_left == 1) begin
            beat_valid_o <= 1'b1;
          end
        end else begin
          beat_valid_o <= 1'b1;
        end
      end
    end
  end

  assign beat_o = rail(play_index, play_inc, play_index + 1 == play_count);

endmodule
