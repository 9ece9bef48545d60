// Pixel leading edge and ToT counters

module jr_pix_tot
  import jr_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic      [RegionPixels-1:0]               window_tot_rise_i,
    input  logic      [RegionPixels-1:0]               window_tot_last_i,
    input  tot_mode_e [RegionPixels-1:0]               staging_tot_mode_i,
    input  logic      [RegionPixels-1:0][TotWidth-1:0] staging_tot_knee_i,
    output logic      [RegionPixels-1:0]               tot_staging_edge_o,
    output logic      [RegionPixels-1:0]               tot_staging_measuring_o,
    output logic      [RegionPixels-1:0][TotWidth-1:0] tot_staging_value_o
);

  localparam int unsigned PrescaleWidth = 2;

  typedef enum logic [1:0] {
    PIX_IDLE,
    PIX_MEASURING,
    PIX_BUSY
  } pix_state_e;

  typedef struct packed {
    pix_state_e               state;
    logic [TotWidth-1:0]      tot;
    logic [PrescaleWidth-1:0] prescale;
  } pix_count_t;

  pix_count_t [RegionPixels-1:0] count_d;
  pix_count_t [RegionPixels-1:0] count_q;
  logic       [RegionPixels-1:0] count_enable;
  logic       [RegionPixels-1:0] saturated;

  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      count_d[pixel] = count_q[pixel];
      saturated[pixel] = 1'b0;
      tot_staging_edge_o[pixel] = 1'b0;

      case (count_q[pixel].state)
        // Start on a rising step
        PIX_IDLE: begin
          if (window_tot_rise_i[pixel]) begin
            tot_staging_edge_o[pixel] = 1'b1;
            count_d[pixel].prescale   = '0;
            if (window_tot_last_i[pixel]) begin
              count_d[pixel].tot   = TotWidth'(1);
              count_d[pixel].state = PIX_MEASURING;
            end else begin
              count_d[pixel].tot = '0;
            end
          end
        end

        // Count windows that end high, past the knee every fourth one
        PIX_MEASURING: begin
          if (!window_tot_last_i[pixel]) begin
            count_d[pixel].state = PIX_IDLE;
          end else if (staging_tot_mode_i[pixel] == TOT_DUAL
              && count_q[pixel].tot >= staging_tot_knee_i[pixel]) begin
            count_d[pixel].prescale = count_q[pixel].prescale + 1'b1;
            if (count_q[pixel].prescale == '1) begin
              count_d[pixel].tot = count_q[pixel].tot + 1'b1;
            end
          end else begin
            count_d[pixel].tot = count_q[pixel].tot + 1'b1;
          end
        end

        // Wait for a window that ends low
        PIX_BUSY: begin
          if (!window_tot_last_i[pixel]) begin
            count_d[pixel].state = PIX_IDLE;
          end
        end

        default: begin
          count_d[pixel].state = PIX_IDLE;
        end
      endcase

      // Saturate at full count, or at the first window in binary mode
      if (count_d[pixel].state == PIX_MEASURING) begin
        saturated[pixel] = (count_d[pixel].tot == TotWidth'(TotMax))
            || (staging_tot_mode_i[pixel] != TOT_LINEAR && staging_tot_mode_i[pixel] != TOT_DUAL);
        if (saturated[pixel]) begin
          count_d[pixel].state = PIX_BUSY;
        end
      end

      count_enable[pixel] = (count_q[pixel].state != PIX_IDLE) || window_tot_rise_i[pixel];
      tot_staging_measuring_o[pixel] = (count_d[pixel].state == PIX_MEASURING);
      tot_staging_value_o[pixel] = count_d[pixel].tot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
        if (count_enable[pixel]) begin
          count_q[pixel] <= count_d[pixel];
        end
      end
    end
  end

endmodule
