// Top-level checker

module jr_top_chk
  import jr_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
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
    input logic evb_trig_desc_ready,
    input matrix_cfg_t cfg_col_matrix_cfg,
    input pixcfg_ctrl_t cfg_col_pixcfg[NUM_CORE_COLS]
);

  localparam int unsigned ReleaseBcs = 2 + ColBcastStages;

  // The matrix sees the periphery running from BC e + 13, where clk_480 edge 12 e + j first
  // samples the release, and in reset from the second clk_bx edge after the fall
  localparam int unsigned HeldBcsAfterRelease = 12;
  localparam int unsigned HoldCountWidth = $clog2(HeldBcsAfterRelease + 2);
  localparam logic [HoldCountWidth-1:0] HoldOpen = HoldCountWidth'(HeldBcsAfterRelease + 1);
  localparam int unsigned FacingWidth = $bits(matrix_cfg_t) + NUM_CORE_COLS * $bits(pixcfg_ctrl_t);

  logic                      joint_rst_n;
  logic [    ReleaseBcs-1:0] valid_history_q;
  logic                      periph_low_since_bx_q;
  logic                      periph_rst_sampled_q;
  logic [HoldCountWidth-1:0] hold_count_d;
  logic [HoldCountWidth-1:0] hold_count_q;
  logic                      hold_next_d;
  logic                      hold_next_q;
  logic                      hold_now_q;
  logic                      bx_toggle_q;
  logic [   FacingWidth-1:0] facing;
  logic [   FacingWidth-1:0] facing_mid_q;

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

  // Note a periphery reset held at any time since the last clk_bx edge
  always_ff @(posedge clk_bx_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      periph_low_since_bx_q <= 1'b1;
    end else begin
      periph_low_since_bx_q <= 1'b0;
    end
  end

  // Sample the periphery reset on clk_480. Seen from a clk_bx edge this is the value at the
  // clk_480 edge before, so a release that only the clk_bx edge itself samples has j = 0.
  always_ff @(posedge clk_480_i or negedge rst_480_ni) begin
    if (!rst_480_ni) begin
      periph_rst_sampled_q <= 1'b0;
    end else begin
      periph_rst_sampled_q <= 1'b1;
    end
  end

  // Count the BCs the matrix must still see the periphery in reset after the next one. At
  // clk_bx edge x a release sampled at clk_480 edge 12 x gives e = x, and one sampled earlier
  // in the BC before gives e = x - 1.
  always_comb begin
    hold_next_d  = 1'b0;
    hold_count_d = '0;
    if (!rst_480_ni) begin
      hold_next_d  = 1'b1;
      hold_count_d = HoldOpen;
    end else if (!periph_rst_sampled_q) begin
      hold_next_d  = 1'b1;
      hold_count_d = HoldCountWidth'(HeldBcsAfterRelease - 1);
    end else if (periph_low_since_bx_q) begin
      hold_next_d  = 1'b1;
      hold_count_d = HoldCountWidth'(HeldBcsAfterRelease - 2);
    end else if (hold_count_q != '0) begin
      hold_next_d  = 1'b1;
      hold_count_d = hold_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_bx_i) begin
    hold_count_q <= hold_count_d;
    hold_next_q  <= hold_next_d;
    hold_now_q   <= hold_next_q;
  end

  // The matrix sees the periphery in reset exactly from the BC after the first clk_bx edge that
  // samples the fall up to BC e + 12, for a release in any phase
  periph_reset_held_a :
  assert property (@(posedge clk_bx_i) !rst_bx_n || !hold_now_q || periph_in_reset_bx);

  periph_reset_released_a :
  assert property (@(posedge clk_bx_i) !rst_bx_n || hold_now_q || !periph_in_reset_bx);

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

  // Toggle on every clk_bx edge, so that a change seen at a clk_480 edge marks the clk_480 edge
  // that coincided with a clk_bx edge, wherever the periphery stands
  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      bx_toggle_q <= 1'b0;
    end else begin
      bx_toggle_q <= !bx_toggle_q;
    end
  end

  // Gather the matrix-facing registers of jr_cfg, and take them in the middle of each cycle
  always_comb begin
    facing = '0;
    facing[$bits(matrix_cfg_t)-1:0] = cfg_col_matrix_cfg;
    for (int unsigned col = 0; col < NUM_CORE_COLS; col++) begin
      facing[$bits(matrix_cfg_t)+col*$bits(pixcfg_ctrl_t)+:$bits(pixcfg_ctrl_t)] =
          cfg_col_pixcfg[col];
    end
  end

  always_ff @(negedge clk_480_i) begin
    facing_mid_q <= facing;
  end

  // The matrix configuration copy and the pixel configuration step drivers change only at a
  // clk_bx edge, as the multicycle paths into the matrix assume, in a periphery reset too. A
  // change is seen at the falling clk_480 edge after it, which must follow a clk_bx edge, and
  // nothing changes in the second half of a cycle. Only a matrix reset, which clears what they
  // drive, may see them change at another time.
  facing_bx_edge_a :
  assert property (@(negedge clk_480_i) disable iff (!rst_bx_n) $changed(
      facing
  ) |-> $changed(
      bx_toggle_q
  ));

  facing_steady_a :
  assert property (@(posedge clk_480_i) disable iff (!rst_bx_n) facing == facing_mid_q);

endmodule

bind jr_top jr_top_chk #(
    .NUM_CORE_COLS(NUM_CORE_COLS)
) u_jr_top_chk (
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
    .evb_trig_desc_ready(evb_trig_desc_ready),
    .cfg_col_matrix_cfg (cfg_col_matrix_cfg),
    .cfg_col_pixcfg     (cfg_col_pixcfg)
);
