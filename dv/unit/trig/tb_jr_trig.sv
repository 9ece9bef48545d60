// Trigger, tag and calibration testbench

module tb_jr_trig;

  import jr_pkg::*;
  import jr_regs_pkg::*;
  import jr_trig_pkg::*;

  `include "tb_cmd_stream.svh"

  localparam int unsigned WatchdogBcs = 60_000;
  localparam int unsigned MessagesMax = 60;
  localparam int unsigned DecodeBcs = 4;
  localparam int unsigned BcastLead = TrigDelayK - ColBcastStages;
  localparam int unsigned TsLag = TrigDelayK - RegionWindowDelay;
  localparam int unsigned TsSpan = 1 << TsWidth;
  localparam int unsigned BcidSpan = 1 << BcidWidth;
  localparam int unsigned OtherPlaces = ReadQueueOtherPlaces;
  localparam int unsigned WordLead = ColBcastStages - InjectSampleLag;

  // The matrix sees the periphery running two synchronizer stages and the column delay line
  // after the periphery finds the BC phase, and then handles windows RegionWindowDelay BCs old.
  // Its first window is flagged too, as it may hold edges of pulses from the blanked windows.
  localparam int unsigned StartFlagBcs = 2 + ColBcastStages - RegionWindowDelay + 1;

  // Reads wait until the matrix sees the periphery running
  localparam int unsigned StartReadBcs = 2 + ColBcastStages;

  typedef enum int {
    TAG_FREE,
    TAG_PENDING,
    TAG_READING
  } model_state_e;

  typedef enum int {
    INTENT_TRIGGER,
    INTENT_READ,
    INTENT_BCR,
    INTENT_CAL,
    INTENT_WRITE
  } intent_e;

  typedef struct {
    intent_e     kind;
    int unsigned pattern;
    int unsigned base;
    int unsigned tag;
    int unsigned mode;
    int unsigned address;
    int unsigned data;
  } intent_t;

  typedef struct {
    model_state_e state;
    int unsigned  c;
    int           w;
    int unsigned  start;
    bit           matrix_reset;
    bit           stream;
    int unsigned  frame_code;
    int unsigned  first_ts;
  } tag_model_t;

  typedef struct {
    bit          owner;
    bit          discard;
    int unsigned tag;
    int unsigned decode_bc;
    bit          stream;
  } read_expect_t;

  typedef struct {
    bit          valid;
    int unsigned tag;
    bit          discard;
    int unsigned latency;
    bit          stream;
    bit          first;
  } trig_expect_t;

  typedef struct {
    int unsigned tag;
    int          w;
  } mark_t;

  // ---------------------------------------------------------------------------
  // Design

  logic                    rst_n;
  logic [LatencyWidth-1:0] latency;
  logic [            15:0] tag_timeout;
  logic                    matrix_in_reset;
  logic                    issue_ok;
  logic                    desc_ready;
  logic                    free_valid;
  logic [    TagWidth-1:0] free_tag;
  logic [             9:0] cal_delay;
  logic [  PhaseWidth-1:0] cal_phase;
  logic [             7:0] cal_width;
  logic [             9:0] cal_amp;

  logic [ PhasesPerBc-1:0] inject_samples;
  logic                    cal_strobe;
  logic [             9:0] cal_amp_out;
  bcast_t                  bcast;
  logic                    desc_valid;
  read_desc_t              desc;
  logic [             2:0] count_accepted;
  logic [             2:0] count_refused;
  logic [             2:0] count_ignored;
  logic                    streaming;
  logic [LatencyWidth-1:0] latency_force;
  stream_write_t           stream_write;
  logic                    reg_enable_q;
  logic [LatencyWidth-1:0] reg_latency_q;
  logic [             1:0] reg_frame_q;
  logic                    legacy_write;
  logic [LatencyWidth-1:0] legacy_latency;
  logic                    count_timeout;
  logic                    count_unknown;
  logic                    count_dropped;
  logic [      TagWidth:0] tags_pending;

  `include "tb_cmd_front.svh"

  jr_cal u_cal (
      .clk_480_i                (clk_480),
      .rst_480_ni               (rst_n),
      .bx_valid_i               (bx_valid),
      .bx_phase_i               (bx_phase),
      .cmd_cal_valid_i          (cal_valid),
      .cmd_cal_mode_i           (cal_mode),
      .cfg_cal_delay_i          (cal_delay),
      .cfg_cal_phase_i          (cal_phase),
      .cfg_cal_width_i          (cal_width),
      .cfg_cal_amp_i            (cal_amp),
      .cal_trig_inject_samples_o(inject_samples),
      .cal_strobe_o             (cal_strobe),
      .cal_amp_o                (cal_amp_out)
  );

  jr_trig u_dut (
      .clk_480_i                (clk_480),
      .rst_480_ni               (rst_n),
      .bx_valid_i               (bx_valid),
      .bx_phase_i               (bx_phase),
      .bx_ts_i                  (bx_ts),
      .cfg_trig_stream_enable_i (reg_enable_q),
      .cfg_trig_stream_write_i  (stream_write),
      .cfg_trig_tag_timeout_i   (tag_timeout),
      .matrix_in_reset_i        (matrix_in_reset),
      .cmd_trig_trigger_i       (trigger),
      .cmd_trig_read_valid_i    (read_valid),
      .cmd_trig_read_tag_i      (read_tag),
      .cmd_trig_bcr_i           (bcr),
      .cal_trig_inject_samples_i(inject_samples),
      .trig_col_bcast_o         (bcast),
      .trig_evb_desc_valid_o    (desc_valid),
      .trig_evb_desc_o          (desc),
      .evb_trig_desc_ready_i    (desc_ready),
      .evb_trig_issue_ok_i      (issue_ok),
      .evb_trig_tag_free_valid_i(free_valid),
      .evb_trig_tag_free_tag_i  (free_tag),
      .trig_cfg_accepted_o      (count_accepted),
      .trig_cfg_refused_o       (count_refused),
      .trig_cfg_ignored_o       (count_ignored),
      .trig_cfg_timeout_o       (count_timeout),
      .trig_cfg_read_unknown_o  (count_unknown),
      .trig_cfg_read_dropped_o  (count_dropped),
      .trig_cfg_tags_pending_o  (tags_pending),
      .trig_cfg_streaming_o     (streaming),
      .trig_cfg_latency_o       (latency_force)
  );

  // ---------------------------------------------------------------------------
  // Register stand-in: LATENCY, STREAM_CTRL and FRAME_LENGTH, and the writes it passes on

  function automatic logic [LatencyWidth-1:0] clamp_latency(input logic [15:0] data);
    logic [LatencyWidth-1:0] value = data[LatencyWidth-1:0];
    return (value < LatencyMin) ? LatencyWidth'(LatencyMin) : value;
  endfunction

  always_comb begin
    stream_write = '0;
    stream_write.latency = reg_latency_q;
    stream_write.frame_code = reg_frame_q;
    if (reg_request.write && (reg_request.addr == RegLatencyAddr)) begin
      stream_write.latency_write = !reg_enable_q;
      stream_write.latency = clamp_latency(reg_request.data);
    end
    if (reg_request.write && (reg_request.addr == RegStreamCtrlAddr)) begin
      stream_write.entry_write = reg_request.data[0] && !reg_enable_q;
    end
    if (legacy_write) begin
      stream_write.latency_write = 1'b1;
      stream_write.latency = legacy_latency;
    end
  end

  always_ff @(posedge clk_480 or negedge rst_n) begin
    if (!rst_n) begin
      reg_enable_q  <= 1'b0;
      reg_latency_q <= LatencyWidth'(500);
      reg_frame_q   <= 2'd1;
    end else if (reg_request.write) begin
      case (reg_request.addr)
        RegLatencyAddr: reg_latency_q <= clamp_latency(reg_request.data);
        RegStreamCtrlAddr: reg_enable_q <= reg_request.data[0];
        RegFrameLengthAddr: reg_frame_q <= reg_request.data[1:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned flagged_reads = 0;
  int unsigned upsets = 0;
  intent_t intents[int];
  int unsigned frame_seen = 0;

  // Model state
  tag_model_t tags[NumTags];
  read_expect_t queue_expect[$];
  trig_expect_t trig_expect[int unsigned];
  int unsigned read_expect[int unsigned];
  int unsigned bcr_list[$];
  int unsigned model_accepted;
  int unsigned model_refused;
  int unsigned model_timeouts;
  int unsigned model_unknown;
  int unsigned model_dropped;
  int unsigned seen_accepted;
  int unsigned seen_refused;
  int unsigned seen_timeouts;
  int unsigned seen_unknown;
  int unsigned seen_dropped;
  int unsigned last_reset_bc;
  int unsigned start_bcs;
  int unsigned start_end_bc;
  bit reset_seen_ever;
  bit issue_ok_at[int unsigned];
  bit reset_at[int unsigned];
  mark_t mark_window[int unsigned][$];

  // Streaming model
  bit legacy_mode;
  bit model_streaming;
  bit model_enable_seen;
  bit model_reg_enable;
  int unsigned model_reg_latency;
  int unsigned model_reg_frame;
  int unsigned frame_force;
  int unsigned last_frame_tag;
  bit frame_accepted;
  int unsigned frame_tag;
  bit stream_bc[int unsigned];
  int unsigned model_ignored;
  int unsigned seen_ignored;
  int unsigned frames_accepted;
  int unsigned frames_refused;
  int unsigned frame_reads;
  int unsigned stream_entries;
  int unsigned stream_exits;
  int unsigned frame_lengths[int unsigned];
  int unsigned frame_first_bc;
  int unsigned enable_write_bc;
  int unsigned edge_entries;
  int unsigned edge_exits;
  int unsigned straddles;
  int unsigned stream_owner_reads;
  int unsigned frame_tag_reads;

  // Issue records
  int unsigned issue_bc_of_tag[NumTags];
  int unsigned timeout_bc[NumTags];
  int unsigned last_owner_bc;
  int unsigned others_since_owner;
  bit liveness_on;
  bit valid_last;

  // Owner read handed over and not yet on a broadcast word, and the matrix reset as the design
  // sampled it in the cycle before
  bit handed_valid;
  bit handed_keep;
  int unsigned handed_tag;
  int unsigned handed_edge;
  bit handover_seen;
  int unsigned handover_bc;
  logic reset_prev;

  // Hand-over delays of owner reads: off, fixed, alternating with none, or random
  typedef enum int {
    DELAY_OFF,
    DELAY_FIXED,
    DELAY_ALTERNATE,
    DELAY_RANDOM
  } delay_mode_e;

  delay_mode_e delay_mode;
  int unsigned delay_fixed;
  int unsigned delay_max;
  int unsigned delay_now;
  int unsigned delay_waited;
  bit delay_start_flag;
  bit delay_flip;
  int unsigned late_reads;
  int unsigned late_flagged;
  int unsigned dropped_reads;
  int unsigned close_reads;

  // Free scheduling of the event builder stand-in
  int unsigned free_due[$];
  int unsigned free_tags[$];
  int unsigned free_delay_min;
  int unsigned free_delay_max;
  int unsigned ready_percent;

  // Calibration model
  bit cal_busy;
  int unsigned cal_start_edge;
  int unsigned cal_end_edge;
  bit cal_digital;
  bit cal_analog;
  int unsigned cal_fired;
  int unsigned cal_ignored;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MessagesMax) begin
      $display("ERROR at BC %0d phase %0d: %s", bc_now(), phase_now(), message);
    end
  endfunction

  function automatic void model_reset();
    start_bcs = 0;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      tags[tag].state = TAG_FREE;
      tags[tag].matrix_reset = 1'b0;
      tags[tag].stream = 1'b0;
      issue_bc_of_tag[tag] = 0;
    end
    queue_expect.delete();
    trig_expect.delete();
    read_expect.delete();
    bcr_list.delete();
    mark_window.delete();
    model_accepted = 0;
    model_refused = 0;
    model_timeouts = 0;
    model_unknown = 0;
    model_dropped = 0;
    model_ignored = 0;
    seen_ignored = 0;
    model_streaming = 1'b0;
    model_enable_seen = 1'b0;
    model_reg_enable = 1'b0;
    model_reg_latency = 500;
    model_reg_frame = 1;
    frame_force = 1;
    last_frame_tag = NumTags - 1;
    frame_accepted = 1'b0;
    frame_tag = 0;
    stream_bc.delete();
    seen_accepted = 0;
    seen_refused = 0;
    seen_timeouts = 0;
    seen_unknown = 0;
    seen_dropped = 0;
    free_due.delete();
    free_tags.delete();
    last_owner_bc = 0;
    others_since_owner = 0;
    handed_valid = 1'b0;
    handover_seen = 1'b0;
    handover_bc = 0;
    cal_busy = 1'b0;
    cal_start_edge = 0;
    cal_end_edge = 0;
  endfunction

  // BCID of a BC on the command timeline, counted from the last BCR at or before it
  function automatic int bcid_of(input int w);
    int last = -1;
    foreach (bcr_list[index]) begin
      if (int'(bcr_list[index]) <= w) last = bcr_list[index];
    end
    return (last < 0) ? -1 : ((w - last) % BcidSpan);
  endfunction

  function automatic int unsigned other_in_queue();
    int unsigned count = 0;
    foreach (queue_expect[index]) begin
      if (!queue_expect[index].owner) count++;
    end
    return count;
  endfunction

  function automatic int unsigned tags_pending_count();
    int unsigned count = 0;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (tags[tag].state == TAG_PENDING) count++;
    end
    return count;
  endfunction

  function automatic int unsigned tags_in_use();
    int unsigned count = 0;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (tags[tag].state != TAG_FREE) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Model steps, in the order the design takes them within a BC

  function automatic void model_timeouts_of_bc(input int unsigned bc);
    if (tag_timeout == 0) return;
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if ((tags[tag].state == TAG_PENDING) && (bc >= tags[tag].start)
          && (bc - tags[tag].start >= tag_timeout)) begin
        read_expect_t entry;
        tags[tag].state = TAG_READING;
        entry.owner = 1'b1;
        entry.discard = 1'b1;
        entry.tag = tag;
        entry.decode_bc = bc;
        entry.stream = 1'b0;
        queue_expect.push_back(entry);
        model_timeouts++;
        timeout_bc[tag] = bc;
      end
    end
  endfunction

  function automatic void model_trigger(input int unsigned f, input int unsigned pattern,
                                        input int unsigned base);
    int unsigned ignored = 0;
    int unsigned taken = 0;
    for (int unsigned position = 0; position < 4; position++) begin
      if (pattern[3-position] && stream_bc.exists(f + position)) ignored++;
      else if (pattern[3-position]) taken++;
    end
    if ((ignored != 0) && (taken != 0)) straddles++;
    for (int unsigned position = 0; position < 4; position++) begin
      if (pattern[3-position]) begin
        int unsigned tag = base * 4 + position;
        int unsigned c = f + position;
        trig_expect_t word;
        if (stream_bc.exists(c)) begin
          model_ignored++;
          continue;
        end
        word.valid = 1'b1;
        word.tag = tag;
        word.latency = latency;
        word.stream = 1'b0;
        word.first = 1'b0;
        if (tags[tag].state == TAG_FREE) begin
          tags[tag].state = TAG_PENDING;
          tags[tag].c = c;
          tags[tag].w = int'(c) - int'(latency);
          tags[tag].start = c + TrigDelayK;
          tags[tag].matrix_reset = 1'b0;
          tags[tag].stream = 1'b0;
          word.discard = 1'b0;
          mark_window[c+BcastLead-1].push_back('{tag: tag, w: tags[tag].w});
          model_accepted++;
        end else begin
          word.discard = 1'b1;
          model_refused++;
        end
        if (trig_expect.exists(c + BcastLead)) begin
          fail($sformatf("two triggers expected in BC %0d", c + BcastLead));
        end
        trig_expect[c+BcastLead] = word;
      end
    end
  endfunction

  function automatic void model_read(input int unsigned tag, input int unsigned bc);
    read_expect_t entry;
    entry.tag = tag;
    entry.discard = 1'b0;
    entry.decode_bc = bc;
    entry.stream = 1'b0;
    if (model_streaming && (tags[tag].state == TAG_PENDING) && !tags[tag].stream) begin
      stream_owner_reads++;
    end
    if ((tags[tag].state != TAG_FREE) && tags[tag].stream) frame_tag_reads++;
    if ((tags[tag].state == TAG_PENDING) && !tags[tag].stream) begin
      tags[tag].state = TAG_READING;
      entry.owner = 1'b1;
      queue_expect.push_back(entry);
    end else begin
      entry.owner = 1'b0;
      model_unknown++;
      if (other_in_queue() < OtherPlaces) begin
        queue_expect.push_back(entry);
      end else begin
        model_dropped++;
      end
    end
  endfunction

  function automatic void model_cal(input int unsigned f, input int unsigned mode,
                                    input int unsigned at_edge);
    int unsigned width;
    if (cal_busy && (at_edge < cal_end_edge)) begin
      cal_ignored++;
      return;
    end
    if ((mode & 3) == 0) return;
    width = (cal_width == 0) ? 1 : cal_width;
    cal_busy = 1'b1;
    cal_digital = mode[0];
    cal_analog = mode[1];
    cal_start_edge = EdgesPerBc * (f + CalBaseDelay + cal_delay) + cal_phase;
    cal_end_edge = cal_start_edge + EdgesPerBc * width;
    cal_fired++;
  endfunction

  // Register writes as the register unit and the trigger unit take them: a LATENCY write acts at
  // once in triggered mode with the enable clear, an entry write latches LATENCY and
  // FRAME_LENGTH, and any other write is held in the register
  function automatic void model_write(input int unsigned address, input int unsigned data);
    bit enable_before = model_reg_enable;
    case (address)
      RegLatencyAddr: begin
        model_reg_latency = ((data & 'h3FF) < LatencyMin) ? LatencyMin : (data & 'h3FF);
        if (!enable_before && !model_streaming) latency = model_reg_latency;
      end
      RegStreamCtrlAddr: begin
        if (data[0] && !enable_before && !model_streaming) begin
          latency = model_reg_latency;
          frame_force = model_reg_frame;
        end
        model_reg_enable = data[0];
        enable_write_bc = bc_now();
      end
      RegFrameLengthAddr: model_reg_frame = data & 3;
      default: ;
    endcase
  endfunction

  // Internal trigger of BC c, naming window c - L with the running frame's tag
  function automatic void stream_trigger(input int unsigned c, input bit first);
    trig_expect_t word;
    word.valid = 1'b1;
    word.tag = frame_tag;
    word.discard = !frame_accepted;
    word.latency = latency;
    word.stream = 1'b1;
    word.first = first;
    if (trig_expect.exists(c + BcastLead)) begin
      fail($sformatf("two triggers expected in BC %0d", c + BcastLead));
    end
    trig_expect[c+BcastLead] = word;
    stream_bc[c] = 1'b1;
    if (frame_accepted) begin
      tags[frame_tag].start = c + TrigDelayK;
      mark_window[c+BcastLead-1].push_back('{tag: frame_tag, w: int'(c) - int'(latency)});
    end
  endfunction

  // A new frame takes the first free tag after the last accepted frame's tag
  function automatic void stream_new_frame(input int unsigned c);
    frame_accepted = 1'b0;
    for (int unsigned step = 1; step <= NumTags; step++) begin
      int unsigned tag = (last_frame_tag + step) % NumTags;
      if (tags[tag].state == TAG_FREE) begin
        frame_accepted = 1'b1;
        frame_tag = tag;
        break;
      end
    end
    if (frame_accepted) begin
      last_frame_tag = frame_tag;
      tags[frame_tag].state = TAG_PENDING;
      tags[frame_tag].stream = 1'b1;
      tags[frame_tag].frame_code = frame_force;
      tags[frame_tag].c = c;
      tags[frame_tag].w = int'(c) - int'(latency);
      tags[frame_tag].start = c + TrigDelayK;
      tags[frame_tag].matrix_reset = 1'b0;
      model_accepted++;
      frames_accepted++;
    end else begin
      model_refused++;
      frames_refused++;
    end
    frame_first_bc = c;
  endfunction

  // The frame that ended with the window named in the BC before queues its owner read
  function automatic void stream_close_frame(input int unsigned c);
    int unsigned length = c - frame_first_bc;
    if (frame_lengths.exists(length)) frame_lengths[length]++;
    else frame_lengths[length] = 1;
    if (frame_accepted) begin
      read_expect_t entry;
      tags[frame_tag].state = TAG_READING;
      entry.owner = 1'b1;
      entry.discard = 1'b0;
      entry.tag = frame_tag;
      entry.decode_bc = c;
      entry.stream = 1'b1;
      queue_expect.push_back(entry);
      frame_reads++;
    end
  endfunction

  // Mode decision of BC c, in phase 11
  function automatic void model_stream_bc(input int unsigned c);
    int w = int'(c) - int'(latency);
    int bcid = bcid_of(w);
    int unsigned length = 8 << frame_force;
    bit start;
    if (model_streaming || (model_reg_enable && model_enable_seen)) begin
      if (bcid < 0) fail($sformatf("stream names window %0d before the first BC reset", w));
    end
    start = (bcid >= 0) && ((bcid % length) == 0);

    // Note writes of the enable released in a BC whose window starts a frame
    if ((c == enable_write_bc) && start) begin
      if (model_streaming && !model_reg_enable) edge_exits++;
      if (!model_streaming && model_reg_enable) edge_entries++;
    end
    if (!model_streaming) begin
      if (model_reg_enable && model_enable_seen && start) begin
        model_streaming = 1'b1;
        stream_entries++;
        stream_new_frame(c);
        stream_trigger(c, 1'b1);
      end
    end else if (start) begin
      stream_close_frame(c);
      if (!model_reg_enable) begin
        model_streaming = 1'b0;
        stream_exits++;
      end else begin
        stream_new_frame(c);
        stream_trigger(c, 1'b1);
      end
    end else begin
      stream_trigger(c, 1'b0);
    end
    model_enable_seen = model_reg_enable;
  endfunction

  // Process the frames decoded in this BC
  function automatic void model_decode(input int unsigned bc, input int unsigned at_edge);
    while (frame_seen < sent_items.size()) begin
      sent_item_t item = sent_items[frame_seen];
      int unsigned f = item.start_edge / EdgesPerBc;
      if (f + DecodeBcs > bc) break;
      frame_seen++;
      if (intents.exists(item.id)) begin
        intent_t intent = intents[item.id];
        if ((item.start_edge % EdgesPerBc) != 0) begin
          fail($sformatf("frame %0d started out of phase", item.id));
        end
        case (intent.kind)
          INTENT_TRIGGER: model_trigger(f, intent.pattern, intent.base);
          INTENT_READ: model_read(intent.tag, bc);
          INTENT_BCR: bcr_list.push_back(f + DecodeBcs);
          INTENT_CAL: model_cal(f, intent.mode, at_edge);
          INTENT_WRITE: model_write(intent.address, intent.data);
          default: ;
        endcase
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event builder stand-in and model clock

  // Sample the matrix reset as the design takes it, free of the order of the negedge processes
  always @(posedge clk_480) begin
    reset_prev <= matrix_in_reset;
  end

  // Hand-over delay of the owner read offered now
  function automatic int unsigned next_delay();
    case (delay_mode)
      DELAY_FIXED: return delay_fixed;
      DELAY_ALTERNATE: begin
        delay_flip = !delay_flip;
        return delay_flip ? delay_fixed : 0;
      end
      DELAY_RANDOM: return ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, delay_max);
      default: return 0;
    endcase
  endfunction

  always @(negedge clk_480) begin
    int unsigned bc;
    int unsigned phase;
    int unsigned window_tag;
    bc = bc_now();
    phase = phase_now();
    if (rst_n) begin
      // Mark the held tags with a matrix reset of the cycle before
      if (reset_prev) begin
        for (int unsigned tag = 0; tag < NumTags; tag++) begin
          if (tags[tag].state != TAG_FREE) tags[tag].matrix_reset = 1'b1;
        end
      end

      // Timeouts of this BC, then the frames decoded in it
      if (phase == 1) model_timeouts_of_bc(bc);
      if (phase == 10) begin
        model_decode(bc, edge_now);
        issue_ok_at[bc] = issue_ok;
        reset_at[bc] = matrix_in_reset || (start_bcs < StartReadBcs);
      end

      // Mode decision after the commands of phase 10, before the frees of this cycle
      if (bx_valid && (phase == 11)) begin
        model_stream_bc(bc);
        checks++;
      end
      if (bx_valid && (phase == 0) && (streaming != model_streaming)) begin
        fail($sformatf("streaming %0b, expected %0b", streaming, model_streaming));
      end
      if (!legacy_mode && (phase == 0) && (latency_force != LatencyWidth'(latency))) begin
        fail($sformatf("latency in force %0d, expected %0d", latency_force, latency));
      end

      // Matrix reset marks on every held tag, and on windows at or before the reset or the
      // first BCs after a periphery reset
      if (matrix_in_reset || (start_bcs < StartFlagBcs)) begin
        last_reset_bc = bc;
        reset_seen_ever = 1'b1;
      end
      if (bx_valid && (phase == 11) && (start_bcs < StartReadBcs)) begin
        start_bcs++;
        if (start_bcs == StartFlagBcs) start_end_bc = bc + 1;
      end
      if ((phase == 11) && mark_window.exists(bc)) begin
        foreach (mark_window[bc][index]) begin
          window_tag = mark_window[bc][index].tag;
          if (reset_seen_ever && (mark_window[bc][index].w <= int'(last_reset_bc))) begin
            tags[window_tag].matrix_reset = 1'b1;
          end
        end
        mark_window.delete(bc);
      end

      // An owner read handed over goes on the word loaded in phase 11 of its BC, unless the
      // design saw the matrix in reset from the hand-over on
      if (handed_valid && handed_keep && reset_prev && (handed_edge < edge_now)) begin
        handed_keep = 1'b0;
        dropped_reads++;
      end
      if (handed_valid && (phase == 0) && (handed_edge < edge_now)) begin
        if (handed_keep) read_expect[bc] = handed_tag;
        handed_valid = 1'b0;
      end

      // Descriptor handshake, with an owner read held for its hand-over delay
      desc_ready = ($urandom_range(1, 100) <= ready_percent);
      if (desc_valid && !valid_last && desc.owner) begin
        if (!issue_ok_at[bc] || reset_at[bc] || (phase != 11)) begin
          fail($sformatf("owner read of tag %0d started without credit or in reset", desc.tag));
        end
        if (handover_seen && (bc <= handover_bc)) begin
          fail($sformatf("owner read of tag %0d started in BC %0d, before the read taken in BC %0d went out",
                         desc.tag, bc, handover_bc));
        end
        if (handover_seen && (bc == handover_bc + 1)) close_reads++;
        delay_now = next_delay();
        delay_waited = 0;
        delay_start_flag = desc.matrix_reset;
      end
      if ((delay_mode != DELAY_OFF) && desc_valid && desc.owner) begin
        desc_ready = (delay_waited >= delay_now);
        delay_waited++;
      end
      valid_last = desc_valid && !desc_ready;
      if (desc_valid && desc_ready) begin
        check_descriptor(bc);
      end

      // Free tags after their events
      free_valid = 1'b0;
      if ((free_due.size() != 0) && (free_due[0] <= edge_now)) begin
        void'(free_due.pop_front());
        free_tag = TagWidth'(free_tags.pop_front());
        free_valid = 1'b1;
        if (tags[free_tag].state != TAG_READING) begin
          fail($sformatf("stand-in frees tag %0d, which is not in reading", free_tag));
        end
        tags[free_tag].state = TAG_FREE;
      end

      if (matrix_in_reset) begin
        for (int unsigned tag = 0; tag < NumTags; tag++) begin
          if (tags[tag].state != TAG_FREE) tags[tag].matrix_reset = 1'b1;
        end
      end

      // Counter pulses
      seen_accepted += count_accepted;
      seen_refused += count_refused;
      seen_ignored += count_ignored;
      seen_timeouts += count_timeout;
      seen_unknown += count_unknown;
      seen_dropped += count_dropped;

      // Broadcast word
      if (phase == 1) check_bcast(bc);

      // Analog strobe
      check_strobe();
    end
  end

  task automatic check_descriptor(input int unsigned bc);
    read_expect_t want;
    int expected_bcid;
    checks++;
    if (queue_expect.size() == 0) begin
      fail($sformatf("unexpected descriptor of tag %0d", desc.tag));
      return;
    end
    want = queue_expect.pop_front();
    if ((desc.owner != want.owner) || (desc.discard != want.discard) || (desc.tag != want.tag)) begin
      fail($sformatf("descriptor owner %0b discard %0b tag %0d, expected %0b %0b %0d", desc.owner,
                     desc.discard, desc.tag, want.owner, want.discard, want.tag));
      return;
    end
    if (!want.owner) begin
      others_since_owner++;
      if ((desc.bcid != 0) || desc.matrix_reset || desc.stream || (desc.frame_code != 0)
          || (desc.first_ts != 0)) begin
        fail($sformatf("non-owner descriptor of tag %0d carries BCID, reset or frame fields",
                       desc.tag));
      end
      return;
    end
    if (desc.stream != want.stream) begin
      fail($sformatf("tag %0d stream flag %0b, expected %0b", desc.tag, desc.stream, want.stream));
    end
    if (want.stream && ((desc.frame_code != tags[want.tag].frame_code)
                        || (desc.first_ts != BeatTsWidth'(tags[want.tag].first_ts)))) begin
      fail($sformatf("tag %0d frame code %0d first ts %0d, expected %0d %0d", desc.tag,
                     desc.frame_code, desc.first_ts, tags[want.tag].frame_code,
                     tags[want.tag].first_ts % 64));
    end
    if (!want.stream && ((desc.frame_code != 0) || (desc.first_ts != 0))) begin
      fail($sformatf("triggered-mode descriptor of tag %0d carries frame fields", desc.tag));
    end
    expected_bcid = bcid_of(tags[want.tag].w);
    if ((expected_bcid >= 0) && (desc.bcid != BcidWidth'(expected_bcid))) begin
      fail($sformatf("tag %0d BCID %0d, expected %0d (window %0d)", desc.tag, desc.bcid,
                     expected_bcid, tags[want.tag].w));
    end
    if (desc.matrix_reset) flagged_reads++;
    if (delay_waited > 1) begin
      late_reads++;
      if (desc.matrix_reset && !delay_start_flag) late_flagged++;
    end
    if (desc.matrix_reset != tags[want.tag].matrix_reset) begin
      fail($sformatf("tag %0d matrix reset flag %0b, expected %0b", desc.tag, desc.matrix_reset,
                     tags[want.tag].matrix_reset));
    end
    check_issue(want, bc + 1);
  endtask

  // Owner reads: hold margin, one per BC, and no credit or reset BC left unused
  task automatic check_issue(input read_expect_t want, input int unsigned issue_bc);
    int unsigned start = tags[want.tag].start;
    int unsigned eligible;
    int unsigned unused = 0;
    if (issue_bc < start + ReadHoldMargin) begin
      fail($sformatf("tag %0d read issued in BC %0d, before its hold ends at %0d", want.tag,
                     issue_bc, start + ReadHoldMargin));
    end
    if (issue_bc <= last_owner_bc) begin
      fail($sformatf("second read issued in BC %0d", issue_bc));
    end
    if (issue_bc < want.decode_bc + 2) begin
      fail($sformatf("tag %0d read released in BC %0d issued in BC %0d, before BC %0d", want.tag,
                     want.decode_bc, issue_bc, want.decode_bc + 2));
    end
    eligible = want.decode_bc + 2;
    if (start + ReadHoldMargin > eligible) eligible = start + ReadHoldMargin;
    if (last_owner_bc + 1 > eligible) eligible = last_owner_bc + 1;
    for (int unsigned bc = eligible - 1; bc + 1 < issue_bc; bc++) begin
      if (issue_ok_at.exists(bc) && issue_ok_at[bc] && !reset_at[bc]) unused++;
    end
    if (liveness_on && (unused > 1 + (3 * others_since_owner + 11) / 12)) begin
      fail($sformatf("tag %0d read issued in BC %0d, %0d usable BCs after it was eligible",
                     want.tag, issue_bc, unused));
    end
    issue_bc_of_tag[want.tag] = issue_bc;
    last_owner_bc = issue_bc;
    others_since_owner = 0;
    if (handed_valid) begin
      fail($sformatf("read of tag %0d taken while the read of tag %0d waits for its word", want.tag,
                     handed_tag));
    end
    handed_valid = 1'b1;
    handed_keep = 1'b1;
    handed_tag = want.tag;
    handed_edge = edge_now;
    handover_seen = 1'b1;
    handover_bc = issue_bc - 1;
    free_due.push_back(edge_now + $urandom_range(free_delay_min, free_delay_max));
    free_tags.push_back(want.tag);
  endtask

  int unsigned ts_last;
  bit ts_known;

  task automatic check_bcast(input int unsigned bc);
    trig_expect_t want;
    int unsigned expected_ts;
    logic [PhasesPerBc-1:0] expected_samples;
    if (ts_known && (bcast.ts != TsWidth'(ts_last + 1))) begin
      fail($sformatf("broadcast ts %0d after %0d", bcast.ts, ts_last));
    end
    ts_last = bcast.ts;
    ts_known = bx_valid && (bcast.ts != 0);

    // Trigger
    if (trig_expect.exists(bc)) begin
      want = trig_expect[bc];
      trig_expect.delete(bc);
      expected_ts = (bcast.ts + 2 * TsSpan - want.latency - TsLag) % TsSpan;
      checks++;
      if (want.stream && want.first && !want.discard) tags[want.tag].first_ts = expected_ts;

      // The tag field of a discard trigger of the stream is not used
      if (!bcast.trig_valid || ((bcast.trig_tag != want.tag) && !(want.stream && want.discard))
          || (bcast.trig_discard != want.discard)
          || (bcast.trig_ts != TsWidth'(expected_ts))) begin
        fail($sformatf(
             "broadcast trigger %0b tag %0d discard %0b ts %0d, expected tag %0d discard %0b ts %0d",
             bcast.trig_valid, bcast.trig_tag, bcast.trig_discard, bcast.trig_ts, want.tag,
             want.discard, expected_ts));
      end
    end else if (bcast.trig_valid) begin
      fail($sformatf("unexpected broadcast trigger of tag %0d", bcast.trig_tag));
    end

    // Read
    if (read_expect.exists(bc)) begin
      checks++;
      if (!bcast.read_valid || (bcast.read_tag != read_expect[bc])) begin
        fail($sformatf("broadcast read %0b tag %0d, expected tag %0d", bcast.read_valid,
                       bcast.read_tag, read_expect[bc]));
      end
      read_expect.delete(bc);
    end else if (bcast.read_valid) begin
      fail($sformatf("unexpected broadcast read of tag %0d", bcast.read_tag));
    end

    // Injected samples of BC + WordLead
    expected_samples = '0;
    if (cal_busy && cal_digital) begin
      for (int unsigned sample = 0; sample < PhasesPerBc; sample++) begin
        int unsigned sample_edge = EdgesPerBc * (bc + WordLead) + sample;
        if ((sample_edge >= cal_start_edge) && (sample_edge < cal_end_edge)) begin
          expected_samples[sample] = 1'b1;
        end
      end
    end
    if (bcast.inject_samples != expected_samples) begin
      fail($sformatf("injected samples %03h, expected %03h", bcast.inject_samples,
                     expected_samples));
    end
  endtask

  task automatic check_strobe();
    bit expected = cal_busy && cal_analog && (edge_now >= cal_start_edge)
        && (edge_now < cal_end_edge);
    if (cal_strobe != expected) begin
      fail($sformatf("strobe %0b, expected %0b", cal_strobe, expected));
    end
    if (cal_busy && (edge_now >= cal_end_edge + EdgesPerBc * (WordLead + 2))) cal_busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers

  task automatic send_intent(input logic [15:0] bits, input intent_t intent);
    int id = send_frame(bits);
    intents[id] = intent;
  endtask

  task automatic send_trigger(input int unsigned pattern, input int unsigned base);
    intent_t intent;
    intent.kind = INTENT_TRIGGER;
    intent.pattern = pattern;
    intent.base = base;
    send_intent(frame_trigger(4'(pattern), 4'(base)), intent);
  endtask

  task automatic send_read(input int unsigned tag);
    intent_t intent;
    intent.kind = INTENT_READ;
    intent.tag = tag;
    send_intent(frame_read(6'(tag)), intent);
  endtask

  task automatic send_bcr();
    intent_t intent;
    intent.kind = INTENT_BCR;
    send_intent(frame_bcr(), intent);
  endtask

  task automatic send_cal(input int unsigned mode);
    intent_t intent;
    intent.kind = INTENT_CAL;
    intent.mode = mode;
    send_intent(frame_cal(5'(mode)), intent);
  endtask

  task automatic send_write(input int unsigned address, input int unsigned data);
    intent_t intent;
    logic [7:0] code_address = 8'(address);
    logic [15:0] code_data = 16'(data);
    intent.kind = INTENT_WRITE;
    intent.address = address;
    intent.data = data;
    void'(send_frame({symbol_code(IndexWrreg), sym_data(code_address[7:3])}));
    void'(send_frame({sym_data({code_address[2:0], code_data[15:14]}), sym_data(code_data[13:9])}));
    send_intent({sym_data(code_data[8:4]), sym_data({code_data[3:0], 1'b0})}, intent);
  endtask

  // Triggered-mode tests set the latency in force directly, as a LATENCY write would
  task automatic set_latency(input int unsigned value);
    latency = value;
    legacy_latency = LatencyWidth'(value);
    legacy_write = 1'b1;
    @(negedge clk_480);
    legacy_write = 1'b0;
  endtask

  task automatic send_noops(input int unsigned count);
    repeat (count) void'(send_frame(frame_noop()));
  endtask

  // Reset the periphery and lock the command stream
  task automatic restart(input string step);
    stream_on = 1'b0;
    stream_items.delete();
    cmd_line = 1'b0;
    rst_n = 1'b0;
    free_valid = 1'b0;
    wait_bcs(2);
    model_reset();
    if (!legacy_mode) latency = 500;
    intents.delete();
    sent_items.delete();
    frame_seen = 0;
    ts_known = 1'b0;
    rst_n = 1'b1;
    wait_bcs(6);
    stream_idle = frame_noop();
    stream_start((bc_now() + 2) * EdgesPerBc, 500);
    repeat (8) void'(send_frame(frame_sync()));
    send_bcr();
    stream_drain();
    wait_bcs(8);
    if (!locked) fail($sformatf("%s: no lock", step));

    // The reset restored the latency in force
    if (legacy_mode) set_latency(latency);
  endtask

  // Wait until every expected read was taken and every tag freed
  task automatic drain(input string step);
    int unsigned waited = 0;
    stream_drain();
    wait_bcs(DecodeBcs + 2);
    // Wait out the timeout of every tag still pending, which adds its discard read
    while (((queue_expect.size() != 0) || (free_due.size() != 0) || (read_expect.size() != 0)
            || (trig_expect.size() != 0) || ((tag_timeout != 0) && (tags_pending_count() != 0)))
           && (waited < 4000)) begin
      wait_bcs(1);
      waited++;
    end
    wait_bcs(4);
    if (queue_expect.size() != 0) fail($sformatf("%s: %0d reads never issued", step,
                                                 queue_expect.size()));
    if (trig_expect.size() != 0) fail($sformatf("%s: %0d triggers never broadcast", step,
                                                trig_expect.size()));
    if ((seen_accepted != model_accepted) || (seen_refused != model_refused)
        || (seen_timeouts != model_timeouts) || (seen_unknown != model_unknown)
        || (seen_dropped != model_dropped) || (seen_ignored != model_ignored)) begin
      fail($sformatf(
           "%s: counts accepted %0d/%0d refused %0d/%0d timeouts %0d/%0d unknown %0d/%0d dropped %0d/%0d ignored %0d/%0d",
           step, seen_accepted, model_accepted, seen_refused, model_refused, seen_timeouts,
           model_timeouts, seen_unknown, model_unknown, seen_dropped, model_dropped,
           seen_ignored, model_ignored));
    end
    if (tags_pending != (TagWidth + 1)'(tags_in_use())) begin
      fail($sformatf("%s: %0d tags in use, expected %0d", step, tags_pending, tags_in_use()));
    end
    $display("[tb_jr_trig] %s: accepted %0d refused %0d timeouts %0d unknown %0d dropped %0d, %0d checks, %0d errors",
             step, model_accepted, model_refused, model_timeouts, model_unknown, model_dropped,
             checks, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Every BC of 64 triggered, the 65th refused and broadcast with discard
  task automatic test_consecutive();
    restart("consecutive triggers");
    set_latency(200);
    for (int unsigned base = 0; base < 16; base++) send_trigger(4'b1111, base);
    send_trigger(4'b1000, 0);
    send_noops(4);
    stream_drain();
    wait_bcs(40);
    if ((model_accepted != 64) || (model_refused != 1)) fail("model did not see 64 and 1");
    for (int unsigned tag = 0; tag < NumTags; tag++) send_read(tag);
    drain("64 consecutive triggers");
  endtask

  // BC reset with triggers whose windows fall before and after it
  task automatic test_bcr();
    restart("BC reset");
    set_latency(60);
    send_noops(2);
    for (int unsigned step = 0; step < 30; step++) begin
      send_trigger(4'($urandom_range(1, 15)), step % 16);
      if (step == 12) send_bcr();
      if (step == 20) send_bcr();
      send_noops(1);
      if (step % 4 == 3) begin
        for (int unsigned base = (step - 3) % 16; base <= step % 16; base++) begin
          for (int unsigned position = 0; position < 4; position++) send_read(base * 4 + position);
        end
      end
    end
    drain("BC reset during traffic");
  endtask

  // Shortest and longest latency, across timestamp wraps
  task automatic test_latency_limits();
    restart("latency limits");
    for (int unsigned index = 0; index < 2; index++) begin
      set_latency((index == 0) ? 16 : 1023);
      wait_bcs(2);
      for (int unsigned step = 0; step < 150; step++) begin
        int unsigned base = step % 16;
        send_trigger(4'($urandom_range(1, 15)), base);
        send_noops(3);
        for (int unsigned position = 0; position < 4; position++) send_read(base * 4 + position);
        if (step % 40 == 7) send_bcr();
      end
      drain($sformatf("latency %0d", latency));
    end
  endtask

  // A read in the frame right after its trigger waits for the hold margin, at every position
  task automatic test_read_after_trigger();
    restart("read after trigger");
    set_latency(40);
    for (int unsigned position = 0; position < 4; position++) begin
      int unsigned tag = 4 * (3 + position) + position;
      send_trigger(1 << (3 - position), 3 + position);
      send_read(tag);
      send_noops(8);
      stream_drain();
      wait_bcs(30);
      if (issue_bc_of_tag[tag] != tags[tag].c + TrigDelayK + ReadHoldMargin) begin
        fail($sformatf("position %0d: read of tag %0d issued in BC %0d, expected %0d", position,
                       tag, issue_bc_of_tag[tag], tags[tag].c + TrigDelayK + ReadHoldMargin));
      end
    end
    drain("read in the next frame at each position");
  endtask

  // An unknown read queued behind a backlog, then the tag reused; duplicate reads
  task automatic test_unknown_and_duplicate();
    restart("unknown read");
    set_latency(30);
    issue_ok = 1'b0;
    send_trigger(4'b1111, 1);
    send_noops(1);
    send_read(4);
    send_read(5);
    send_read(9);
    send_trigger(4'b0100, 2);
    send_read(9);
    send_read(6);
    send_read(6);
    send_read(7);
    send_read(9);
    stream_drain();
    wait_bcs(30);
    issue_ok = 1'b1;
    drain("unknown read behind a backlog, reuse, duplicate reads");
  endtask

  // A read after its tag timed out is a non-owner read
  task automatic test_timeout();
    restart("timeout");
    set_latency(20);
    tag_timeout = 40;
    send_trigger(4'b1010, 5);
    send_noops(20);
    send_read(20);
    send_read(22);
    send_trigger(4'b0001, 6);
    send_read(27);
    drain("read after timeout discard");
    if (model_timeouts != 2) fail("timeout test expected two timeouts");
    tag_timeout = 0;
  endtask

  // A timeout read of every tag group goes to the columns two BCs after its timeout fires
  task automatic test_timeout_groups();
    restart("timeout in every tag group");
    set_latency(20);
    tag_timeout = 3;
    for (int unsigned group = 0; group < NumTags / 8; group++) begin
      send_trigger(4'b1000, 2 * group);
      send_noops(8);
    end
    drain("timeout reads of every tag group");
    for (int unsigned group = 0; group < NumTags / 8; group++) begin
      int unsigned tag = 8 * group;
      if (issue_bc_of_tag[tag] != timeout_bc[tag] + 2) begin
        fail($sformatf("timeout read of tag %0d issued in BC %0d, expected %0d", tag,
                       issue_bc_of_tag[tag], timeout_bc[tag] + 2));
      end
    end
    tag_timeout = 0;
  endtask

  // Non-owner reads fill their places; owner reads and timeouts still get theirs
  task automatic test_saturation();
    restart("saturation");
    set_latency(20);
    tag_timeout = 120;
    issue_ok = 1'b0;
    send_trigger(4'b1100, 0);
    send_trigger(4'b1000, 1);
    send_noops(2);
    send_read(0);
    for (int unsigned count = 0; count < OtherPlaces + 6; count++) send_read(32 + count % 20);
    send_read(1);
    stream_drain();
    wait_bcs(150);
    if (model_dropped != 6) fail($sformatf("saturation dropped %0d in the model", model_dropped));
    issue_ok = 1'b1;
    drain("read queue saturated with non-owner reads");
    tag_timeout = 0;
  endtask

  // No read goes out while the event builder has no room
  task automatic test_credits();
    restart("credits");
    set_latency(25);
    for (int unsigned base = 0; base < 8; base++) send_trigger(4'b1111, base);
    for (int unsigned tag = 0; tag < 32; tag++) send_read(tag);
    for (int unsigned round = 0; round < 40; round++) begin
      wait_phase(0);
      issue_ok = ($urandom_range(0, 2) == 0);
      wait_bcs(1 + $urandom_range(0, 4));
    end
    issue_ok = 1'b1;
    drain("reads under credits");
  endtask

  // Matrix reset: held tags and windows before the reset end are flagged
  task automatic test_matrix_reset();
    restart("matrix reset");
    set_latency(50);
    issue_ok = 1'b1;
    send_trigger(4'b1111, 0);
    send_trigger(4'b1111, 1);
    send_noops(1);
    for (int unsigned tag = 0; tag < 4; tag++) send_read(tag);
    stream_drain();
    wait_bcs(20);
    wait_phase(3);
    matrix_in_reset = 1'b1;
    send_read(4);
    send_trigger(4'b1111, 2);
    send_noops(2);
    stream_drain();
    wait_bcs(10);
    wait_phase(5);
    matrix_in_reset = 1'b0;
    for (int unsigned step = 0; step < 22; step++) begin
      send_trigger(4'b1001, 3 + step % 12);
      send_noops(1);
    end
    for (int unsigned tag = 5; tag < 12; tag++) send_read(tag);
    for (int unsigned tag = 12; tag < 64; tag++) send_read(tag);
    drain("matrix reset marks");
    $display("[tb_jr_trig] %0d reads carried the matrix reset flag", flagged_reads);
    if (flagged_reads < 20) fail("too few reads were flagged by the matrix reset");
  endtask

  // Windows of the first BCs after a periphery reset are flagged, later ones are not
  task automatic test_periphery_start();
    int unsigned flagged_before;
    int unsigned flagged_now;
    restart("periphery start");
    issue_ok = 1'b1;
    flagged_before = flagged_reads;

    // Name windows on both sides of the first unflagged one
    set_latency(bc_now() + 2 + DecodeBcs - start_end_bc + StartFlagBcs);
    $display("[tb_jr_trig] periphery start: first unflagged window %0d, latency %0d",
             start_end_bc, latency);
    for (int unsigned base = 0; base < 4; base++) send_trigger(4'b1111, base);
    for (int unsigned tag = 0; tag < 16; tag++) send_read(tag);
    drain("periphery start marks");
    flagged_now = flagged_reads - flagged_before;
    $display("[tb_jr_trig] periphery start: %0d of 16 reads flagged", flagged_now);
    if ((flagged_now == 0) || (flagged_now == 16)) begin
      fail("periphery start: the flagged windows do not end inside the triggered span");
    end
  endtask

  // Calibration strobes and injected samples
  task automatic test_calibration();
    restart("calibration");
    for (int unsigned index = 0; index < 3; index++) begin
      cal_phase = (index == 0) ? 0 : ((index == 1) ? 3 : 11);
      cal_delay = 7 * index;
      cal_width = index;
      send_cal(1);
      send_cal(3);
      send_noops(12);
      send_cal(2);
      send_noops(10);
      send_cal(3);
      send_noops(3);
      send_cal(0);
      send_noops(14);
      stream_drain();
      wait_bcs(40);
    end
    cal_delay = 1023;
    cal_width = 255;
    cal_phase = 5;
    send_cal(3);
    stream_drain();
    wait_bcs(1400);
    drain($sformatf("calibration, %0d fired, %0d ignored", cal_fired, cal_ignored));
  endtask

  // Periphery reset with tags held and reads queued, then the first access after it
  task automatic test_periphery_reset();
    restart("periphery reset");
    set_latency(100);
    issue_ok = 1'b0;
    for (int unsigned base = 0; base < 4; base++) send_trigger(4'b1111, base);
    for (int unsigned tag = 0; tag < 10; tag++) send_read(tag);
    stream_drain();
    wait_bcs(20);
    issue_ok = 1'b1;
    wait_phase(7);
    restart("after periphery reset");
    if (tags_pending != 0) fail("tags still in use after a periphery reset");
    for (int unsigned base = 0; base < 4; base++) send_trigger(4'b1111, base);
    for (int unsigned tag = 0; tag < 16; tag++) send_read(tag);
    drain("periphery reset in traffic");
  endtask

  // Force one copy of a triplicated register to a value for half a cycle
  `define UPSET_COPY(copy, value) \
    begin \
      force copy = value; \
      #(HalfPeriod / 2); \
      release copy; \
    end

  // Flip bits of one copy of a triplicated register of the unit for half a cycle
  task automatic upset_state();
    logic [2*NumTags-1:0] tag_copy;
    logic [$bits(u_dut.u_queue.u_state.u_copy_c.value_q)-1:0] queue_copy;
    logic [$bits(u_dut.u_table.u_start.u_copy_a.value_q)-1:0] start_copy;
    logic [$bits(u_dut.u_queue.u_entries.u_copy_b.value_q)-1:0] entries_copy;
    logic [$bits(u_dut.u_bcast.u_bcid_now.u_copy_c.value_q)-1:0] bcid_copy;
    logic [$bits(u_dut.u_bcast.u_history.u_copy_a.value_q)-1:0] history_copy;
    @(negedge clk_480);
    tag_copy = u_dut.u_table.u_state.u_copy_b.value_q;
    queue_copy = u_dut.u_queue.u_state.u_copy_c.value_q;
    start_copy = u_dut.u_table.u_start.u_copy_a.value_q;
    entries_copy = u_dut.u_queue.u_entries.u_copy_b.value_q;
    bcid_copy = u_dut.u_bcast.u_bcid_now.u_copy_c.value_q;
    history_copy = u_dut.u_bcast.u_history.u_copy_a.value_q;
    case ($urandom_range(0, 5))
      0:
        `UPSET_COPY(u_dut.u_table.u_state.u_copy_b.value_q,
                    tag_copy ^ (1 << $urandom_range(0, 127)))
      1: `UPSET_COPY(u_dut.u_queue.u_state.u_copy_c.value_q, ~queue_copy)
      2: `UPSET_COPY(u_dut.u_table.u_start.u_copy_a.value_q, ~start_copy)
      3: `UPSET_COPY(u_dut.u_queue.u_entries.u_copy_b.value_q, ~entries_copy)
      4: `UPSET_COPY(u_dut.u_bcast.u_bcid_now.u_copy_c.value_q, ~bcid_copy)
      default: `UPSET_COPY(u_dut.u_bcast.u_history.u_copy_a.value_q, ~history_copy)
    endcase
    upsets++;

    // Leave the corrected copy one clean cycle before the next upset
    repeat (2) @(negedge clk_480);
  endtask

  // Random traffic with random back-pressure, credits, event lengths and upsets
  task automatic test_random();
    restart("random");
    set_latency(16 + $urandom_range(0, 300));
    tag_timeout = 900;
    ready_percent = 70;
    liveness_on = 1'b0;
    free_delay_min = 5;
    free_delay_max = 2000;
    for (int unsigned step = 0; step < 700; step++) begin
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 40) begin
        send_trigger($urandom_range(1, 15), $urandom_range(0, 15));
      end else if (pick < 75) begin
        send_read($urandom_range(0, 63));
      end else if (pick < 78) begin
        send_bcr();
      end else if (pick < 80) begin
        wait_phase(0);
        issue_ok = !issue_ok;
      end else if (pick < 82) begin
        upset_state();
      end else begin
        send_noops(1);
      end
    end
    issue_ok = 1'b1;
    ready_percent = 100;
    drain($sformatf("random traffic with %0d upsets", upsets));
    tag_timeout = 0;
    liveness_on = 1'b1;
    free_delay_min = 20;
    free_delay_max = 200;
  endtask

  // Trigger eight consecutive BCs and read their tags at once, so the reads go out close together
  task automatic send_read_burst(input int unsigned base);
    send_trigger(4'b1111, base);
    send_trigger(4'b1111, base + 1);
    for (int unsigned tag = 4 * base; tag < 4 * base + 8; tag++) send_read(tag);
    stream_drain();
  endtask

  // Start a matrix reset in phases 1 to 9, while an owner read waits for its hand-over or at a
  // random time, and end it a few BCs later. The nonblocking writes keep the change out of this
  // negedge's model step, and the model takes it from the design's own sample.
  task automatic reset_during_delay();
    int unsigned waited = 0;
    if ($urandom_range(0, 1) == 0) begin
      do begin
        @(negedge clk_480);
        waited++;
      end while (!(desc_valid && desc.owner && (phase_now() >= 1) && (phase_now() <= 9))
                 && (waited < 40 * EdgesPerBc));
    end else begin
      wait_bcs($urandom_range(12, 40));
      wait_phase($urandom_range(1, 9));
    end
    matrix_in_reset <= 1'b1;
    wait_bcs($urandom_range(1, 4));
    wait_phase($urandom_range(1, 9));
    matrix_in_reset <= 1'b0;
  endtask

  // Owner reads whose hand-over to the event builder is delayed: fixed delays, fixed delays
  // alternating with immediate hand-overs, and random delays with matrix resets during them
  task automatic test_handover_delay();
    int unsigned fixed_delays[] = '{1, 3, 6, 10, 11, 12, 13, 25};
    restart("hand-over delay");
    set_latency(20);
    issue_ok = 1'b1;
    liveness_on = 1'b0;
    free_delay_min = 2 * EdgesPerBc + 1;
    free_delay_max = 100;
    late_reads = 0;
    late_flagged = 0;
    dropped_reads = 0;
    close_reads = 0;
    foreach (fixed_delays[index]) begin
      delay_mode = DELAY_FIXED;
      delay_fixed = fixed_delays[index];
      send_read_burst((4 * index) % 16);
      drain($sformatf("hand-over delayed by %0d cycles", delay_fixed));
      delay_mode = DELAY_ALTERNATE;
      delay_flip = 1'b0;
      send_read_burst((4 * index + 2) % 16);
      drain($sformatf("hand-over delayed by %0d cycles and by none, alternately", delay_fixed));
    end

    delay_mode = DELAY_RANDOM;
    delay_max  = 30;
    for (int unsigned round = 0; round < 32; round++) begin
      fork
        send_read_burst((2 * round) % 16);
        if (round % 4 != 3) reset_during_delay();
      join
      drain($sformatf("random hand-over delays, round %0d", round));
    end
    delay_mode = DELAY_OFF;
    liveness_on = 1'b1;
    free_delay_min = 20;
    free_delay_max = 200;
    $display("[tb_jr_trig] delayed hand-overs: %0d late, %0d flagged by a reset in the delay, %0d dropped by a reset before the word, %0d started in the BC after the read before",
             late_reads, late_flagged, dropped_reads, close_reads);
    if ((late_reads == 0) || (late_flagged == 0) || (dropped_reads == 0) || (close_reads == 0)) begin
      fail("delayed hand-overs missed a late read, a reset flag, a dropped read or close reads");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frame generator

  // Reset into streaming tests; the latency is then written through the register stand-in
  task automatic stream_restart(input string step);
    legacy_mode = 1'b0;
    restart(step);
  endtask

  // Write the latency and frame length, wait until the stream's windows follow the BC reset of
  // the restart, and enable streaming
  task automatic stream_enter(input int unsigned length_latency, input int unsigned code);
    send_write(RegLatencyAddr, length_latency);
    send_write(RegFrameLengthAddr, code);
    stream_drain();
    wait_bcs(length_latency + 4);
    send_write(RegStreamCtrlAddr, 1);
  endtask

  // Leave streaming mode and wait for the exit
  task automatic stream_leave();
    int unsigned waited = 0;
    send_write(RegStreamCtrlAddr, 0);
    stream_drain();
    while (model_streaming && (waited < 200)) begin
      wait_bcs(1);
      waited++;
    end
    if (model_streaming) fail("streaming did not end");
  endtask

  task automatic stream_report(input string step);
    string lengths = "";
    foreach (frame_lengths[length]) lengths = {lengths, $sformatf(" %0d:%0d", length,
                                                                  frame_lengths[length])};
    $display("[tb_jr_trig] %s: %0d entries, %0d exits, frames accepted %0d refused %0d, %0d frame reads, ignored positions %0d, frame lengths%s",
             step, stream_entries, stream_exits, frames_accepted, frames_refused, frame_reads,
             model_ignored, lengths);
  endtask

  // Random command traffic during a stream: trigger frames, reads and BC resets
  task automatic stream_traffic(input int unsigned steps, input int unsigned bcr_percent);
    for (int unsigned step = 0; step < steps; step++) begin
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 30) begin
        send_trigger($urandom_range(1, 15), $urandom_range(0, 15));
      end else if (pick < 60) begin
        send_read($urandom_range(0, 63));
      end else if (pick < 60 + bcr_percent) begin
        send_bcr();
      end else begin
        send_noops(1);
      end
    end
    stream_drain();
  endtask

  // Every frame length, BC resets at several offsets, small timeouts, reads of frame tags and of
  // command-pending tags, and trigger frames across the entry and the exit
  task automatic test_stream_frames();
    for (int unsigned code = 0; code < 4; code++) begin
      int unsigned timeouts_before;
      stream_restart($sformatf("stream frames of %0d BCs", 8 << code));
      tag_timeout = (code == 3) ? 1 : 2 + code;
      free_delay_min = 20;
      free_delay_max = 150;

      // Tags left pending by trigger commands before the stream, read during it
      send_trigger(4'b1010, 9);
      send_trigger(4'b0110, 13);
      stream_enter(16 + 7 * code, code);
      for (int unsigned position = 0; position < 6; position++) begin
        send_trigger(4'b1111, 2 * position + 1);
      end
      stream_traffic(40, 4);
      send_read(36);
      send_read(38);
      send_read(53);
      send_read(54);
      stream_traffic(60, 6);
      for (int unsigned position = 0; position < 4; position++) begin
        send_trigger(4'b1111, 2 * position);
      end
      stream_leave();
      for (int unsigned position = 0; position < 4; position++) begin
        send_trigger(4'b1111, 2 * position);
      end
      for (int unsigned tag = 0; tag < NumTags; tag++) send_read(tag);
      timeouts_before = model_timeouts;
      drain($sformatf("stream of %0d-BC frames, TAG_TIMEOUT %0d", 8 << code, tag_timeout));
      stream_report($sformatf("frames of %0d BCs", 8 << code));
    end
    tag_timeout = 0;
    free_delay_min = 20;
    free_delay_max = 200;
  endtask

  // Every tag busy at the entry: frames are refused until reads free tags, and the rotation
  // passes over tags that trigger commands hold
  task automatic test_stream_tags();
    int unsigned refused_before;
    stream_restart("stream tags");
    tag_timeout = 0;
    for (int unsigned base = 0; base < 16; base++) send_trigger(4'b1111, base);
    refused_before = frames_refused;
    stream_enter(20, 0);
    stream_drain();
    wait_bcs(60);
    if (frames_refused == refused_before) fail("no frame was refused with every tag busy");

    // Free a few tags out of order; the rotation takes them in ascending order after the last
    send_read(5);
    send_read(40);
    send_read(41);
    send_read(63);
    send_read(2);
    stream_drain();
    wait_bcs(120);
    for (int unsigned tag = 0; tag < NumTags; tag += 3) send_read(tag);
    stream_drain();
    wait_bcs(100);
    for (int unsigned tag = 0; tag < NumTags; tag++) send_read(tag);
    stream_drain();
    wait_bcs(100);
    stream_leave();
    drain("stream with every tag busy at the entry");
    stream_report("stream tags");
  endtask

  // LATENCY and FRAME_LENGTH writes while enabled and while streaming are held until the next
  // entry, in both directions; a LATENCY write in triggered mode acts at once
  task automatic test_stream_writes();
    stream_restart("held writes");
    tag_timeout = 3;
    stream_enter(30, 1);
    stream_traffic(10, 0);
    send_write(RegLatencyAddr, 20);
    send_write(RegFrameLengthAddr, 0);
    stream_traffic(10, 0);
    send_write(RegLatencyAddr, 45);
    stream_traffic(10, 3);
    stream_leave();
    wait_bcs(8);
    send_write(RegLatencyAddr, 25);
    send_write(RegStreamCtrlAddr, 1);
    send_write(RegLatencyAddr, 61);
    stream_traffic(30, 3);
    send_write(RegFrameLengthAddr, 3);
    send_write(RegLatencyAddr, 17);
    stream_traffic(30, 3);
    stream_leave();

    // 64-BC frames: a LATENCY write after the enable is cleared but before the exit is held too
    send_write(RegStreamCtrlAddr, 1);
    stream_traffic(40, 0);

    // Start the two writes early in a frame, so both are released before it ends
    while (!model_streaming || (bc_now() - frame_first_bc > 2)) wait_bcs(1);
    send_write(RegStreamCtrlAddr, 0);
    send_write(RegLatencyAddr, 19);
    stream_drain();
    if (!model_streaming) fail("the stream ended before the LATENCY write of its last frame");
    stream_leave();
    send_write(RegStreamCtrlAddr, 1);
    stream_traffic(60, 2);
    stream_leave();
    send_write(RegLatencyAddr, 16);
    stream_traffic(20, 0);
    for (int unsigned tag = 0; tag < NumTags; tag++) send_read(tag);
    drain("held LATENCY and FRAME_LENGTH writes");
    stream_report("held writes");
    tag_timeout = 0;
  endtask

  // Enable writes released in the BC whose window starts a frame: the entry waits for the next
  // frame, the exit happens in that BC. A latency that is a multiple of four and 8-BC frames
  // put frame starts on the command frame grid, and the attempts cover both halves of it.
  task automatic test_stream_edges();
    int unsigned entries_before = edge_entries;
    int unsigned exits_before = edge_exits;
    stream_restart("stream edges");
    send_write(RegLatencyAddr, 32);
    send_write(RegFrameLengthAddr, 0);
    for (int unsigned attempt = 0; attempt < 4; attempt++) begin
      send_bcr();
      send_noops(attempt % 2);
      stream_drain();
      wait_bcs(40);
      send_noops(attempt / 2);
      send_write(RegStreamCtrlAddr, 1);
      send_trigger(4'b1111, 4 * attempt);
      send_trigger(4'b1111, 4 * attempt + 1);
      stream_traffic(12, 0);
      send_noops(attempt / 2);
      send_write(RegStreamCtrlAddr, 0);
      send_trigger(4'b1111, 4 * attempt + 2);
      send_trigger(4'b1111, 4 * attempt + 3);
      stream_leave();
    end
    for (int unsigned tag = 0; tag < NumTags; tag++) send_read(tag);
    drain("enable writes in a frame's first BC");
    $display("[tb_jr_trig] stream edges: %0d entry writes and %0d exit writes in a frame's first BC",
             edge_entries - entries_before, edge_exits - exits_before);
    if ((edge_entries == entries_before) || (edge_exits == exits_before)) begin
      fail("no enable write was released in a BC whose window starts a frame");
    end
  endtask

  // Flip one copy of a triplicated register of the stream for half a cycle
  task automatic upset_stream_state();
    logic [$bits(u_dut.u_stream.u_force.u_copy_a.value_q)-1:0] force_copy;
    logic [$bits(u_dut.u_stream.u_mode.u_copy_b.value_q)-1:0] mode_copy;
    logic [$bits(u_dut.u_stream.u_frame.u_copy_c.value_q)-1:0] frame_copy;
    logic [$bits(u_dut.u_stream.u_search.u_copy_a.value_q)-1:0] search_copy;
    logic [$bits(u_dut.u_table.u_frame_info.u_copy_b.value_q)-1:0] info_copy;
    logic [$bits(u_dut.u_table.u_first_ts.u_copy_c.value_q)-1:0] first_ts_copy;
    @(negedge clk_480);
    force_copy = u_dut.u_stream.u_force.u_copy_a.value_q;
    mode_copy = u_dut.u_stream.u_mode.u_copy_b.value_q;
    frame_copy = u_dut.u_stream.u_frame.u_copy_c.value_q;
    search_copy = u_dut.u_stream.u_search.u_copy_a.value_q;
    info_copy = u_dut.u_table.u_frame_info.u_copy_b.value_q;
    first_ts_copy = u_dut.u_table.u_first_ts.u_copy_c.value_q;
    case ($urandom_range(0, 5))
      0: `UPSET_COPY(u_dut.u_stream.u_force.u_copy_a.value_q, ~force_copy)
      1: `UPSET_COPY(u_dut.u_stream.u_mode.u_copy_b.value_q, ~mode_copy)
      2: `UPSET_COPY(u_dut.u_stream.u_frame.u_copy_c.value_q, ~frame_copy)
      3: `UPSET_COPY(u_dut.u_stream.u_search.u_copy_a.value_q, ~search_copy)
      4: `UPSET_COPY(u_dut.u_table.u_frame_info.u_copy_b.value_q, ~info_copy)
      default: `UPSET_COPY(u_dut.u_table.u_first_ts.u_copy_c.value_q, ~first_ts_copy)
    endcase
    upsets++;
    repeat (2) @(negedge clk_480);
  endtask

  // Random streams with matrix resets, back-pressure, mode changes and BC resets, and upsets of
  // the stream's triplicated registers
  task automatic test_stream_random();
    stream_restart("stream random");
    tag_timeout = $urandom_range(0, 1) ? 0 : $urandom_range(1, 6);

    // Delay hand-overs at random, which frame reads, one every few BCs, meet often
    ready_percent = 70;

    // An event cannot end before its read went out on the broadcast, two BCs after the handshake
    free_delay_min = 2 * EdgesPerBc + 1;
    free_delay_max = 400;
    liveness_on = 1'b0;
    stream_enter(16 + $urandom_range(0, 40), $urandom_range(0, 3));
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned pick = $urandom_range(0, 9);
      stream_traffic(8, 5);
      if (pick == 0) begin
        send_write(RegStreamCtrlAddr, $urandom_range(0, 1));
      end else if (pick == 1) begin
        send_write(RegLatencyAddr, 16 + $urandom_range(0, 60));
      end else if (pick == 2) begin
        send_write(RegFrameLengthAddr, $urandom_range(0, 3));
      end else if (pick == 3) begin
        wait_phase($urandom_range(0, 11));
        matrix_in_reset = 1'b1;
        wait_bcs($urandom_range(1, 12));
        wait_phase($urandom_range(0, 11));
        matrix_in_reset = 1'b0;
      end else if (pick == 4) begin
        wait_phase(0);
        issue_ok = !issue_ok;
      end else if (pick == 5) begin
        send_write(RegStreamCtrlAddr, 1);
      end else if (pick == 6) begin
        repeat (4) begin
          wait_bcs($urandom_range(0, 3));
          upset_stream_state();
        end
      end
    end
    issue_ok = 1'b1;
    ready_percent = 100;
    stream_leave();
    for (int unsigned tag = 0; tag < NumTags; tag++) send_read(tag);
    drain($sformatf("random streams, %0d upsets in all", upsets));
    stream_report("random streams");
    liveness_on = 1'b1;
    free_delay_min = 20;
    free_delay_max = 200;
    tag_timeout = 0;
  endtask

  // A periphery reset in a stream ends it without a read, and triggered mode follows
  task automatic test_stream_reset();
    stream_restart("stream reset");
    stream_enter(24, 1);
    stream_traffic(20, 0);
    stream_drain();
    wait_phase(4);
    stream_restart("after a periphery reset in a stream");
    if (streaming) fail("streaming after a periphery reset");
    send_write(RegLatencyAddr, 30);
    for (int unsigned base = 0; base < 4; base++) send_trigger(4'b1111, base);
    for (int unsigned tag = 0; tag < 16; tag++) send_read(tag);
    drain("triggered mode after a periphery reset in a stream");
  endtask

  // Stop a hung run
  initial begin
    wait_bcs(WatchdogBcs);
    $display("tb_jr_trig: FAIL, watchdog expired after %0d BCs", WatchdogBcs);
    $fatal(1, "watchdog");
  end

  initial begin
    // Start high so the first reset is an edge
    rst_n = 1'b1;
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    latency = 100;
    tag_timeout = 0;
    matrix_in_reset = 1'b0;
    issue_ok = 1'b1;
    desc_ready = 1'b1;
    free_valid = 1'b0;
    free_tag = '0;
    cal_delay = '0;
    cal_phase = '0;
    cal_width = 8'd4;
    cal_amp = 10'h155;
    ready_percent = 100;
    delay_mode = DELAY_OFF;
    liveness_on = 1'b1;
    free_delay_min = 20;
    free_delay_max = 200;
    cal_fired = 0;
    cal_ignored = 0;
    legacy_mode = 1'b1;
    legacy_write = 1'b0;
    legacy_latency = '0;
    frames_accepted = 0;
    frames_refused = 0;
    frame_reads = 0;
    stream_entries = 0;
    stream_exits = 0;
    edge_entries = 0;
    edge_exits = 0;
    straddles = 0;
    stream_owner_reads = 0;
    frame_tag_reads = 0;
    enable_write_bc = 0;
    $display("[tb_jr_trig] start");
    if (!$test$plusargs("stream_only")) begin
      test_consecutive();
      test_read_after_trigger();
      test_bcr();
      test_unknown_and_duplicate();
      test_timeout();
      test_timeout_groups();
      test_saturation();
      test_credits();
      test_matrix_reset();
      test_calibration();
      test_periphery_reset();
      test_periphery_start();
      test_latency_limits();
      test_random();
      test_handover_delay();
    end
    test_stream_frames();
    test_stream_tags();
    test_stream_writes();
    test_stream_edges();
    test_stream_random();
    test_stream_reset();
    $display("[tb_jr_trig] trigger frames with ignored and taken positions: %0d", straddles);
    $display("[tb_jr_trig] read commands in streams: %0d owner reads of command tags, %0d of frame tags",
             stream_owner_reads, frame_tag_reads);
    if ((stream_owner_reads == 0) || (frame_tag_reads == 0)) begin
      fail("read commands in streams missed command-pending or frame tags");
    end
    if (straddles == 0) fail("no trigger frame had positions on both sides of a stream edge");
    if (cal_amp_out != cal_amp) fail("amplitude code not passed on");
    if (errors == 0) begin
      $display("tb_jr_trig: PASS, %0d checks", checks);
    end else begin
      $display("tb_jr_trig: FAIL, %0d errors in %0d checks", errors, checks);
    end
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $fatal(1, "tb_jr_trig failed");
    $finish;
  end

  `undef UPSET_COPY

endmodule
