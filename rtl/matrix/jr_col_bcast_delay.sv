// Column broadcast delay line

module jr_col_bcast_delay
  import jr_pkg::*;
#(
    parameter int unsigned STAGES = 1
) (
    input  logic   clk_bx_i,
    input  logic   rst_bx_ni,
    input  logic   periph_rst_i,
    input  bcast_t bcast_i,
    output bcast_t bcast_o
);

  typedef struct packed {
    logic [TsWidth-1:0]  ts;
    logic [TsWidth-1:0]  trig_ts;
    logic [TagWidth-1:0] trig_tag;
    logic                trig_discard;
    logic [TagWidth-1:0] read_tag;
  } bcast_data_t;

  typedef struct packed {
    logic                   trig_valid;
    logic                   read_valid;
    logic [PhasesPerBc-1:0] inject_samples;
  } bcast_request_t;

  bcast_request_t              request_in;
  bcast_request_t [STAGES-1:0] request_d;
  bcast_request_t [STAGES-1:0] request_q;
  bcast_data_t                 data_in;
  bcast_data_t    [STAGES-1:0] data_q;

  // Check parameters
  if (STAGES < 1) begin : g_stages_check
    $error("jr_col_bcast_delay needs at least one stage");
  end

  assign request_in.trig_valid = bcast_i.trig_valid;
  assign request_in.read_valid = bcast_i.read_valid;
  assign request_in.inject_samples = bcast_i.inject_samples;

  assign data_in.ts = bcast_i.ts;
  assign data_in.trig_ts = bcast_i.trig_ts;
  assign data_in.trig_tag = bcast_i.trig_tag;
  assign data_in.trig_discard = bcast_i.trig_discard;
  assign data_in.read_tag = bcast_i.read_tag;

  // Drop requests in flight while the periphery is in reset
  always_comb begin
    request_d[0] = request_in;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      request_d[stage] = request_q[stage-1];
    end
    if (periph_rst_i) begin
      request_d = '0;
    end
  end

  always_ff @(posedge clk_bx_i or negedge rst_bx_ni) begin
    if (!rst_bx_ni) begin
      request_q <= '0;
    end else begin
      request_q <= request_d;
    end
  end

  // Keep the timestamps flowing through a matrix reset, so that the regions label the hits of
  // their first BCs after it correctly
  always_ff @(posedge clk_bx_i) begin
    data_q[0] <= data_in;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
  end

  assign bcast_o.ts = data_q[STAGES-1].ts;
  assign bcast_o.trig_valid = request_q[STAGES-1].trig_valid;
  assign bcast_o.trig_ts = data_q[STAGES-1].trig_ts;
  assign bcast_o.trig_tag = data_q[STAGES-1].trig_tag;
  assign bcast_o.trig_discard = data_q[STAGES-1].trig_discard;
  assign bcast_o.read_valid = request_q[STAGES-1].read_valid;
  assign bcast_o.read_tag = data_q[STAGES-1].read_tag;
  assign bcast_o.inject_samples = request_q[STAGES-1].inject_samples;

endmodule
