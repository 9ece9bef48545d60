// Monitoring unit checker

module jr_mon_chk
  import jr_pkg::*;
  import jr_evb_pkg::LossReportWidth;
  import jr_evb_pkg::ClusterItemHitsMax;
#(
    parameter  int unsigned NUM_CORE_COLS = 2,
    localparam int unsigned CountWidth    = LossReportWidth,
    localparam int unsigned PendWidth     = $clog2(PhasesPerBc * ((1 << CountWidth) - 1) + 1),
    localparam int unsigned NumLossCauses = 2
) (
    input logic                                                              clk_i,
    input logic                                                              rst_ni,
    input logic        [   PhaseWidth-1:0]                                   bx_phase_i,
    input logic                                                              bx_start_i,
    input logic        [NumHitOrLines-1:0]                                   hitor_mask,
    input logic                                                              evb_mon_loss_valid_i,
    input logic        [ CoreColWidth-1:0]                                   evb_mon_loss_column_i,
    input loss_cause_e                                                       evb_mon_loss_cause_i,
    input logic        [   CountWidth-1:0]                                   evb_mon_loss_count_i,
    input logic                                                              mon_out_svc_valid_o,
    input svc_kind_e                                                         mon_out_svc_kind,
    input logic        [MonIndexWidth-1:0]                                   mon_out_svc_index,
    input logic        [             31:0]                                   mon_out_svc_value,
    input logic                                                              out_mon_svc_ready_i,
    input logic        [             31:0]                                   mon_cfg_value_o,
    input logic        [NumHitOrLines-1:0]                                   hit_or_o,
    input logic                                                              loss_valid,
    input logic        [ CoreColWidth-1:0]                                   loss_column,
    input logic                                                              loss_truncated,
    input logic        [   CountWidth-1:0]                                   loss_count,
    input logic        [NUM_CORE_COLS-1:0][NumLossCauses-1:0][PendWidth-1:0] pend,
    input logic                                                              register_slot,
    input logic                                                              word_slot,
    input logic                                                              refresh_slot,
    input logic                                                              pass_window,
    input logic        [              2:0]                                   pass_address,
    input logic                                                              words_loaded
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  logic [     PendWidth:0] pend_next;
  logic                    report_seen_q;
  logic [CoreColWidth-1:0] report_column_q;
  logic                    report_truncated_q;
  logic [   PendWidth-1:0] report_added_q;
  logic [   PendWidth-1:0] report_alone_q;
  logic [   PendWidth-1:0] report_pend;
  logic                    timer_running_q;

  // Timer contract, from its first BC start on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_running_q <= 1'b0;
    end else if (bx_start_i) begin
      timer_running_q <= 1'b1;
    end
  end

  phase_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bx_phase_i <= LastPhase);

  start_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bx_start_i |-> bx_phase_i == '0);

  phase_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_running_q |=> bx_phase_i == (($past(
      bx_phase_i
  ) == LastPhase) ? '0 : $past(
      bx_phase_i
  ) + 1'b1));

  // Read slots decoded a cycle ahead match the phase
  read_slots_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_running_q |=>
      register_slot == (bx_phase_i == LastPhase) && word_slot == (bx_phase_i == '0)
      && refresh_slot == (bx_phase_i == PhaseWidth'(10))
      && pass_window == (bx_phase_i >= PhaseWidth'(1) && bx_phase_i <= PhaseWidth'(8))
      && (!pass_window || 32'(pass_address) == 32'(bx_phase_i) - 1));

  // Loss reports name a column and an event builder cause
  loss_column_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evb_mon_loss_valid_i |-> 32'(evb_mon_loss_column_i) < NUM_CORE_COLS);

  loss_cause_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evb_mon_loss_valid_i |-> evb_mon_loss_cause_i inside {LOSS_TAG_TIMEOUT, LOSS_TRUNCATED});

  // A report counts at most the hits of one clustered item
  loss_count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evb_mon_loss_valid_i |-> 32'(evb_mon_loss_count_i) <= ClusterItemHitsMax);

  loss_count_wide_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      evb_mon_loss_valid_i && (32'(evb_mon_loss_count_i) > RegionPixels));

  // Pending losses never wrap between folds
  assign pend_next = (PendWidth + 1)'(pend[loss_column][loss_truncated])
      + (PendWidth + 1)'(loss_count);

  pend_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loss_valid |-> !pend_next[PendWidth]);

  // A report adds its whole count to the pending losses, or starts them again at a fold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_seen_q <= 1'b0;
    end else begin
      report_seen_q <= loss_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    report_column_q    <= loss_column;
    report_truncated_q <= loss_truncated;
    report_added_q     <= pend_next[PendWidth-1:0];
    report_alone_q     <= PendWidth'(loss_count);
  end

  assign report_pend = pend[report_column_q][report_truncated_q];

  pend_add_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_seen_q |-> (report_pend == report_added_q) || (report_pend == report_alone_q));

  // Monitor words: one per BC, offered from phase 1, held until taken
  word_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_out_svc_valid_o && !out_mon_svc_ready_i |=> mon_out_svc_valid_o
      && $stable(
      mon_out_svc_kind
  ) && $stable(
      mon_out_svc_index
  ));

  // A waiting word takes new counts only at a BC boundary
  word_value_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_out_svc_valid_o && !out_mon_svc_ready_i && bx_phase_i != LastPhase |=> $stable(
      mon_out_svc_value
  ));

  word_offer_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      mon_out_svc_valid_o
  ) |-> bx_phase_i == PhaseWidth'(1));

  // A word load settles in phase 1, clear of the read, refresh and commit slots
  word_load_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      words_loaded |-> bx_phase_i == PhaseWidth'(1));

  word_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_out_svc_valid_o |-> mon_out_svc_kind == SVC_MONITOR);

  // Register value and hit-OR change only at a BC boundary
  register_value_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bx_phase_i != '0 |-> $stable(
      mon_cfg_value_o
  ));

  hit_or_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bx_phase_i != '0 |-> $stable(hit_or_o));

  hit_or_mask_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bx_phase_i == '0 |-> (hit_or_o & ~$past(
      hitor_mask
  )) == '0);

  // Nothing is offered in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !mon_out_svc_valid_o && hit_or_o == '0
      && mon_cfg_value_o == '0);

endmodule

bind jr_mon jr_mon_chk #(
    .NUM_CORE_COLS(NUM_CORE_COLS)
) u_jr_mon_chk (
    .clk_i                (clk_480_i),
    .rst_ni               (rst_ni),
    .bx_phase_i           (bx_phase_i),
    .bx_start_i           (bx_start_i),
    .hitor_mask           (cfg_i.hitor_mask),
    .evb_mon_loss_valid_i (evb_mon_loss_valid_i),
    .evb_mon_loss_column_i(evb_mon_loss_column_i),
    .evb_mon_loss_cause_i (evb_mon_loss_cause_i),
    .evb_mon_loss_count_i (evb_mon_loss_count_i),
    .mon_out_svc_valid_o  (mon_out_svc_valid_o),
    .mon_out_svc_kind     (mon_out_svc_o.kind),
    .mon_out_svc_index    (mon_out_svc_o.index),
    .mon_out_svc_value    (mon_out_svc_o.value),
    .out_mon_svc_ready_i  (out_mon_svc_ready_i),
    .mon_cfg_value_o      (mon_cfg_value_o),
    .hit_or_o             (hit_or_o),
    .loss_valid           (loss_valid_q),
    .loss_column          (loss_column_q),
    .loss_truncated       (loss_truncated_q),
    .loss_count           (loss_count_q),
    .pend                 (u_counters.pend_q),
    .register_slot        (register_slot_q),
    .word_slot            (word_slot_q),
    .refresh_slot         (refresh_slot_q),
    .pass_window          (pass_window_q),
    .pass_address         (pass_address_q),
    .words_loaded         (u_words.loaded_q)
);
