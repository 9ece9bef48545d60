// Output block queue and busy

module jr_out_queue
  import jr_pkg::*;
#(
    localparam int unsigned Depth        = 128,
    localparam int unsigned LevelWidth   = $clog2(Depth + 1),
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic   [LevelWidth-1:0] busy_high_i,
    input  logic   [LevelWidth-1:0] busy_low_i,
    input  logic                    enc_queue_valid_i,
    output logic                    queue_enc_ready_o,
    input  block_t                  enc_queue_block_i,
    input  logic                    sched_queue_pop_i,
    output block_t                  queue_sched_block_o,
    output logic   [LevelWidth-1:0] queue_level_o,
    output logic                    queue_busy_o
);

  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);

  logic                    active_q;
  logic                    push;
  logic [AddressWidth-1:0] write_pointer_q;
  logic [AddressWidth-1:0] read_pointer_q;
  logic                    level_enable;
  logic [  LevelWidth-1:0] level_d;
  logic [  LevelWidth-1:0] level_q;
  logic                    busy_d;
  logic                    busy_q;
  logic [ PayloadBits-1:0] payload_read;
  logic                    ctrl_read;

  // Accept nothing until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign queue_enc_ready_o = active_q && (level_q != FullLevel);
  assign push = enc_queue_valid_i && queue_enc_ready_o;

  // Pointers wrap at a power-of-two depth
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q <= '0;
    end else if (sched_queue_pop_i) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  // Level
  assign level_enable = push != sched_queue_pop_i;
  assign level_d = push ? level_q + 1'b1 : level_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (level_enable) begin
      level_q <= level_d;
    end
  end

  assign queue_level_o = level_q;

  // Busy hysteresis, high watermark first
  always_comb begin
    if (level_q >= busy_high_i) begin
      busy_d = 1'b1;
    end else if (level_q <= busy_low_i) begin
      busy_d = 1'b0;
    end else begin
      busy_d = busy_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign queue_busy_o = busy_q;

  // Payload array, sized for a 128 x 64 register file macro
  jr_ram_1r1w_sync #(
      .Width(PayloadBits),
      .Depth(Depth)
  ) u_payload_ram (
      .clk_i          (clk_i),
      .write_enable_i (push),
      .write_address_i(write_pointer_q),
      .write_data_i   (enc_queue_block_i.payload),
      .read_enable_i  (sched_queue_pop_i),
      .read_address_i (read_pointer_q),
      .read_data_o    (payload_read)
  );

  // Control flags kept beside the macro
  jr_ram_1r1w_sync #(
      .Width(1),
      .Depth(Depth)
  ) u_ctrl_ram (
      .clk_i          (clk_i),
      .write_enable_i (push),
      .write_address_i(write_pointer_q),
      .write_data_i   (enc_queue_block_i.ctrl),
      .read_enable_i  (sched_queue_pop_i),
      .read_address_i (read_pointer_q),
      .read_data_o    (ctrl_read)
  );

  assign queue_sched_block_o.ctrl = ctrl_read;
  assign queue_sched_block_o.payload = payload_read;

endmodule
