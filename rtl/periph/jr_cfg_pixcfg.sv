// Pixel configuration shift control

module jr_cfg_pixcfg
  import jr_pkg::*;
#(
    parameter int unsigned NUM_CORE_COLS = 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             rst_periph_bx_ni,
    input  logic                             bx_valid_i,
    input  logic         [   PhaseWidth-1:0] bx_phase_i,
    input  logic                             regs_pixcfg_write_i,
    input  logic         [ RegDataWidth-1:0] regs_pixcfg_data_i,
    input  logic         [ CoreColWidth-1:0] regs_pixcfg_column_i,
    input  logic                             regs_pixcfg_all_i,
    input  logic                             regs_pixcfg_recirculate_i,
    output pixcfg_ctrl_t                     cfg_col_pixcfg_o         [NUM_CORE_COLS],
    input  logic         [CorePixelCols-1:0] col_cfg_tail_i           [NUM_CORE_COLS],
    output logic         [ RegDataWidth-1:0] pixcfg_regs_read_data_o,
    output logic                             pixcfg_regs_busy_o
);

  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // Chain tails reach the periphery over the column length on clk_bx timing, so they are
  // sampled late in the BC of the step; the path from the column is a multicycle path.
  localparam logic [PhaseWidth-1:0] TailPhase = PhaseWidth'(10);

  localparam int unsigned ByteWidth = RegDataWidth / 2;

  logic                     write_enable;
  logic [ RegDataWidth-1:0] write_data_q;
  logic [ CoreColWidth-1:0] write_column_q;
  logic                     write_all_q;
  logic                     write_recirculate_q;
  logic [              1:0] steps_left_q;
  logic                     bc_end;
  logic [   PhaseWidth-1:0] drive_phase_q;
  logic                     drive_bc_end;
  logic                     drive_load;
  logic                     step_start;
  logic [NUM_CORE_COLS-1:0] shift_d;
  logic [CorePixelCols-1:0] data_d;
  logic [NUM_CORE_COLS-1:0] shift_next;
  logic [CorePixelCols-1:0] data_next;
  logic                     recirculate_next;

  // Hold and drive copies of the step registers, kept apart in synthesis
  (* keep = "true" *)
  logic [NUM_CORE_COLS-1:0] shift_hold_q;
  (* keep = "true" *)
  logic [CorePixelCols-1:0] data_hold_q;
  (* keep = "true" *)
  logic                     recirculate_hold_q;
  (* keep = "true" *)
  logic [NUM_CORE_COLS-1:0] pixcfg_col_shift_q;
  (* keep = "true" *)
  logic [CorePixelCols-1:0] pixcfg_col_data_q;
  (* keep = "true" *)
  logic                     pixcfg_col_recirculate_q;

  logic                     step_active_q;
  logic                     step_second_q;
  logic                     tail_capture;
  logic [CorePixelCols-1:0] tail_selected;
  logic [ RegDataWidth-1:0] read_data_q;

  // Hold the written word for its two steps. A WRREG takes three frames and its two steps two
  // BCs, so a new write never finds steps still queued.
  assign write_enable = regs_pixcfg_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_data_q        <= '0;
      write_column_q      <= '0;
      write_all_q         <= 1'b0;
      write_recirculate_q <= 1'b0;
    end else if (write_enable) begin
      write_data_q        <= regs_pixcfg_data_i;
      write_column_q      <= regs_pixcfg_column_i;
      write_all_q         <= regs_pixcfg_all_i;
      write_recirculate_q <= regs_pixcfg_recirculate_i;
    end
  end

  // Start one step as each BC starts
  assign bc_end = bx_valid_i && (bx_phase_i == LastPhase);
  assign step_start = bc_end && (steps_left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_left_q <= '0;
    end else if (write_enable) begin
      steps_left_q <= 2'd2;
    end else if (step_start) begin
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      shift_d[column] = step_start && (write_all_q || (write_column_q == CoreColWidth'(column)));
    end
  end

  // Pick the byte of this step
  assign data_d = (steps_left_q == 2'd1) ? write_data_q[ByteWidth+:ByteWidth]
      : write_data_q[ByteWidth-1:0];

  // Count the phases of the drive apart from the BC timer. A periphery reset stops the timer at
  // once while the matrix goes on shifting, so this count ends the running step with its own BC
  // and no step runs twice.
  assign drive_bc_end = (drive_phase_q == LastPhase);
  assign drive_load = bc_end || drive_bc_end;

  always_ff @(posedge clk_i or negedge rst_periph_bx_ni) begin
    if (!rst_periph_bx_ni) begin
      drive_phase_q <= '0;
    end else if (drive_load) begin
      drive_phase_q <= '0;
    end else begin
      drive_phase_q <= drive_phase_q + 1'b1;
    end
  end

  // Hold the step for its BC. The hold copies and the drivers are cleared only once the matrix
  // sees the periphery in reset, from a clk_bx flop, so they never change between clk_bx edges
  // and a step that has started completes.
  always_ff @(posedge clk_i or negedge rst_periph_bx_ni) begin
    if (!rst_periph_bx_ni) begin
      shift_hold_q <= '0;
    end else if (drive_load) begin
      shift_hold_q <= shift_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_periph_bx_ni) begin
    if (!rst_periph_bx_ni) begin
      data_hold_q        <= '0;
      recirculate_hold_q <= 1'b0;
    end else if (step_start) begin
      data_hold_q        <= data_d;
      recirculate_hold_q <= write_recirculate_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_second_q <= 1'b0;
    end else if (step_start) begin
      step_second_q <= (steps_left_q == 2'd1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_active_q <= 1'b0;
    end else if (bc_end) begin
      step_active_q <= step_start;
    end
  end

  // Drive the columns from registers that reload every cycle from the hold copies. Their outputs
  // reach every region of a column, so they must not also feed their own enable loops.
  assign shift_next = drive_load ? shift_d : shift_hold_q;
  assign data_next = step_start ? data_d : data_hold_q;
  assign recirculate_next = step_start ? write_recirculate_q : recirculate_hold_q;

  always_ff @(posedge clk_i or negedge rst_periph_bx_ni) begin
    if (!rst_periph_bx_ni) begin
      pixcfg_col_shift_q       <= '0;
      pixcfg_col_data_q        <= '0;
      pixcfg_col_recirculate_q <= 1'b0;
    end else begin
      pixcfg_col_shift_q       <= shift_next;
      pixcfg_col_data_q        <= data_next;
      pixcfg_col_recirculate_q <= recirculate_next;
    end
  end

  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      cfg_col_pixcfg_o[column].shift = pixcfg_col_shift_q[column];
      cfg_col_pixcfg_o[column].recirculate = pixcfg_col_recirculate_q;
      cfg_col_pixcfg_o[column].data = pixcfg_col_data_q;
    end
  end

  // Capture the tails of the read column seen during each step
  always_comb begin
    tail_selected = '0;
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      if (write_column_q == CoreColWidth'(column)) begin
        tail_selected = col_cfg_tail_i[column];
      end
    end
  end

  assign tail_capture = step_active_q && bx_valid_i && (bx_phase_i == TailPhase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (tail_capture) begin
      if (step_second_q) begin
        read_data_q[ByteWidth+:ByteWidth] <= tail_selected;
      end else begin
        read_data_q[ByteWidth-1:0] <= tail_selected;
      end
    end
  end

  assign pixcfg_regs_read_data_o = read_data_q;
  assign pixcfg_regs_busy_o = (steps_left_q != '0) || step_active_q;

endmodule
