// Frames built from the spectrum RAMs: the replica period and the correlation rows.
module svr_acq_feed
  import svr_pkg::*;
  import svr_acq_pkg::*;
#(
    parameter type fft_in_t = svr_fft_in_t,
    parameter type search_t = acq_search_t,
    parameter type geom_t = acq_geom_t,
    parameter type tag_t = acq_tag_t,
    parameter int unsigned Depth = 16,  // input FIFO in front of the transform
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic      job_valid_i,
    input  acq_feed_e job_i,
    output logic      busy_o,

    /* verilator lint_off UNUSEDSIGNAL */  // only some fields are needed here
    input search_t                    search_i,
    input geom_t                      geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [   DoppW-1:0] peak_dopp_i,
    input logic                       peak_pass_i,
    input logic        [CodeLenW-1:0] code_length_i,

    input logic [LevelW-1:0] level_i,

    output logic    smp_valid_o,
    output fft_in_t smp_o,
    output logic    tag_valid_o,
    output tag_t    tag_o,

    output logic                 sig_req_o,
    output logic [SpecAddrW-1:0] sig_addr_o,
    input  logic [         15:0] sig_rdata_i,
    output logic                 rep_req_o,
    output logic [     LagW-1:0] rep_addr_o,
    input  logic [         15:0] rep_rdata_i
);

  localparam int unsigned ReadLatency = 2;  // issue to RAM data
  localparam int unsigned Latency = 6;  // issue to FIFO push
  localparam int unsigned FlightW = $clog2(Latency + 2);
  localparam int unsigned PhaseW = LagW + CodeLenW;

  // JOB STATE
  acq_feed_e                   kind_q;
  logic                        active_q;
  logic        [     LagW-1:0] pos_q;  // sample in the frame
  logic        [   PhaseW-1:0] phase_q;  // replica: sample times code length
  logic signed [      DoppW:0] dopp_q;
  logic                        pass_q;
  logic        [    NcohW-1:0] block_q;
  logic        [          3:0] slot_q;  // pass x ncoh + block
  logic        [          2:0] five_q;
  logic        [  FlightW-1:0] flight_q;

  logic        [     LagW-1:0] last_pos;
  logic        [SpecAddrW-1:0] block_mask;
  logic                        credit;
  logic                        issue;
  logic                        frame_end;
  logic                        last_block;
  logic                        last_pass;
  logic                        last_frame;
  logic signed [      DoppW:0] next_dopp;
  logic        [SpecAddrW-1:0] base;

  assign last_pos   = LagW'((1 << geom_i.code_log2) - 1);
  assign block_mask = SpecAddrW'((1 << geom_i.block_log2) - 1);
  assign credit     = 32'(level_i) + 32'(flight_q) < Depth - 1;
  assign issue      = active_q && credit;
  assign frame_end  = pos_q == last_pos;
  assign last_block = block_q == search_i.ncoh - 1'b1;
  assign last_pass  = pass_q == search_i.half || kind_q != FeedSweep;
  assign next_dopp  = dopp_q + $signed((DoppW + 1)'(search_i.dopp_step));

  always_comb begin
    unique case (kind_q)
      FeedReplica: last_frame = 1'b1;
      FeedSweep:
      last_frame = last_block && last_pass && next_dopp > (DoppW + 1)'($signed(search_i.dopp_stop));
      FeedRecompute: last_frame = last_block;
      default: last_frame = five_q == 3'd4;
    endcase
  end

  always_comb begin
    if (kind_q == FeedFive) begin
      base = five_q[0] ? geom_i.other_base : geom_i.aligned_base;
    end else begin
      base = SpecAddrW'(slot_q) << geom_i.block_log2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q   <= FeedReplica;
      active_q <= 1'b0;
      pos_q    <= '0;
      phase_q  <= '0;
      dopp_q   <= '0;
      pass_q   <= 1'b0;
      block_q  <= '0;
      slot_q   <= '0;
      five_q   <= '0;
    end else begin
      if (job_valid_i && !busy_o) begin
        kind_q   <= job_i;
        active_q <= 1'b1;
        pos_q    <= '0;
        phase_q  <= '0;
        block_q  <= '0;
        five_q   <= '0;
        unique case (job_i)
          FeedSweep: begin
            dopp_q <= (DoppW + 1)'($signed(search_i.dopp_start));
            pass_q <= 1'b0;
            slot_q <= '0;
          end
          FeedRecompute: begin
            dopp_q <= (DoppW + 1)'(peak_dopp_i);
            pass_q <= peak_pass_i;
            slot_q <= peak_pass_i ? 4'(search_i.ncoh) : '0;
          end
          FeedFive: begin
            dopp_q <= (DoppW + 1)'(peak_dopp_i) - (DoppW + 1)'(1);
            pass_q <= peak_pass_i;
            slot_q <= '0;
          end
          default: begin
            dopp_q <= '0;
            pass_q <= 1'b0;
            slot_q <= '0;
          end
        endcase
      end else if (issue) begin
        pos_q   <= pos_q + 1'b1;
        phase_q <= phase_q + PhaseW'(code_length_i);
        if (frame_end) begin
          pos_q   <= '0;
          phase_q <= '0;
          if (last_frame) begin
            active_q <= 1'b0;
          end
          unique case (kind_q)
            FeedSweep: begin
              block_q <= last_block ? '0 : block_q + 1'b1;
              slot_q  <= slot_q + 1'b1;
              if (last_block && !last_pass) begin
                pass_q <= 1'b1;
              end
              if (last_block && last_pass) begin
                pass_q <= 1'b0;
                slot_q <= '0;
                dopp_q <= next_dopp;
              end
            end
            FeedRecompute: begin
              block_q <= block_q + 1'b1;
              slot_q  <= slot_q + 1'b1;
            end
            // Rows alternate between the two aligned blocks, half a bin apart.
            FeedFive: begin
              five_q <= five_q + 1'b1;
              dopp_q <= dopp_q + (DoppW + 1)'(five_q[0] ^ pass_q);
            end
            default: ;
          endcase
        end
      end
    end
  end

  // ISSUE
  // Rows read the rotated signal bin and the replica bin. The replica frame
  // reads the chip of each sample from the chip words in the signal RAM.
  logic [SpecAddrW-1:0] folded;
  logic [LagW:0] chip;
  logic [LagW:0] frac;

  assign folded = (SpecAddrW'(pos_q) << geom_i.fold_log2) + SpecAddrW'(dopp_q);
  assign chip = (LagW + 1)'(phase_q >> geom_i.code_log2);
  assign frac = (LagW + 1)'(phase_q) & (LagW + 1)'(last_pos);

  assign sig_req_o = issue;
  assign sig_addr_o = (kind_q == FeedReplica) ? SpecAddrW'(chip >> 4)
      : base | (folded & block_mask);
  assign rep_req_o = issue && kind_q != FeedReplica;
  assign rep_addr_o = pos_q;

  // Replica subcarriers of this sample
  logic [LagW+4:0] twelfth;
  logic            sub_one;
  logic            sub_six;

  assign twelfth = ((LagW + 5)'(frac) << 3) + ((LagW + 5)'(frac) << 2);
  assign sub_one = frac[geom_i.code_log2-1'b1];
  assign sub_six = twelfth[5'(geom_i.code_log2)];

  // TAG
  always_comb begin
    tag_o             = '0;
    tag_o.first_block = block_q == '0 || kind_q == FeedFive;
    tag_o.last_block  = last_block || kind_q == FeedFive;
    tag_o.dopp        = DoppW'(dopp_q);
    tag_o.pass        = pass_q;
    tag_o.five        = five_q;
    unique case (kind_q)
      FeedReplica:   tag_o.kind = FrameReplica;
      FeedSweep:     tag_o.kind = FrameSweep;
      FeedRecompute: tag_o.kind = FrameRecompute;
      default:       tag_o.kind = FrameFive;
    endcase
  end

  assign tag_valid_o = issue && pos_q == '0;

  // PIPELINE
  typedef struct packed {
    logic       valid;
    logic       first;
    logic       replica;
    logic [3:0] bit_index;
    logic       sub_one;
    logic       sub_six;
  } ctrl_t;

  ctrl_t              ctrl_q         [Latency];
  logic signed [ 7:0] sig_re_q;
  logic signed [ 7:0] sig_im_q;
  logic signed [ 7:0] rep_re_q;
  logic signed [ 7:0] rep_im_q;
  logic signed [15:0] replica_q;
  logic signed [15:0] replica_delay_q[      2];
  logic signed [15:0] prod_rr;
  logic signed [15:0] prod_ii;
  logic signed [15:0] prod_ri;
  logic signed [15:0] prod_ir;
  logic signed [15:0] out_re_q;
  logic signed [15:0] out_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Latency; stage++) begin
        ctrl_q[stage] <= '0;
      end
      flight_q <= '0;
    end else begin
      ctrl_q[0] <= '{
          valid: issue,
          first: pos_q == '0,
          replica: kind_q == FeedReplica,
          bit_index: chip[3:0],
          sub_one: sub_one,
          sub_six: sub_six
      };
      for (int stage = 1; stage < Latency; stage++) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
      flight_q <= flight_q + FlightW'(issue) - FlightW'(ctrl_q[Latency-1].valid);
    end
  end

  // Replica level of the sample, one clock after the chip word arrived
  /* verilator lint_off UNUSEDSIGNAL */  // only the chip and subcarrier fields are needed here
  ctrl_t              read_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               chip_minus;
  logic signed [15:0] level;

  assign read_ctrl  = ctrl_q[ReadLatency-1];
  assign chip_minus = sig_rdata_i[read_ctrl.bit_index];

  always_comb begin
    level = 16'sd1 <<< RepShiftBpsk;
    if (search_i.modulation == ModSinBoc || (search_i.modulation == ModCboc && search_i.sinboc)) begin
      level = read_ctrl.sub_one ? -(16'sd1 <<< RepShiftBpsk) : (16'sd1 <<< RepShiftBpsk);
    end else if (search_i.modulation == ModCboc) begin
      // CBOC(+) on the data component, CBOC(-) on the pilot
      unique case ({
        read_ctrl.sub_one, read_ctrl.sub_six ^ (search_i.comp == CompPilot)
      })
        2'b00:   level = 16'sd25 <<< RepShiftCboc;
        2'b01:   level = 16'sd13 <<< RepShiftCboc;
        2'b10:   level = -(16'sd13 <<< RepShiftCboc);
        default: level = -(16'sd25 <<< RepShiftCboc);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    sig_re_q           <= sig_rdata_i[15:8];
    sig_im_q           <= sig_rdata_i[7:0];
    rep_re_q           <= rep_rdata_i[15:8];
    rep_im_q           <= rep_rdata_i[7:0];
    replica_q          <= chip_minus ? -level : level;
    replica_delay_q[0] <= replica_q;
    replica_delay_q[1] <= replica_delay_q[0];
  end

  // Product with the stored conjugate replica
  svr_mul #(
      .AW    (8),
      .BW    (8),
      .Signed(1'b1),
      .Slices(1)
  ) u_mul_rr (
      .clk(clk),
      .a_i(sig_re_q),
      .b_i(rep_re_q),
      .p_o(prod_rr)
  );

  svr_mul #(
      .AW    (8),
      .BW    (8),
      .Signed(1'b1),
      .Slices(1)
  ) u_mul_ii (
      .clk(clk),
      .a_i(sig_im_q),
      .b_i(rep_im_q),
      .p_o(prod_ii)
  );

  svr_mul #(
      .AW    (8),
      .BW    (8),
      .Signed(1'b1),
      .Slices(1)
  ) u_mul_ri (
      .clk(clk),
      .a_i(sig_re_q),
      .b_i(rep_im_q),
      .p_o(prod_ri)
  );

  svr_mul #(
      .AW    (8),
      .BW    (8),
      .Signed(1'b1),
      .Slices(1)
  ) u_mul_ir (
      .clk(clk),
      .a_i(sig_im_q),
      .b_i(rep_re_q),
      .p_o(prod_ir)
  );

  // Both rails stay within 2 x 127^2, so the sums need no clip.
  always_ff @(posedge clk) begin
    if (ctrl_q[Latency-2].replica) begin
      out_re_q <= replica_delay_q[1];
      out_im_q <= '0;
    end else begin
      out_re_q <= prod_rr - prod_ii;
      out_im_q <= prod_ri + prod_ir;
    end
  end

  // OUTPUT
  logic [MaskW-1:0] replica_mask;

  assign replica_mask = MaskW'((1 << ((geom_i.code_log2 >> 1) + 4'd2)) - 1);

  assign smp_valid_o  = ctrl_q[Latency-1].valid;
  always_comb begin
    smp_o           = '0;
    smp_o.first     = ctrl_q[Latency-1].first;
    smp_o.inverse   = !ctrl_q[Latency-1].replica;
    smp_o.log2_size = geom_i.code_log2;
    smp_o.scale     = ctrl_q[Latency-1].replica ? replica_mask : search_i.inv_mask;
    smp_o.re        = out_re_q;
    smp_o.im        = out_im_q;
  end

  assign busy_o = active_q || flight_q != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // checks sample rst_n only to disable themselves
  assert property (@(posedge clk) disable iff (!rst_n) job_valid_i |-> !busy_o)
  else $error("feed job started while busy");
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid_o |-> 32'(level_i) < Depth)
  else $error("feed pushed into a full input FIFO");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && kind_q == FeedReplica |-> chip < (LagW + 1)'(1 << ChipW))
  else $error("replica chip beyond the longest code");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
