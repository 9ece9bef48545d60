// Column output register and credits

module jr_col_output
  import jr_pkg::*;
(
    input  logic                           clk_bx_i,
    input  logic                           rst_bx_ni,
    input  logic                           periph_rst_i,
    input  logic                           seg_out_beat_valid_i,
    output logic                           out_seg_beat_ready_o,
    input  col_beat_t                      seg_out_beat_i,
    output logic                           col_evb_beat_valid_o,
    output col_beat_t                      col_evb_beat_o,
    input  logic      [ColCreditWidth-1:0] evb_col_credit_i
);

  localparam logic [ColCreditWidth-1:0] CreditReset = ColCreditWidth'(ColFifoDepth);

  logic                           send;
  logic                           credit_enable;
  logic      [ColCreditWidth-1:0] credit_d;
  logic      [ColCreditWidth-1:0] credit_q;
  logic                           beat_valid_q;
  col_beat_t                      beat_q;

  // Send one beat per BC while a credit is left
  assign out_seg_beat_ready_o = (credit_q != '0) && !periph_rst_i;
  assign send = seg_out_beat_valid_i && out_seg_beat_ready_o;

  // Credits come back at the end of the BC they are presented in
  assign credit_enable = periph_rst_i || send || (evb_col_credit_i != '0);

  always_comb begin
    if (periph_rst_i) begin
      credit_d = CreditReset;
    end else begin
      credit_d = credit_q - ColCreditWidth'(send) + evb_col_credit_i;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      credit_q <= CreditReset;
    end else if (credit_enable) begin
      credit_q <= credit_d;
    end
  end

  // Output register
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= send;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      beat_q <= '0;
    end else if (send) begin
      beat_q <= seg_out_beat_i;
    end
  end

  assign col_evb_beat_valid_o = beat_valid_q;
  assign col_evb_beat_o = beat_q;

endmodule
