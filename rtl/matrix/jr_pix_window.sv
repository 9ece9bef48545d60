// Region window builder

module jr_pix_window
  import jr_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [RegionPixels-1:0][PhasesPerBc-1:0] sampler_window_current_q,
    input  logic [RegionPixels-1:0][PhasesPerBc-1:0] sampler_window_previous_q,
    input  logic [ PhasesPerBc-1:0]                  bcast_inject_samples_i,
    input  logic [  PhaseWidth-1:0]                  cfg_window_phase_i,
    input  logic [RegionPixels-1:0]                  cfg_window_inject_en_i,
    input  logic [RegionPixels-1:0]                  cfg_window_inject_en_next_i,
    input  logic [RegionPixels-1:0]                  cfg_window_mask_i,
    input  logic                                     region_window_blank_i,
    output logic [RegionPixels-1:0]                  window_tot_rise_o,
    output logic [RegionPixels-1:0]                  window_tot_last_o,
    output logic [RegionPixels-1:0][ PhaseWidth-1:0] window_staging_toa_o
);

  localparam int unsigned EarlyBits = PhasesPerBc + 1;
  localparam int unsigned PhaseMax = PhasesPerBc - 1;

  // Window features known one BC ahead
  typedef struct packed {
    logic prior;
    logic first;
    logic rise_body;
    logic boundary;
  } early_t;

  logic                                     inject_last_q;
  logic                                     blank_q;
  logic   [   EarlyBits-1:0]                early_inject;
  logic   [RegionPixels-1:0][EarlyBits-1:0] early_samples;
  early_t [RegionPixels-1:0]                early_d;
  early_t [RegionPixels-1:0]                early_q;
  logic   [RegionPixels-1:0][ PhaseMax-1:0] late_samples;
  logic   [RegionPixels-1:0]                late_rise;
  logic   [RegionPixels-1:0]                late_last;
  logic   [RegionPixels-1:0]                late_prior;
  logic   [RegionPixels-1:0]                step_first;
  logic   [RegionPixels-1:0]                masked;

  // Keep the injection of the sample before the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_last_q <= 1'b0;
    end else begin
      inject_last_q <= bcast_inject_samples_i[PhasesPerBc-1];
    end
  end

  // Remember blanked windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q <= 1'b0;
    end else begin
      blank_q <= region_window_blank_i;
    end
  end

  // Build the early part of window n-2: the sample before it and its samples up
  // to 12(n-2)+11. Injection uses the configuration that the late part will see.
  assign early_inject = {bcast_inject_samples_i, inject_last_q};

  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      early_samples[pixel] = {sampler_window_current_q[pixel][0], sampler_window_previous_q[pixel]}
          | (early_inject & {EarlyBits{cfg_window_inject_en_next_i[pixel]}});
      early_d[pixel].prior = 1'b0;
      early_d[pixel].first = 1'b0;
      for (int unsigned position = 0; position < PhasesPerBc; position++) begin
        if (PhaseWidth'(position) == cfg_window_phase_i) begin
          early_d[pixel].prior = early_samples[pixel][position];
          early_d[pixel].first = early_samples[pixel][position+1];
        end
      end
      early_d[pixel].boundary  = early_samples[pixel][EarlyBits-1];
      early_d[pixel].rise_body = 1'b0;
      for (int unsigned position = 2; position < EarlyBits; position++) begin
        if (position >= 32'(cfg_window_phase_i) + 2) begin
          early_d[pixel].rise_body |= early_samples[pixel][position]
              & !early_samples[pixel][position-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
    end else begin
      early_q <= early_d;
    end
  end

  // Finish window n-3 with its samples from the next BC. Their injection bits
  // arrive only now, which is why the window is built in two parts.
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      late_samples[pixel] = sampler_window_previous_q[pixel][PhasesPerBc-1:1]
          | (bcast_inject_samples_i[PhaseMax-1:0] & {PhaseMax{cfg_window_inject_en_i[pixel]}});
      late_rise[pixel] = 1'b0;
      late_last[pixel] = early_q[pixel].boundary;
      late_prior[pixel] = early_q[pixel].boundary;
      for (int unsigned position = 0; position < PhaseMax; position++) begin
        if (position < 32'(cfg_window_phase_i)) begin
          late_rise[pixel] |= late_samples[pixel][position] & !late_prior[pixel];
          late_prior[pixel] = late_samples[pixel][position];
          late_last[pixel]  = late_samples[pixel][position];
        end
      end
    end
  end

  // Treat a blanked previous window as low, so its last sample hides no step
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      step_first[pixel] = early_q[pixel].first
          && !(early_q[pixel].prior && !blank_q && !cfg_window_mask_i[pixel]);
      masked[pixel] = cfg_window_mask_i[pixel] || region_window_blank_i;
      window_tot_rise_o[pixel] = !masked[pixel]
          && (step_first[pixel] || early_q[pixel].rise_body || late_rise[pixel]);
      window_tot_last_o[pixel] = !masked[pixel] && late_last[pixel];
    end
  end

  logic [RegionPixels-1:0][PhaseWidth-1:0] early_toa_d;
  logic [RegionPixels-1:0][PhaseWidth-1:0] early_toa_q;
  logic [RegionPixels-1:0][PhaseWidth-1:0] late_toa;
  logic [RegionPixels-1:0]                 late_toa_prior;
  logic [RegionPixels-1:0]                 late_toa_found;

  // Locate the first rising step in the early part of the window. Window position k is
  // early sample p + 1 + k, and the lowest position wins.
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      early_toa_d[pixel] = '0;
      for (int position = EarlyBits - 1; position >= 2; position--) begin
        if ((position >= 32'(cfg_window_phase_i) + 2) && early_samples[pixel][position]
            && !early_samples[pixel][position-1]) begin
          early_toa_d[pixel] = PhaseWidth'(position - 32'(cfg_window_phase_i) - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_toa_q <= '0;
    end else begin
      early_toa_q <= early_toa_d;
    end
  end

  // Locate the first rising step in the late part, window positions 12 - p to 11
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      late_toa[pixel] = '0;
      late_toa_found[pixel] = 1'b0;
      late_toa_prior[pixel] = early_q[pixel].boundary;
      for (int unsigned position = 0; position < PhaseMax; position++) begin
        if (position < 32'(cfg_window_phase_i)) begin
          if (!late_toa_found[pixel] && late_samples[pixel][position] && !late_toa_prior[pixel])
          begin
            late_toa_found[pixel] = 1'b1;
            late_toa[pixel] = PhaseWidth'(PhasesPerBc + position - 32'(cfg_window_phase_i));
          end
          late_toa_prior[pixel] = late_samples[pixel][position];
        end
      end
    end
  end

  // Give the fine phase of the first rising step, which is the leading edge whenever the
  // window makes one
  always_comb begin
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      if (step_first[pixel]) begin
        window_staging_toa_o[pixel] = '0;
      end else if (early_q[pixel].rise_body) begin
        window_staging_toa_o[pixel] = early_toa_q[pixel];
      end else begin
        window_staging_toa_o[pixel] = late_toa[pixel];
      end
    end
  end

endmodule
