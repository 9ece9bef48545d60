// Segment report adder

module jr_col_report_adder
  import jr_pkg::*;
#(
    parameter int unsigned NUM_REGIONS = 32,
    parameter int unsigned PAD_STAGES  = 0
) (
    input  logic                             clk_bx_i,
    input  logic                             rst_bx_ni,
    input  region_report_t [NUM_REGIONS-1:0] region_col_report_i,
    input  col_report_t                      up_seg_report_i,
    output col_report_t                      seg_down_report_o
);

  col_report_t own_sum;
  col_report_t own_sum_q;
  col_report_t own_aligned;
  col_report_t chain_sum;
  col_report_t chain_sum_q;

  // Add the reports of this segment per cause
  always_comb begin
    own_sum = '0;
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      own_sum.hits_written += ColSumWidth'(region_col_report_i[region].hits_written);
      own_sum.lost_staging += ColSumWidth'(region_col_report_i[region].lost_staging);
      own_sum.lost_buffer += ColSumWidth'(region_col_report_i[region].lost_buffer);
      own_sum.lost_refused += ColSumWidth'(region_col_report_i[region].lost_refused);
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      own_sum_q <= '0;
    end else begin
      own_sum_q <= own_sum;
    end
  end

  // Delay the own sum until the sum of the same BC arrives from above
  if (PAD_STAGES == 0) begin : g_no_pad

    assign own_aligned = own_sum_q;

  end else begin : g_pad

    col_report_t [PAD_STAGES-1:0] pad_q;

    always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
      if (!rst_bx_ni) begin
        pad_q <= '0;
      end else begin
        pad_q[0] <= own_sum_q;
        for (int unsigned stage = 1; stage < PAD_STAGES; stage++) begin
          pad_q[stage] <= pad_q[stage-1];
        end
      end
    end

    assign own_aligned = pad_q[PAD_STAGES-1];

  end

  // Add the sums from above
  assign chain_sum.hits_written = own_aligned.hits_written + up_seg_report_i.hits_written;
  assign chain_sum.lost_staging = own_aligned.lost_staging + up_seg_report_i.lost_staging;
  assign chain_sum.lost_buffer  = own_aligned.lost_buffer + up_seg_report_i.lost_buffer;
  assign chain_sum.lost_refused = own_aligned.lost_refused + up_seg_report_i.lost_refused;

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      chain_sum_q <= '0;
    end else begin
      chain_sum_q <= chain_sum;
    end
  end

  assign seg_down_report_o = chain_sum_q;

endmodule
