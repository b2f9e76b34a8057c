// Replica chip port in place of svr_code, streaming one code from a file.
module svr_acq_code_stub
  import svr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             rep_req_valid_i,
    output logic             rep_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // every request streams the loaded code
    input  svr_replica_req_t rep_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             rep_valid_o,
    input  logic             rep_ready_i,
    output svr_replica_rsp_t rep_o
);

  logic [31:0] words        [512];
  int          length;
  int          idle_percent;

  initial begin
    length       = 0;
    idle_percent = 30;
  end

  task automatic load(string path);
    int file;
    int value;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open chip file %s", path);
    end
    void'($fscanf(file, "%d", length));
    for (int word = 0; word < (length + 31) / 32; word++) begin
      void'($fscanf(file, "%h", value));
      words[word] = 32'(value);
    end
    $fclose(file);
  endtask

  logic streaming;
  int   word_index;
  int   last_word;

  assign rep_req_ready_o = rst_n && !streaming;
  assign last_word       = (length + 31) / 32 - 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming   <= 1'b0;
      word_index  <= 0;
      rep_valid_o <= 1'b0;
    end else begin
      if (rep_req_valid_i && rep_req_ready_o) begin
        streaming  <= 1'b1;
        word_index <= 0;
      end else if (streaming) begin
        if (rep_valid_o && rep_ready_i) begin
          rep_valid_o <= 1'b0;
          if (word_index == last_word) begin
            streaming <= 1'b0;
          end else begin
            word_index <= word_index + 1;
          end
        end else if (!rep_valid_o && $urandom_range(99) >= idle_percent) begin
          rep_valid_o <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    rep_o       = '0;
    rep_o.chips = words[word_index];
    rep_o.last  = word_index == last_word;
    rep_o.count = rep_o.last ? 6'(length - 32 * last_word) : 6'd32;
  end

endmodule
