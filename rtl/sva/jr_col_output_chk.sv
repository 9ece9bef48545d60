// Column output checker

module jr_col_output_chk
  import jr_pkg::*;
(
    input logic                      clk_bx_i,
    input logic                      rst_bx_ni,
    input logic                      periph_rst_i,
    input logic                      send,
    input logic                      col_evb_beat_valid_o,
    input logic [ColCreditWidth-1:0] evb_col_credit_i,
    input logic [ColCreditWidth-1:0] credit_q
);

  // Credits stay within the FIFO depth
  credit_range_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || (32'(credit_q) <= ColFifoDepth));

  send_needs_credit_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !send || (credit_q != '0));

  no_send_in_reset_a :
  assert property (@(posedge clk_bx_i) !rst_bx_ni || !periph_rst_i || !send);

  // Credit accounting
  credit_step_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) !periph_rst_i |=> credit_q == $past(
      credit_q - ColCreditWidth'(send) + evb_col_credit_i
  ));

  credit_restart_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni)
      periph_rst_i |=> 32'(credit_q) == ColFifoDepth);

  // One registered beat per sent credit
  beat_follows_send_a :
  assert property (@(posedge clk_bx_i) disable iff (!rst_bx_ni) col_evb_beat_valid_o == $past(
      send
  ));

endmodule

bind jr_col_output jr_col_output_chk u_jr_col_output_chk (
    .clk_bx_i            (clk_bx_i),
    .rst_bx_ni           (rst_bx_ni),
    .periph_rst_i        (periph_rst_i),
    .send                (send),
    .col_evb_beat_valid_o(col_evb_beat_valid_o),
    .evb_col_credit_i    (evb_col_credit_i),
    .credit_q            (credit_q)
);
