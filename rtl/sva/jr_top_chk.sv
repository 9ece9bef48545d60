// Top-level checker

module jr_top_chk
  import jr_pkg::*;
(
    input logic clk_bx_i,
    input logic clk_480_i,
    input logic rst_bx_ni,
    input logic rst_480_ni,
    input logic rst_bx_n,
    input logic bx_valid,
    input logic periph_in_reset_bx,
    input logic trig_col_read_valid,
    input logic trig_evb_desc_valid,
    input logic trig_evb_desc_owner,
    input logic evb_trig_desc_ready
);

  localparam int unsigned ReleaseBcs = 2 + ColBcastStages;

  logic                  joint_rst_n;
  logic [ReleaseBcs-1:0] valid_history_q;

  // Sample the periphery state once per BC. Only a reset of both domains clears the history,
  // so a matrix reset alone must not change what the matrix sees of the periphery.
  assign joint_rst_n = rst_bx_ni || rst_480_ni;

  always_ff @(posedge clk_bx_i or negedge joint_rst_n) begin
    if (!joint_rst_n) begin
      valid_history_q <= '0;
    end else begin
      valid_history_q <= {valid_history_q[ReleaseBcs-2:0], bx_valid};
    end
  end

  // The matrix sees a periphery reset within two BCs
  periph_reset_seen_a :
  assert property (@(posedge clk_bx_i) !rst_bx_n || valid_history_q[1] || periph_in_reset_bx);

  // It sees the periphery running once the delay line holds running words, also just after a
  // matrix reset alone
  periph_running_seen_a :
  assert property (@(posedge clk_bx_i) !rst_bx_n || !(&valid_history_q) || !periph_in_reset_bx);

  // No read on the broadcast is dropped at the column foot, so every read sent returns its
  // empty marker
  read_taken_a :
  assert property (@(posedge clk_bx_i) !rst_bx_n || !(periph_in_reset_bx && trig_col_read_valid));

  // The read queue of the trigger unit counts on the event builder taking an owner read in the
  // cycle it is offered. A later hand-over can make two owner reads meet in one BC.
  owner_read_taken_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_480_ni)
      trig_evb_desc_valid && trig_evb_desc_owner |-> evb_trig_desc_ready);

endmodule

bind jr_top jr_top_chk u_jr_top_chk (
    .clk_bx_i           (clk_bx_i),
    .clk_480_i          (clk_480_i),
    .rst_bx_ni          (rst_bx_ni),
    .rst_480_ni         (rst_480_ni),
    .rst_bx_n           (rst_bx_n),
    .bx_valid           (bx_valid),
    .periph_in_reset_bx (periph_in_reset_bx),
    .trig_col_read_valid(trig_col_bcast.read_valid),
    .trig_evb_desc_valid(trig_evb_desc_valid),
    .trig_evb_desc_owner(trig_evb_desc.owner),
    .evb_trig_desc_ready(evb_trig_desc_ready)
);
