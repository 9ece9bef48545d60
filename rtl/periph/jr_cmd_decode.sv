// Command frame decoder

module jr_cmd_decode
  import jr_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       bx_valid_i,
    input  logic      [PhaseWidth-1:0] bx_phase_i,
    input  logic                       frame_decode_valid_i,
    input  logic      [          15:0] frame_decode_frame_i,
    output logic                       decode_frame_lock_loss_o,
    output logic                       decode_bad_frame_o,
    output cmd_trig_t                  decode_trigger_o,
    output logic                       decode_read_valid_o,
    output logic      [  TagWidth-1:0] decode_read_tag_o,
    output logic                       decode_bcr_o,
    output reg_req_t                   decode_reg_o,
    output logic                       decode_cal_valid_o,
    output logic      [           1:0] decode_cal_mode_o
);

  // Decoded commands leave in this phase of the BC, whatever phase their frame had
  localparam logic [PhaseWidth-1:0] ReleasePhase = PhaseWidth'(10);
  localparam int unsigned ValueWidth = 5;
  localparam int unsigned RunWidth = 2;
  localparam logic [RunWidth-1:0] LastBadRun = RunWidth'(3);
  localparam logic [ValueWidth-1:0] TagBaseLimit = ValueWidth'(16);

  typedef enum logic [3:0] {
    SYM_DATA,
    SYM_TRIGGER,
    SYM_NOOP,
    SYM_BCR,
    SYM_READ_L,
    SYM_READ_H,
    SYM_WRREG,
    SYM_RDREG,
    SYM_CAL,
    SYM_SYNC_HEAD,
    SYM_SYNC_TAIL,
    SYM_INVALID
  } symbol_kind_e;

  typedef struct packed {
    symbol_kind_e          kind;
    logic [ValueWidth-1:0] value;
  } symbol_t;

  typedef enum logic [1:0] {
    OPEN_NONE,
    OPEN_WRITE_ADDRESS,
    OPEN_WRITE_DATA,
    OPEN_READ_ADDRESS
  } open_e;

  typedef struct packed {
    open_e               open;
    logic [RunWidth-1:0] bad_run;
  } decode_state_t;

  typedef struct packed {
    cmd_trig_t           trigger;
    logic                read;
    logic [TagWidth-1:0] read_tag;
    logic                bcr;
    reg_req_t            reg_request;
    logic                cal;
    logic [1:0]          cal_mode;
  } action_t;

  localparam int unsigned DecodeStateWidth = $bits(decode_state_t);
  localparam int unsigned ActionWidth = $bits(action_t);

  // Symbol table: data, trigger and command symbols in ascending code order
  function automatic symbol_t symbol_decode(logic [7:0] code);
    symbol_t symbol;
    case (code)
      8'h17:   symbol = '{kind: SYM_DATA, value: 5'd0};
      8'h1B:   symbol = '{kind: SYM_DATA, value: 5'd1};
      8'h1D:   symbol = '{kind: SYM_DATA, value: 5'd2};
      8'h1E:   symbol = '{kind: SYM_DATA, value: 5'd3};
      8'h27:   symbol = '{kind: SYM_DATA, value: 5'd4};
      8'h2B:   symbol = '{kind: SYM_DATA, value: 5'd5};
      8'h2D:   symbol = '{kind: SYM_DATA, value: 5'd6};
      8'h2E:   symbol = '{kind: SYM_DATA, value: 5'd7};
      8'h33:   symbol = '{kind: SYM_DATA, value: 5'd8};
      8'h35:   symbol = '{kind: SYM_DATA, value: 5'd9};
      8'h36:   symbol = '{kind: SYM_DATA, value: 5'd10};
      8'h39:   symbol = '{kind: SYM_DATA, value: 5'd11};
      8'h3A:   symbol = '{kind: SYM_DATA, value: 5'd12};
      8'h3C:   symbol = '{kind: SYM_DATA, value: 5'd13};
      8'h47:   symbol = '{kind: SYM_DATA, value: 5'd14};
      8'h4B:   symbol = '{kind: SYM_DATA, value: 5'd15};
      8'h4D:   symbol = '{kind: SYM_DATA, value: 5'd16};
      8'h4E:   symbol = '{kind: SYM_DATA, value: 5'd17};
      8'h53:   symbol = '{kind: SYM_DATA, value: 5'd18};
      8'h55:   symbol = '{kind: SYM_DATA, value: 5'd19};
      8'h56:   symbol = '{kind: SYM_DATA, value: 5'd20};
      8'h59:   symbol = '{kind: SYM_DATA, value: 5'd21};
      8'h5A:   symbol = '{kind: SYM_DATA, value: 5'd22};
      8'h5C:   symbol = '{kind: SYM_DATA, value: 5'd23};
      8'h63:   symbol = '{kind: SYM_DATA, value: 5'd24};
      8'h65:   symbol = '{kind: SYM_DATA, value: 5'd25};
      8'h66:   symbol = '{kind: SYM_DATA, value: 5'd26};
      8'h69:   symbol = '{kind: SYM_DATA, value: 5'd27};
      8'h6A:   symbol = '{kind: SYM_DATA, value: 5'd28};
      8'h6C:   symbol = '{kind: SYM_DATA, value: 5'd29};
      8'h71:   symbol = '{kind: SYM_DATA, value: 5'd30};
      8'h72:   symbol = '{kind: SYM_DATA, value: 5'd31};
      8'h74:   symbol = '{kind: SYM_TRIGGER, value: 5'd1};
      8'h78:   symbol = '{kind: SYM_TRIGGER, value: 5'd2};
      8'h87:   symbol = '{kind: SYM_TRIGGER, value: 5'd3};
      8'h8B:   symbol = '{kind: SYM_TRIGGER, value: 5'd4};
      8'h8D:   symbol = '{kind: SYM_TRIGGER, value: 5'd5};
      8'h8E:   symbol = '{kind: SYM_TRIGGER, value: 5'd6};
      8'h93:   symbol = '{kind: SYM_TRIGGER, value: 5'd7};
      8'h95:   symbol = '{kind: SYM_TRIGGER, value: 5'd8};
      8'h96:   symbol = '{kind: SYM_TRIGGER, value: 5'd9};
      8'h99:   symbol = '{kind: SYM_TRIGGER, value: 5'd10};
      8'h9A:   symbol = '{kind: SYM_TRIGGER, value: 5'd11};
      8'h9C:   symbol = '{kind: SYM_TRIGGER, value: 5'd12};
      8'hA3:   symbol = '{kind: SYM_TRIGGER, value: 5'd13};
      8'hA5:   symbol = '{kind: SYM_TRIGGER, value: 5'd14};
      8'hA6:   symbol = '{kind: SYM_TRIGGER, value: 5'd15};
      8'hA9:   symbol = '{kind: SYM_NOOP, value: '0};
      8'hAA:   symbol = '{kind: SYM_BCR, value: '0};
      8'hAC:   symbol = '{kind: SYM_READ_L, value: '0};
      8'hB1:   symbol = '{kind: SYM_READ_H, value: '0};
      8'hB2:   symbol = '{kind: SYM_WRREG, value: '0};
      8'hB4:   symbol = '{kind: SYM_RDREG, value: '0};
      8'hB8:   symbol = '{kind: SYM_CAL, value: '0};
      8'hF0:   symbol = '{kind: SYM_SYNC_HEAD, value: '0};
      8'h0F:   symbol = '{kind: SYM_SYNC_TAIL, value: '0};
      default: symbol = '{kind: SYM_INVALID, value: '0};
    endcase
    return symbol;
  endfunction

  logic                             class_valid_q;
  symbol_t                          first_q;
  symbol_t                          second_q;
  decode_state_t                    state;
  decode_state_t                    state_d;
  logic                             second_data;
  logic                             frame_good;
  logic                             frame_opens;
  logic                             dropped_open;
  logic                             bad_pulse;
  logic                             lock_loss;
  logic                             command_done;
  action_t                          action;
  logic                             address_enable;
  logic          [RegAddrWidth-1:0] address_q;
  logic          [RegAddrWidth-1:0] address_d;
  logic                             data_enable;
  logic          [RegDataWidth-1:0] data_q;
  logic          [RegDataWidth-1:0] data_d;
  logic                             hold_enable;
  logic                             hold_valid_q;
  action_t                          hold_q;
  logic                             release_now;
  action_t                          release_q;
  logic                             bad_q;
  logic                             lock_loss_q;

  // Classify both symbols
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_valid_q <= 1'b0;
    end else begin
      class_valid_q <= frame_decode_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '{kind: SYM_INVALID, value: '0};
      second_q <= '{kind: SYM_INVALID, value: '0};
    end else if (frame_decode_valid_i) begin
      first_q  <= symbol_decode(frame_decode_frame_i[15:8]);
      second_q <= symbol_decode(frame_decode_frame_i[7:0]);
    end
  end

  // Check that the second symbol fits the first
  assign second_data = (second_q.kind == SYM_DATA);

  always_comb begin
    frame_good  = 1'b0;
    frame_opens = 1'b0;
    case (first_q.kind)
      SYM_TRIGGER: frame_good = second_data && (second_q.value < TagBaseLimit);
      SYM_READ_L, SYM_READ_H, SYM_CAL: frame_good = second_data;
      SYM_WRREG, SYM_RDREG: begin
        frame_good  = second_data;
        frame_opens = second_data;
      end
      SYM_BCR: frame_good = (second_q.kind == SYM_BCR);
      SYM_NOOP: frame_good = (second_q.kind == SYM_NOOP);
      SYM_SYNC_HEAD: frame_good = (second_q.kind == SYM_SYNC_TAIL);
      SYM_DATA: frame_good = second_data && (state.open != OPEN_NONE);
      default: frame_good = 1'b0;
    endcase
  end

  // A new command other than a trigger drops the open one, which counts as one bad frame
  assign dropped_open = class_valid_q && frame_good && (state.open != OPEN_NONE)
      && (first_q.kind != SYM_DATA) && (first_q.kind != SYM_TRIGGER);
  assign bad_pulse = class_valid_q && (!frame_good || dropped_open);
  assign lock_loss = class_valid_q && !frame_good && (state.bad_run == LastBadRun);

  // Track the open command and the run of bad frames
  always_comb begin
    state_d = state;
    command_done = 1'b0;
    if (!frame_good || lock_loss) begin
      state_d.open = OPEN_NONE;
      state_d.bad_run = lock_loss ? '0 : state.bad_run + 1'b1;
    end else begin
      state_d.bad_run = '0;
      if (first_q.kind == SYM_DATA) begin
        case (state.open)
          OPEN_WRITE_ADDRESS: state_d.open = OPEN_WRITE_DATA;
          default: begin
            state_d.open = OPEN_NONE;
            command_done = 1'b1;
          end
        endcase
      end else if (first_q.kind != SYM_TRIGGER) begin
        case (first_q.kind)
          SYM_WRREG: state_d.open = OPEN_WRITE_ADDRESS;
          SYM_RDREG: state_d.open = OPEN_READ_ADDRESS;
          default:   state_d.open = OPEN_NONE;
        endcase
      end
    end
  end

  jr_tmr_reg #(
      .Width     (DecodeStateWidth),
      .ResetValue('0)
  ) u_decode_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(class_valid_q),
      .data_i  (state_d),
      .data_o  (state)
  );

  // Collect address and data of a register command
  always_comb begin
    address_d = address_q;
    data_d = data_q;
    if (frame_opens) begin
      address_d = {second_q.value, 3'b000};
      data_d = '0;
    end else begin
      if (state.open != OPEN_WRITE_DATA) begin
        address_d[2:0] = first_q.value[4:2];
      end
      if (state.open == OPEN_WRITE_ADDRESS) begin
        data_d[15:9] = {first_q.value[1:0], second_q.value};
      end else if (state.open == OPEN_WRITE_DATA) begin
        data_d[8:0] = {first_q.value, second_q.value[4:1]};
      end
    end
  end

  assign address_enable = class_valid_q && frame_good
      && (frame_opens || ((first_q.kind == SYM_DATA) && (state.open != OPEN_WRITE_DATA)));
  assign data_enable = class_valid_q && frame_good && (frame_opens || (first_q.kind == SYM_DATA));

  jr_tmr_reg #(
      .Width     (RegAddrWidth),
      .ResetValue('0)
  ) u_address (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(address_enable),
      .data_i  (address_d),
      .data_o  (address_q)
  );

  jr_tmr_reg #(
      .Width     (RegDataWidth),
      .ResetValue('0)
  ) u_data (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(data_enable),
      .data_i  (data_d),
      .data_o  (data_q)
  );

  // Form the action of a good frame
  always_comb begin
    action = '0;
    if (frame_good) begin
      case (first_q.kind)
        SYM_TRIGGER: begin
          action.trigger.valid = 1'b1;
          action.trigger.pattern = first_q.value[3:0];
          action.trigger.tag_base = second_q.value[3:0];
        end
        SYM_READ_L, SYM_READ_H: begin
          action.read = 1'b1;
          action.read_tag = {first_q.kind == SYM_READ_H, second_q.value};
        end
        SYM_BCR: action.bcr = 1'b1;
        SYM_CAL: begin
          action.cal = 1'b1;
          action.cal_mode = second_q.value[1:0];
        end
        SYM_DATA: begin
          action.reg_request.write = command_done && (state.open == OPEN_WRITE_DATA);
          action.reg_request.read  = command_done && (state.open == OPEN_READ_ADDRESS);
          action.reg_request.addr  = address_d;
          action.reg_request.data  = data_d;
        end
        default: action = '0;
      endcase
    end
  end

  // Hold the action until the release phase
  assign release_now = hold_valid_q && bx_valid_i && (bx_phase_i == ReleasePhase - 1'b1);

  assign hold_enable = class_valid_q && (action != '0);

  jr_tmr_reg #(
      .Width     (1),
      .ResetValue('0)
  ) u_hold_valid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(hold_enable || release_now),
      .data_i  (hold_enable),
      .data_o  (hold_valid_q)
  );

  jr_tmr_reg #(
      .Width     (ActionWidth),
      .ResetValue('0)
  ) u_hold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(hold_enable),
      .data_i  (action),
      .data_o  (hold_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else if (release_now || (release_q != '0)) begin
      release_q <= release_now ? hold_q : '0;
    end
  end

  // Report bad frames and loss of lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q       <= 1'b0;
      lock_loss_q <= 1'b0;
    end else begin
      bad_q       <= bad_pulse;
      lock_loss_q <= lock_loss;
    end
  end

  assign decode_frame_lock_loss_o = lock_loss_q;
  assign decode_bad_frame_o = bad_q;
  assign decode_trigger_o = release_q.trigger;
  assign decode_read_valid_o = release_q.read;
  assign decode_read_tag_o = release_q.read_tag;
  assign decode_bcr_o = release_q.bcr;
  assign decode_reg_o = release_q.reg_request;
  assign decode_cal_valid_o = release_q.cal;
  assign decode_cal_mode_o = release_q.cal_mode;

endmodule
