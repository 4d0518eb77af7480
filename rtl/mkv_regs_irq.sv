// Interrupt aggregator: the W1C status registers, their enables and irq_o,
// the registered OR of every status bit ANDed with its enable.
module mkv_regs_irq
  import mkv_pkg::*;
  import mkv_regs_pkg::*;
#(
    parameter int unsigned NumIn  = 8,
    parameter int unsigned NumOut = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode stage
    input  logic      acc_irq_valid_s1_i,
    input  reg_off_t  acc_irq_off_s1_i,
    input  logic      acc_irq_we_s1_i,
    input  reg_data_t acc_irq_wdata_s1_i,
    input  reg_be_t   acc_irq_be_s1_i,
    output logic      irq_acc_hit_s1_o,
    output reg_data_t irq_acc_rdata_s1_o,

    // Event sources, one-cycle pulses
    input int_bits_t             src_irq_int_set_i,
    input err_bits_t             src_irq_err_set_i,
    input wake_bits_t            src_irq_wake_set_i,
    input logic       [ NumIn:0] src_irq_in_done_i,
    input logic       [NumOut:0] src_irq_out_done_i,
    input logic       [ NumIn:0] src_irq_in_err_i,
    input logic       [NumOut:0] src_irq_out_err_i,
    input logic       [ NumIn:0] src_irq_underrun_i,
    input logic       [ NumIn:0] src_irq_cfg_err_in_i,
    input logic       [NumOut:0] src_irq_cfg_err_out_i,

    output logic irq_o
);

  localparam int unsigned IntW = $bits(int_bits_t);
  localparam int unsigned ErrW = $bits(err_bits_t);
  localparam int unsigned WakeW = $bits(wake_bits_t);
  localparam int unsigned InW = NumIn + 1;
  localparam int unsigned OutW = NumOut + 1;

  reg_data_t             clr_bits;
  logic                  clr_bits_unused;
  logic                  wr_s1;

  int_bits_t             int_status;
  err_bits_t             err_status;
  wake_bits_t            wake_status;
  logic       [ InW-1:0] in_done;
  logic       [OutW-1:0] out_done;
  logic       [ InW-1:0] in_err;
  logic       [OutW-1:0] out_err;
  logic       [ InW-1:0] underrun;
  logic       [ InW-1:0] cfg_err_in;
  logic       [OutW-1:0] cfg_err_out;

  int_bits_t             int_enable_q;
  logic       [ InW-1:0] in_done_en_q;
  logic       [OutW-1:0] out_done_en_q;
  logic       [ InW-1:0] in_err_en_q;
  logic       [OutW-1:0] out_err_en_q;
  logic       [ InW-1:0] underrun_en_q;

  logic                  irq_d;
  logic                  irq_q;

  assign wr_s1    = acc_irq_valid_s1_i & acc_irq_we_s1_i;
  assign clr_bits = be_mask(acc_irq_wdata_s1_i, acc_irq_be_s1_i);
  assign clr_bits_unused = ^clr_bits[ObiDataW-1:IntW];  // widest register is INT_STATUS

  // Write strobe of one register of this block.
  function automatic logic wr_at(reg_off_t off);
    return wr_s1 && (acc_irq_off_s1_i == off);
  endfunction

  // ------------------------------------------------------------------------
  // Status, W1C
  // ------------------------------------------------------------------------
  mkv_regs_w1c #(
      .Width(IntW)
  ) u_int_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_int_set_i),
      .acc_w1c_clr_i(wr_at(IntStatusOff) ? clr_bits[IntW-1:0] : '0),
      .w1c_status_o (int_status)
  );

  mkv_regs_w1c #(
      .Width(ErrW)
  ) u_err_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_err_set_i),
      .acc_w1c_clr_i(wr_at(ErrStatusOff) ? clr_bits[ErrW-1:0] : '0),
      .w1c_status_o (err_status)
  );

  mkv_regs_w1c #(
      .Width(WakeW)
  ) u_wake_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_wake_set_i),
      .acc_w1c_clr_i(wr_at(WakeStatusOff) ? clr_bits[WakeW-1:0] : '0),
      .w1c_status_o (wake_status)
  );

  mkv_regs_w1c #(
      .Width(InW)
  ) u_in_done (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_in_done_i),
      .acc_w1c_clr_i(wr_at(InDoneOff) ? clr_bits[InW-1:0] : '0),
      .w1c_status_o (in_done)
  );

  mkv_regs_w1c #(
      .Width(OutW)
  ) u_out_done (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_out_done_i),
      .acc_w1c_clr_i(wr_at(OutDoneOff) ? clr_bits[OutW-1:0] : '0),
      .w1c_status_o (out_done)
  );

  mkv_regs_w1c #(
      .Width(InW)
  ) u_in_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_in_err_i),
      .acc_w1c_clr_i(wr_at(InErrOff) ? clr_bits[InW-1:0] : '0),
      .w1c_status_o (in_err)
  );

  mkv_regs_w1c #(
      .Width(OutW)
  ) u_out_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_out_err_i),
      .acc_w1c_clr_i(wr_at(OutErrOff) ? clr_bits[OutW-1:0] : '0),
      .w1c_status_o (out_err)
  );

  mkv_regs_w1c #(
      .Width(InW)
  ) u_underrun (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_underrun_i),
      .acc_w1c_clr_i(wr_at(UnderrunOff) ? clr_bits[InW-1:0] : '0),
      .w1c_status_o (underrun)
  );

  mkv_regs_w1c #(
      .Width(InW)
  ) u_cfg_err_in (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_cfg_err_in_i),
      .acc_w1c_clr_i(wr_at(CfgErrInOff) ? clr_bits[InW-1:0] : '0),
      .w1c_status_o (cfg_err_in)
  );

  mkv_regs_w1c #(
      .Width(OutW)
  ) u_cfg_err_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_w1c_set_i(src_irq_cfg_err_out_i),
      .acc_w1c_clr_i(wr_at(CfgErrOutOff) ? clr_bits[OutW-1:0] : '0),
      .w1c_status_o (cfg_err_out)
  );

  // ------------------------------------------------------------------------
  // Enables, RW
  // ------------------------------------------------------------------------
  logic int_enable_en;
  assign int_enable_en = wr_at(IntEnableOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_enable_q <= '0;
    end else if (int_enable_en) begin
      int_enable_q <=
          int_bits_t'(be_merge(reg_data_t'(int_enable_q), acc_irq_wdata_s1_i, acc_irq_be_s1_i));
    end
  end

  logic in_done_mask_en;
  assign in_done_mask_en = wr_at(InDoneEnOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_done_en_q <= '0;
    end else if (in_done_mask_en) begin
      in_done_en_q <=
          InW'(be_merge(reg_data_t'(in_done_en_q), acc_irq_wdata_s1_i, acc_irq_be_s1_i));
    end
  end

  logic out_done_mask_en;
  assign out_done_mask_en = wr_at(OutDoneEnOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_done_en_q <= '0;
    end else if (out_done_mask_en) begin
      out_done_en_q <=
          OutW'(be_merge(reg_data_t'(out_done_en_q), acc_irq_wdata_s1_i, acc_irq_be_s1_i));
    end
  end

  logic in_err_mask_en;
  assign in_err_mask_en = wr_at(InErrEnOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_err_en_q <= '0;
    end else if (in_err_mask_en) begin
      in_err_en_q <= InW'(be_merge(reg_data_t'(in_err_en_q), acc_irq_wdata_s1_i, acc_irq_be_s1_i));
    end
  end

  logic out_err_mask_en;
  assign out_err_mask_en = wr_at(OutErrEnOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_err_en_q <= '0;
    end else if (out_err_mask_en) begin
      out_err_en_q <=
          OutW'(be_merge(reg_data_t'(out_err_en_q), acc_irq_wdata_s1_i, acc_irq_be_s1_i));
    end
  end

  logic underrun_mask_en;
  assign underrun_mask_en = wr_at(UnderrunEnOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      underrun_en_q <= '0;
    end else if (underrun_mask_en) begin
      underrun_en_q <=
          InW'(be_merge(reg_data_t'(underrun_en_q), acc_irq_wdata_s1_i, acc_irq_be_s1_i));
    end
  end

  // ------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------
  always_comb begin
    irq_acc_hit_s1_o   = 1'b1;
    irq_acc_rdata_s1_o = '0;
    case (acc_irq_off_s1_i)
      IntStatusOff:  irq_acc_rdata_s1_o = reg_data_t'(int_status);
      IntEnableOff:  irq_acc_rdata_s1_o = reg_data_t'(int_enable_q);
      ErrStatusOff:  irq_acc_rdata_s1_o = reg_data_t'(err_status);
      InDoneOff:     irq_acc_rdata_s1_o = reg_data_t'(in_done);
      InDoneEnOff:   irq_acc_rdata_s1_o = reg_data_t'(in_done_en_q);
      OutDoneOff:    irq_acc_rdata_s1_o = reg_data_t'(out_done);
      OutDoneEnOff:  irq_acc_rdata_s1_o = reg_data_t'(out_done_en_q);
      InErrOff:      irq_acc_rdata_s1_o = reg_data_t'(in_err);
      InErrEnOff:    irq_acc_rdata_s1_o = reg_data_t'(in_err_en_q);
      OutErrOff:     irq_acc_rdata_s1_o = reg_data_t'(out_err);
      OutErrEnOff:   irq_acc_rdata_s1_o = reg_data_t'(out_err_en_q);
      UnderrunOff:   irq_acc_rdata_s1_o = reg_data_t'(underrun);
      UnderrunEnOff: irq_acc_rdata_s1_o = reg_data_t'(underrun_en_q);
      CfgErrInOff:   irq_acc_rdata_s1_o = reg_data_t'(cfg_err_in);
      CfgErrOutOff:  irq_acc_rdata_s1_o = reg_data_t'(cfg_err_out);
      WakeStatusOff: irq_acc_rdata_s1_o = reg_data_t'(wake_status);
      default:       irq_acc_hit_s1_o = 1'b0;
    endcase
  end

  // ------------------------------------------------------------------------
  // Interrupt line, registered
  // ------------------------------------------------------------------------
  assign irq_d = |{int_status & int_enable_q,
                   in_done & in_done_en_q,
                   out_done & out_done_en_q,
                   in_err & in_err_en_q,
                   out_err & out_err_en_q,
                   underrun & underrun_en_q};

  logic irq_en;
  assign irq_en = irq_d ^ irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else if (irq_en) begin
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

endmodule
