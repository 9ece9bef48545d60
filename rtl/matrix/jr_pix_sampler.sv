// Region discriminator sampler

module jr_pix_sampler
  import jr_pkg::*;
(
    input  logic                                     clk_480_i,
    input  logic                                     clk_bx_i,
    input  logic                                     rst_ni,
    input  logic [RegionPixels-1:0]                  pix_disc_i,
    output logic [RegionPixels-1:0][PhasesPerBc-1:0] sampler_window_current_q,
    output logic [RegionPixels-1:0][PhasesPerBc-1:0] sampler_window_previous_q
);

  localparam int unsigned ShiftStages = PhasesPerBc - 1;

  logic [RegionPixels-1:0]                  disc_sync;
  logic [RegionPixels-1:0][ShiftStages-1:0] disc_shift_q;
  logic [RegionPixels-1:0][PhasesPerBc-1:0] disc_taps;

  // Synchronize discriminators
  jr_sync #(
      .Width (RegionPixels),
      .Stages(2)
  ) u_disc_sync (
      .clk_i (clk_480_i),
      .rst_ni(rst_ni),
      .data_i(pix_disc_i),
      .data_o(disc_sync)
  );

  // Shift samples toward bit 0
  always_ff @(posedge clk_480_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_shift_q <= '0;
    end else begin
      for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
        disc_shift_q[pixel] <= {disc_sync[pixel], disc_shift_q[pixel][ShiftStages-1:1]};
      end
    end
  end

  // The synchronizer output is the newest tap, so the capture at clk_bx edge n
  // holds samples 12n-13 to 12n-2 (bit 0 oldest). With the previous capture this
  // covers the sample before window n-2 and all of it at any phase.
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      disc_taps[pixel] = {disc_sync[pixel], disc_shift_q[pixel]};
    end
  end

  // Capture one BC of samples
  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampler_window_current_q <= '0;
    end else begin
      sampler_window_current_q <= disc_taps;
    end
  end

  // Keep the previous BC
  always_ff @(posedge clk_bx_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampler_window_previous_q <= '0;
    end else begin
      sampler_window_previous_q <= sampler_window_current_q;
    end
  end

endmodule
