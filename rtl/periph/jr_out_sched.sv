// Output slot scheduler

module jr_out_sched
  import jr_pkg::*;
#(
    parameter int unsigned LevelWidth = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic      [            1:0] cfg_sched_lanes_i,
    input  logic      [            7:0] cfg_sched_service_ratio_i,
    input  logic      [            7:0] cfg_sched_align_period_i,
    input  logic      [ LevelWidth-1:0] queue_sched_level_i,
    output logic                        sched_queue_pop_o,
    input  block_t                      queue_sched_block_i,
    input  logic                        cfg_out_svc_valid_i,
    input  svc_word_t                   cfg_out_svc_i,
    output logic                        out_cfg_svc_ready_o,
    input  logic                        mon_out_svc_valid_i,
    input  svc_word_t                   mon_out_svc_i,
    output logic                        out_mon_svc_ready_o,
    input  logic                        gear_sched_take_i,
    output logic      [   NumLanes-1:0] sched_scram_valid_o,
    output logic                        sched_scram_active_o,
    output logic                        sched_scram_ctrl_o,
    output logic      [PayloadBits-1:0] sched_scram_payload_o
);

  localparam int unsigned LaneIndexWidth = $clog2(NumLanes);
  localparam int unsigned CreditWidth = 2;
  localparam logic [CreditWidth-1:0] StripeCredits = 2'd2;
  localparam int unsigned SeqWidth = 16;

  typedef enum logic [2:0] {
    SLOT_INACTIVE,
    SLOT_ALIGN,
    SLOT_SERVICE,
    SLOT_QUEUE,
    SLOT_IDLE
  } slot_kind_e;

  logic                            active_q;

  // Stripe walk
  logic       [LaneIndexWidth-1:0] cursor_q;
  logic                            start;
  logic                            decide;
  logic       [   CreditWidth-1:0] credit_q;
  logic                            credit_enable;
  logic       [   CreditWidth-1:0] credit_d;

  // Stripe attributes
  logic                            restart_q;
  logic                            restart;
  logic       [               1:0] lanes_applied_q;
  logic       [               7:0] align_last;
  logic       [               7:0] align_base;
  logic       [               7:0] align_count_d;
  logic       [               7:0] align_count_q;
  logic                            stripe_align;
  logic       [      NumLanes-1:0] stripe_active;
  logic       [      SeqWidth-1:0] seq_q;
  logic                            stripe_align_q;
  logic       [      NumLanes-1:0] stripe_active_q;
  logic       [               1:0] stripe_lanes_q;
  logic       [      SeqWidth-1:0] stripe_seq_q;
  logic                            slot_align;
  logic       [      NumLanes-1:0] slot_active_lanes;
  logic       [               1:0] slot_lanes;
  logic       [      SeqWidth-1:0] slot_seq;

  // Slot choice
  logic       [               7:0] service_last;
  logic       [               7:0] service_base;
  logic                            service_reserved;
  logic                            service_enable;
  logic       [               7:0] service_count_d;
  logic       [               7:0] service_count_q;
  logic                            slot_active;
  logic                            service_pending;
  logic                            queue_available;
  slot_kind_e                      slot_kind;

  // Decided slot
  logic                            slot_valid_q;
  slot_kind_e                      slot_kind_q;
  logic       [LaneIndexWidth-1:0] slot_lane_q;
  svc_word_t                       slot_service_q;
  logic       [               1:0] slot_lanes_q;
  logic       [      SeqWidth-1:0] slot_seq_q;
  logic       [   PayloadBits-1:0] payload;
  logic                            ctrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Walk lanes 0 to 3 one per cycle, one stripe per credit
  assign start  = active_q && (cursor_q == '0) && (credit_q != '0);
  assign decide = start || (cursor_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
    end else if (decide) begin
      cursor_q <= cursor_q + 1'b1;
    end
  end

  // Credits count stripes not yet in the gearboxes
  assign credit_enable = start != gear_sched_take_i;
  assign credit_d = start ? credit_q - 1'b1 : credit_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= StripeCredits;
    end else if (credit_enable) begin
      credit_q <= credit_d;
    end
  end

  // Restart striping after reset or a change of LANES
  assign restart = restart_q || (cfg_sched_lanes_i != lanes_applied_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b1;
    end else if (start) begin
      restart_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_applied_q <= '0;
    end else if (start) begin
      lanes_applied_q <= cfg_sched_lanes_i;
    end
  end

  // Pick alignment stripes, periods below 2 acting as 2
  assign align_last = (cfg_sched_align_period_i < 8'd2) ? 8'd1 : cfg_sched_align_period_i - 1'b1;
  assign align_base = restart ? 8'd0 : align_count_q;
  assign stripe_align = align_base == '0;
  assign align_count_d = (align_base >= align_last) ? 8'd0 : align_base + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_count_q <= '0;
    end else if (start) begin
      align_count_q <= align_count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (start && stripe_align) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Map LANES to active lanes
  always_comb begin
    unique case (cfg_sched_lanes_i)
      2'd0: stripe_active = 4'b0001;
      2'd1: stripe_active = 4'b0011;
      2'd2, 2'd3: stripe_active = 4'b1111;
    endcase
  end

  // Hold the stripe attributes for lanes 1 to 3
  always_ff @(posedge clk_i) begin
    if (start) begin
      stripe_align_q  <= stripe_align;
      stripe_active_q <= stripe_active;
      stripe_lanes_q  <= cfg_sched_lanes_i;
      stripe_seq_q    <= seq_q;
    end
  end

  assign slot_align = start ? stripe_align : stripe_align_q;
  assign slot_active_lanes = start ? stripe_active : stripe_active_q;
  assign slot_lanes = start ? cfg_sched_lanes_i : stripe_lanes_q;
  assign slot_seq = start ? seq_q : stripe_seq_q;
  assign slot_active = slot_active_lanes[cursor_q];

  // Reserved service slots, ratio below 2 acting as 2
  assign service_last = (cfg_sched_service_ratio_i < 8'd2) ? 8'd1
      : cfg_sched_service_ratio_i - 1'b1;
  assign service_base = (start && restart) ? 8'd0 : service_count_q;
  assign service_reserved = service_base >= service_last;
  assign service_enable = decide && slot_active;
  assign service_count_d = service_reserved ? 8'd0 : service_base + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_count_q <= '0;
    end else if (service_enable) begin
      service_count_q <= service_count_d;
    end
  end

  // Choose the slot content by priority
  assign service_pending = cfg_out_svc_valid_i || mon_out_svc_valid_i;
  assign queue_available = queue_sched_level_i != '0;

  always_comb begin
    if (!slot_active) begin
      slot_kind = SLOT_INACTIVE;
    end else if (slot_align) begin
      slot_kind = SLOT_ALIGN;
    end else if (service_reserved && service_pending) begin
      slot_kind = SLOT_SERVICE;
    end else if (queue_available) begin
      slot_kind = SLOT_QUEUE;
    end else if (service_pending) begin
      slot_kind = SLOT_SERVICE;
    end else begin
      slot_kind = SLOT_IDLE;
    end
  end

  // Take one service word, register reads first
  assign out_cfg_svc_ready_o = decide && (slot_kind == SLOT_SERVICE) && cfg_out_svc_valid_i;
  assign out_mon_svc_ready_o = decide && (slot_kind == SLOT_SERVICE) && !cfg_out_svc_valid_i;
  assign sched_queue_pop_o   = decide && (slot_kind == SLOT_QUEUE);

  // Register the decided slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= decide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      slot_kind_q  <= slot_kind;
      slot_lane_q  <= cursor_q;
      slot_lanes_q <= slot_lanes;
      slot_seq_q   <= slot_seq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide && (slot_kind == SLOT_SERVICE)) begin
      slot_service_q <= cfg_out_svc_valid_i ? cfg_out_svc_i : mon_out_svc_i;
    end
  end

  // Form the block; queue data arrives one cycle after its pop
  always_comb begin
    ctrl = 1'b1;
    payload = '0;
    case (slot_kind_q)
      SLOT_QUEUE: begin
        ctrl = queue_sched_block_i.ctrl;
        payload = queue_sched_block_i.payload;
      end
      SLOT_SERVICE: begin
        payload[7:0]   = BlkTypeService;
        payload[15:8]  = slot_service_q.kind;
        payload[31:16] = slot_service_q.index;
        payload[63:32] = slot_service_q.value;
      end
      SLOT_ALIGN: begin
        payload[7:0]   = BlkTypeAlign;
        payload[9:8]   = slot_lane_q;
        payload[11:10] = slot_lanes_q;
        payload[31:16] = slot_seq_q;
      end
      default: begin
        payload[7:0] = BlkTypeIdle;
      end
    endcase
  end

  always_comb begin
    sched_scram_valid_o = '0;
    sched_scram_valid_o[slot_lane_q] = slot_valid_q;
  end

  assign sched_scram_active_o = slot_kind_q != SLOT_INACTIVE;
  assign sched_scram_ctrl_o = ctrl;
  assign sched_scram_payload_o = payload;

endmodule
