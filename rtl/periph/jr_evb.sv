// Event builder

module jr_evb
  import jr_pkg::*;
  import jr_evb_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input  logic                                                  clk_480_i,
    input  logic                                                  rst_ni,
    input  logic        [     PhaseWidth-1:0]                     bx_phase_i,
    input  logic                                                  bx_start_i,
    // Only the size cap, ToT suppression, ToA enable and cluster enable are read here
    // verilator lint_off UNUSEDSIGNAL
    input  periph_cfg_t                                           cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                  matrix_in_reset_i,
    input  logic        [  NUM_CORE_COLS-1:0]                     col_evb_beat_valid_i,
    input  col_beat_t   [  NUM_CORE_COLS-1:0]                     col_evb_beat_i,
    output logic        [  NUM_CORE_COLS-1:0][ColCreditWidth-1:0] evb_col_credit_o,
    input  logic                                                  trig_evb_desc_valid_i,
    input  read_desc_t                                            trig_evb_desc_i,
    output logic                                                  evb_trig_desc_ready_o,
    output logic                                                  evb_trig_issue_ok_o,
    output logic                                                  evb_trig_tag_free_valid_o,
    output logic        [       TagWidth-1:0]                     evb_trig_tag_free_tag_o,
    output logic                                                  evb_cfg_event_sent_o,
    input  logic                                                  out_evb_busy_i,
    output logic                                                  enc_out_valid_o,
    output block_t                                                enc_out_block_o,
    input  logic                                                  out_enc_ready_i,
    output logic                                                  evb_mon_loss_valid_o,
    output logic        [   CoreColWidth-1:0]                     evb_mon_loss_column_o,
    output loss_cause_e                                           evb_mon_loss_cause_o,
    output logic        [LossReportWidth-1:0]                     evb_mon_loss_count_o
);

  localparam int unsigned DescFifoDepth = 8;
  localparam int unsigned DescCountWidth = $clog2(DescFifoDepth + 1);
  localparam int unsigned OutstandingWidth = $clog2(SegTagQueueDepth + 1);
  localparam int unsigned ColFifoCountWidth = $clog2(ColFifoDepth + 1);
  localparam int unsigned SlotIndexWidth = $clog2(SlotsPerRow);
  localparam int unsigned FieldCountWidth = $clog2(EntrySlotsMax + 1);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);
  localparam logic [DescCountWidth-1:0] DescFull = DescCountWidth'(DescFifoDepth);
  localparam logic [OutstandingWidth-1:0] OutstandingMax = OutstandingWidth'(SegTagQueueDepth);

  logic                                                  write_phase_q;
  logic                                                  credit_load;
  logic                                                  desc_push;
  logic                                                  desc_issue;
  logic                                                  desc_pop_valid;
  read_desc_t                                            desc_pop_desc;
  logic                                                  drain_desc_pop;
  logic                                                  desc_pop;
  logic                                                  desc_owner_pop;
  logic       [DescCountWidth-1:0]                       desc_count;
  logic       [DescCountWidth-1:0]                       desc_count_next;
  logic       [DescCountWidth-1:0]                       owner_count_q;
  logic       [DescCountWidth-1:0]                       owner_count_d;
  logic                                                  owner_count_enable;
  logic       [DescCountWidth-1:0]                       stale_count_q;
  logic       [DescCountWidth-1:0]                       stale_count_d;
  logic                                                  stale_count_enable;
  logic                                                  desc_drain_stale;
  logic                                                  issue_ok_q;
  logic                                                  issue_ok_d;
  logic       [ NUM_CORE_COLS-1:0]                       col_push_valid;
  logic       [ NUM_CORE_COLS-1:0]                       col_push_ready;
  logic       [ NUM_CORE_COLS-1:0]                       col_push;
  logic       [ NUM_CORE_COLS-1:0]                       col_last_push;
  evb_beat_t  [ NUM_CORE_COLS-1:0]                       col_push_beat;
  logic       [ NUM_CORE_COLS-1:0]                       col_head_valid;
  logic       [ NUM_CORE_COLS-1:0]                       col_head_held;
  evb_beat_t  [ NUM_CORE_COLS-1:0]                       col_head;
  logic       [ NUM_CORE_COLS-1:0]                       drain_col_pop;
  logic       [ NUM_CORE_COLS-1:0]                       col_pop;
  logic       [ NUM_CORE_COLS-1:0][OutstandingWidth-1:0] col_outstanding_q;
  logic       [ NUM_CORE_COLS-1:0]                       col_room_next;
  logic       [ NUM_CORE_COLS-1:0][  ColCreditWidth-1:0] col_pop_count_q;
  logic       [ NUM_CORE_COLS-1:0][  ColCreditWidth-1:0] col_credit_q;
  logic                                                  drain_enc_item_valid;
  evb_item_t                                             drain_enc_item;
  logic                                                  enc_drain_item_ready;

  // Check configuration width
  if ($bits(cfg_i.size_cap) != SizeCapWidth) begin : g_size_cap_check
    $error("jr_evb expects a %0d-bit size cap", SizeCapWidth);
  end

  // Beat write and credit load strobes
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b0;
    end else begin
      write_phase_q <= bx_start_i;
    end
  end

  assign credit_load = (bx_phase_i == LastPhase);

  // ---------------------------------------------------------------------------
  // Read descriptors

  assign desc_push   = trig_evb_desc_valid_i && evb_trig_desc_ready_o;
  assign desc_issue  = desc_push && trig_evb_desc_i.owner;

  jr_fifo #(
      .Width($bits(read_desc_t)),
      .Depth(DescFifoDepth)
  ) u_desc_fifo (
      .clk_i       (clk_480_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(trig_evb_desc_valid_i),
      .push_ready_o(evb_trig_desc_ready_o),
      .push_data_i (trig_evb_desc_i),
      .pop_valid_o (desc_pop_valid),
      .pop_ready_i (drain_desc_pop),
      .pop_data_o  (desc_pop_desc),
      .count_o     (desc_count)
  );

  assign desc_pop = desc_pop_valid && drain_desc_pop;
  assign desc_owner_pop = desc_pop && desc_pop_desc.owner;
  assign desc_count_next = desc_count + DescCountWidth'(desc_push) - DescCountWidth'(desc_pop);

  // Count owner reads waiting in the queue
  assign owner_count_enable = desc_issue != desc_owner_pop;

  always_comb begin
    owner_count_d = owner_count_q;
    if (desc_issue) begin
      owner_count_d = owner_count_q + 1'b1;
    end else if (desc_owner_pop) begin
      owner_count_d = owner_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_count_q <= '0;
    end else if (owner_count_enable) begin
      owner_count_q <= owner_count_d;
    end
  end

  // Owner reads queued across a matrix reset close without data
  assign stale_count_enable = matrix_in_reset_i || (desc_owner_pop && (stale_count_q != '0));

  always_comb begin
    if (matrix_in_reset_i) begin
      stale_count_d = owner_count_d;
    end else begin
      stale_count_d = stale_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_count_q <= '0;
    end else if (stale_count_enable) begin
      stale_count_q <= stale_count_d;
    end
  end

  assign desc_drain_stale = (stale_count_q != '0);

  // ---------------------------------------------------------------------------
  // Column FIFOs, outstanding tags and credit return

  for (genvar column = 0; column < NUM_CORE_COLS; column++) begin : g_column

    logic                         outstanding_enable;
    logic [ OutstandingWidth-1:0] outstanding_d;
    logic                         pop_count_enable;
    logic [   ColCreditWidth-1:0] pop_count_d;
    logic [   ColCreditWidth-1:0] credit_d;
    logic                         credit_enable;
    logic [ColFifoCountWidth-1:0] col_count;
    logic [    HitCountWidth-1:0] hits;
    logic [  FieldCountWidth-1:0] fields;
    logic [  FieldCountWidth-1:0] fields_through;

    // Write each beat once per BC, in phase 1
    assign col_push_valid[column] = col_evb_beat_valid_i[column] && write_phase_q;

    // Count the stored fields of the beat's entry
    always_comb begin
      hits = '0;
      for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
        hits = hits + HitCountWidth'(col_evb_beat_i[column].hitmap[pixel]);
      end
      fields = (col_evb_beat_i[column].layout.tot ? FieldCountWidth'(hits) : '0)
          + (col_evb_beat_i[column].layout.toa ? FieldCountWidth'(hits) : '0);
    end

    // Mark the last of the max(r, 1) beats, beat index r - 1 for r = ceil(fields / 8)
    assign fields_through =
        FieldCountWidth'({1'b0, col_evb_beat_i[column].index} + 1'b1) << SlotIndexWidth;

    always_comb begin
      col_push_beat[column].last = col_evb_beat_i[column].last;
      col_push_beat[column].empty = col_evb_beat_i[column].empty;
      col_push_beat[column].entry_last = (fields <= fields_through);
      col_push_beat[column].index = col_evb_beat_i[column].index;
      col_push_beat[column].layout = col_evb_beat_i[column].layout;
      col_push_beat[column].ts = col_evb_beat_i[column].ts;
      col_push_beat[column].region = col_evb_beat_i[column].region;
      col_push_beat[column].hitmap = col_evb_beat_i[column].hitmap;
      col_push_beat[column].slots = col_evb_beat_i[column].slots;
    end

    jr_fifo #(
        .Width($bits(evb_beat_t)),
        .Depth(ColFifoDepth)
    ) u_col_fifo (
        .clk_i       (clk_480_i),
        .rst_ni      (rst_ni),
        .flush_i     (matrix_in_reset_i),
        .push_valid_i(col_push_valid[column]),
        .push_ready_o(col_push_ready[column]),
        .push_data_i (col_push_beat[column]),
        .pop_valid_o (col_head_valid[column]),
        .pop_ready_i (drain_col_pop[column]),
        .pop_data_o  (col_head[column]),
        .count_o     (col_count)
    );

    // Show the drain the held beats without the flush, which comes late from a port. A pop
    // during a flush is refused by the FIFO, and the drain takes no record then.
    assign col_head_held[column] = (col_count != '0);

    assign col_push[column] = col_push_valid[column] && col_push_ready[column];
    assign col_last_push[column] = col_push[column] && col_evb_beat_i[column].last;
    assign col_pop[column] = col_head_valid[column] && drain_col_pop[column];

    // Count read tags not yet ended by a last beat
    assign outstanding_enable = matrix_in_reset_i || (desc_issue != col_last_push[column]);

    always_comb begin
      if (matrix_in_reset_i) begin
        outstanding_d = '0;
      end else if (desc_issue) begin
        outstanding_d = col_outstanding_q[column] + 1'b1;
      end else begin
        outstanding_d = col_outstanding_q[column] - 1'b1;
      end
    end

    always_ff @(posedge clk_480_i or negedge rst_ni) begin
      if (!rst_ni) begin
        col_outstanding_q[column] <= '0;
      end else if (outstanding_enable) begin
        col_outstanding_q[column] <= outstanding_d;
      end
    end

    always_comb begin
      col_room_next[column] = (col_outstanding_q[column] < OutstandingMax);
      if (outstanding_enable) begin
        col_room_next[column] = (outstanding_d < OutstandingMax);
      end
    end

    // Sum pops over one BC and present them through the next BC
    assign pop_count_enable = credit_load || matrix_in_reset_i || col_pop[column];

    always_comb begin
      if (credit_load || matrix_in_reset_i) begin
        pop_count_d = '0;
      end else begin
        pop_count_d = col_pop_count_q[column] + 1'b1;
      end
    end

    always_ff @(posedge clk_480_i or negedge rst_ni) begin
      if (!rst_ni) begin
        col_pop_count_q[column] <= '0;
      end else if (pop_count_enable) begin
        col_pop_count_q[column] <= pop_count_d;
      end
    end

    // Clear the credit port at once on a matrix reset, in any phase. The column is
    // already held in reset then, and must find no pops of before it when it leaves.
    assign credit_enable = credit_load || matrix_in_reset_i;

    always_comb begin
      if (matrix_in_reset_i) begin
        credit_d = '0;
      end else begin
        credit_d = col_pop_count_q[column] + ColCreditWidth'(col_pop[column]);
      end
    end

    always_ff @(posedge clk_480_i or negedge rst_ni) begin
      if (!rst_ni) begin
        col_credit_q[column] <= '0;
      end else if (credit_enable) begin
        col_credit_q[column] <= credit_d;
      end
    end

    assign evb_col_credit_o[column] = col_credit_q[column];

  end : g_column

  // ---------------------------------------------------------------------------
  // Read issue permission

  assign issue_ok_d = (&col_room_next) && (desc_count_next != DescFull);

  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ok_q <= 1'b0;
    end else begin
      issue_ok_q <= issue_ok_d;
    end
  end

  assign evb_trig_issue_ok_o = issue_ok_q;

  // ---------------------------------------------------------------------------
  // Drain and encoder

  jr_evb_drain #(
      .NUM_CORE_COLS(NUM_CORE_COLS)
  ) u_drain (
      .clk_i                   (clk_480_i),
      .rst_ni                  (rst_ni),
      .matrix_in_reset_i       (matrix_in_reset_i),
      .out_drain_busy_i        (out_evb_busy_i),
      .cfg_drain_tot_suppress_i(cfg_i.tot_suppress),
      .cfg_drain_toa_enable_i  (cfg_i.toa_enable),
      .cfg_drain_cluster_i     (cfg_i.cluster),
      .cfg_drain_size_cap_i    (cfg_i.size_cap),
      .desc_drain_valid_i      (desc_pop_valid),
      .desc_drain_desc_i       (desc_pop_desc),
      .desc_drain_stale_i      (desc_drain_stale),
      .drain_desc_pop_o        (drain_desc_pop),
      .col_drain_head_valid_i  (col_head_held),
      .col_drain_head_i        (col_head),
      .drain_col_pop_o         (drain_col_pop),
      .drain_enc_item_valid_o  (drain_enc_item_valid),
      .drain_enc_item_o        (drain_enc_item),
      .enc_drain_item_ready_i  (enc_drain_item_ready)
  );

  jr_enc u_enc (
      .clk_i                    (clk_480_i),
      .rst_ni                   (rst_ni),
      .evb_enc_item_valid_i     (drain_enc_item_valid),
      .evb_enc_item_i           (drain_enc_item),
      .enc_evb_item_ready_o     (enc_drain_item_ready),
      .enc_out_valid_o          (enc_out_valid_o),
      .enc_out_block_o          (enc_out_block_o),
      .out_enc_ready_i          (out_enc_ready_i),
      .enc_trig_tag_free_valid_o(evb_trig_tag_free_valid_o),
      .enc_trig_tag_free_tag_o  (evb_trig_tag_free_tag_o),
      .enc_cfg_event_sent_o     (evb_cfg_event_sent_o),
      .enc_mon_loss_valid_o     (evb_mon_loss_valid_o),
      .enc_mon_loss_column_o    (evb_mon_loss_column_o),
      .enc_mon_loss_cause_o     (evb_mon_loss_cause_o),
      .enc_mon_loss_count_o     (evb_mon_loss_count_o)
  );

endmodule
