// Streaming mode: frames, internal triggers and frame tags

module jr_trig_stream
  import jr_pkg::*;
  import jr_regs_pkg::*;
  import jr_trig_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               bx_valid_i,
    input  logic          [    PhaseWidth-1:0] bx_phase_i,
    input  logic                               cfg_stream_enable_i,
    input  stream_write_t                      cfg_stream_write_i,
    input  logic          [     BcidWidth-1:0] bcast_stream_bcid_i,
    input  logic          [       NumTags-1:0] table_stream_free_i,
    output logic          [  LatencyWidth-1:0] stream_latency_o,
    output logic          [FrameCodeWidth-1:0] stream_frame_code_o,
    output logic                               stream_streaming_o,
    output stream_trig_t                       stream_bcast_trig_o,
    output frame_take_t                        stream_take_o,
    output logic                               stream_table_start_valid_o,
    output logic                               stream_table_refresh_valid_o,
    output logic                               stream_table_read_valid_o,
    output logic          [      TagWidth-1:0] stream_table_tag_o,
    output logic                               stream_cfg_accepted_o,
    output logic                               stream_cfg_refused_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumTags / GroupSize;
  localparam int unsigned GroupWidth = $clog2(NumGroups);
  localparam int unsigned MemberWidth = $clog2(GroupSize);
  localparam int unsigned FrameBitsMin = $clog2(FrameLengthMin);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(PhasesPerBc - 1);

  // A frame's tag is applied in this phase of the BC after its first window was named, as soon
  // as the search has ended. Only trigger commands in phase 10 make a free tag busy, so the tag
  // that was free in phase 11 is still free.
  localparam logic [PhaseWidth-1:0] ApplyPhase = PhaseWidth'(1);

  // Phase marks of the decision and of the tag, set one cycle ahead
  typedef struct packed {
    logic decide;
    logic apply;
  } phase_marks_t;

  typedef struct packed {
    logic [LatencyWidth-1:0]   latency;
    logic [FrameCodeWidth-1:0] frame_code;
  } force_t;

  localparam force_t ForceReset = '{
      latency: RegLatencyReset[RegLatencyLatencyLsb+:LatencyWidth],
      frame_code: RegFrameLengthReset[RegFrameLengthCodeLsb+:FrameCodeWidth]
  };

  typedef struct packed {
    logic streaming;
    logic enable_seen;
  } mode_t;

  typedef struct packed {
    logic                accepted;
    logic [TagWidth-1:0] tag;
    logic [TagWidth-1:0] last_tag;
  } frame_t;

  localparam frame_t FrameReset = '{accepted: 1'b0, tag: '0, last_tag: TagWidth'(NumTags - 1)};

  typedef struct packed {
    logic                   any_after;
    logic [MemberWidth-1:0] first_after;
    logic                   any;
    logic [MemberWidth-1:0] first;
  } group_t;

  typedef struct packed {
    logic                   pending;
    group_t [NumGroups-1:0] groups;
  } search_t;

  typedef struct packed {
    logic                found;
    logic [TagWidth-1:0] tag;
  } choice_t;

  force_t                        force_q;
  force_t                        force_d;
  logic                          force_enable;
  mode_t                         mode_q;
  mode_t                         mode_d;
  frame_t                        frame_q;
  frame_t                        frame_d;
  logic                          frame_enable;
  search_t                       search_q;
  search_t                       search_d;
  logic                          search_enable;
  choice_t                       choice_q;
  choice_t                       choice_d;
  phase_marks_t                  marks_q;
  phase_marks_t                  marks_d;
  logic                          decide;
  logic                          apply;
  logic                          frame_start;
  logic                          entry;
  logic                          boundary;
  logic                          leave;
  logic                          new_frame;
  logic                          trigger;
  logic         [   NumTags-1:0] after;
  logic         [   NumTags-1:0] free_after;
  logic         [ NumGroups-1:0] group_after;
  logic         [ NumGroups-1:0] group_any;
  logic         [GroupWidth-1:0] pick_group;
  logic                          accepted_q;
  logic                          refused_q;

  // Decode the phases a cycle ahead, because the phase input arrives too late to select the 64
  // start times of the tag table. The phase runs on by one in every cycle once it is found.
  assign marks_d.decide = bx_valid_i && (bx_phase_i == LastPhase - 1'b1);
  assign marks_d.apply  = bx_valid_i && (bx_phase_i == ApplyPhase - 1'b1);

  jr_tmr_reg #(
      .Width     ($bits(phase_marks_t)),
      .ResetValue('0)
  ) u_marks (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .data_i  (marks_d),
      .data_o  (marks_q)
  );

  assign decide = marks_q.decide;

  // ---------------------------------------------------------------------------
  // Latency and frame length in force

  // A LATENCY write acts at once only in triggered mode with STREAM_CTRL.enable clear, and an
  // entry write latches both registers; any other write is held in the register
  assign force_enable = (cfg_stream_write_i.latency_write || cfg_stream_write_i.entry_write)
      && !mode_q.streaming;

  always_comb begin
    force_d.latency = cfg_stream_write_i.latency;
    force_d.frame_code = cfg_stream_write_i.entry_write ? cfg_stream_write_i.frame_code
        : force_q.frame_code;
  end

  jr_tmr_reg #(
      .Width     ($bits(force_t)),
      .ResetValue(ForceReset)
  ) u_force (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(force_enable),
      .data_i  (force_d),
      .data_o  (force_q)
  );

  // ---------------------------------------------------------------------------
  // Mode decision in phase 11

  // Find whether the window named in this BC starts a frame of the length in force
  always_comb begin
    frame_start = (bcast_stream_bcid_i[FrameBitsMin-1:0] == '0);
    for (int unsigned bit_index = 0; bit_index < (1 << FrameCodeWidth) - 1; bit_index++) begin
      if ((32'(force_q.frame_code) > bit_index) && bcast_stream_bcid_i[FrameBitsMin+bit_index])
      begin
        frame_start = 1'b0;
      end
    end
  end

  // Enter only with an enable seen at the end of an earlier BC, so the latch of the entry write
  // has reached the window lookup
  assign entry = !mode_q.streaming && cfg_stream_enable_i && mode_q.enable_seen && frame_start;
  assign boundary = mode_q.streaming && frame_start;
  assign leave = boundary && !cfg_stream_enable_i;
  assign new_frame = entry || (boundary && cfg_stream_enable_i);
  assign trigger = entry || (mode_q.streaming && !leave);

  always_comb begin
    mode_d.streaming   = trigger;
    mode_d.enable_seen = cfg_stream_enable_i;
  end

  jr_tmr_reg #(
      .Width     ($bits(mode_t)),
      .ResetValue('0)
  ) u_mode (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(decide),
      .data_i  (mode_d),
      .data_o  (mode_q)
  );

  // ---------------------------------------------------------------------------
  // Tag search of a new frame: groups of eight in phase 11, the group in the next cycle

  always_comb begin
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      after[tag] = (TagWidth'(tag) > frame_q.last_tag);
    end
  end

  assign free_after = table_stream_free_i & after;

  always_comb begin
    search_d = search_q;
    if (decide) begin
      search_d.pending = new_frame;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        search_d.groups[group] = '0;
        for (int member = GroupSize - 1; member >= 0; member--) begin
          if (free_after[group*GroupSize+member]) begin
            search_d.groups[group].any_after   = 1'b1;
            search_d.groups[group].first_after = MemberWidth'(member);
          end
          if (table_stream_free_i[group*GroupSize+member]) begin
            search_d.groups[group].any   = 1'b1;
            search_d.groups[group].first = MemberWidth'(member);
          end
        end
      end
    end else if (apply) begin
      search_d.pending = 1'b0;
    end
  end

  assign search_enable = decide || apply;

  jr_tmr_reg #(
      .Width     ($bits(search_t)),
      .ResetValue('0)
  ) u_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(search_enable),
      .data_i  (search_d),
      .data_o  (search_q)
  );

  // Take the lowest group with a free tag after the last frame's, else wrap to the lowest group
  // with any free tag
  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      group_after[group] = search_q.groups[group].any_after;
      group_any[group]   = search_q.groups[group].any;
    end
  end

  always_comb begin
    pick_group = '0;
    if (group_after != '0) begin
      for (int group = NumGroups - 1; group >= 0; group--) begin
        if (group_after[group]) pick_group = GroupWidth'(group);
      end
    end else begin
      for (int group = NumGroups - 1; group >= 0; group--) begin
        if (group_any[group]) pick_group = GroupWidth'(group);
      end
    end
  end

  always_comb begin
    choice_d.found = (group_any != '0);
    choice_d.tag = {
      pick_group,
      (group_after != '0) ? search_q.groups[pick_group].first_after
          : search_q.groups[pick_group].first
    };
  end

  jr_tmr_reg #(
      .Width     ($bits(choice_t)),
      .ResetValue('0)
  ) u_choice (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(search_q.pending),
      .data_i  (choice_d),
      .data_o  (choice_q)
  );

  // ---------------------------------------------------------------------------
  // Running frame

  assign apply = search_q.pending && marks_q.apply;

  always_comb begin
    frame_d = frame_q;
    frame_d.accepted = choice_q.found;
    if (choice_q.found) begin
      frame_d.tag = choice_q.tag;
      frame_d.last_tag = choice_q.tag;
    end
  end

  assign frame_enable = apply;

  jr_tmr_reg #(
      .Width     ($bits(frame_t)),
      .ResetValue(FrameReset)
  ) u_frame (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(frame_enable),
      .data_i  (frame_d),
      .data_o  (frame_q)
  );

  // ---------------------------------------------------------------------------
  // Internal trigger, trigger time and frame read of this BC

  always_comb begin
    stream_bcast_trig_o.valid = decide && trigger;
    stream_bcast_trig_o.first = new_frame;
    stream_bcast_trig_o.accepted = !new_frame && frame_q.accepted;
    stream_bcast_trig_o.tag = new_frame ? '0 : frame_q.tag;
  end

  // Give every free tag the trigger time of a new frame's first window, so the timeout scan finds
  // it in whichever tag the search takes
  assign stream_table_start_valid_o = decide && new_frame;
  assign stream_table_refresh_valid_o = decide && trigger && !new_frame && frame_q.accepted;
  assign stream_table_read_valid_o = decide && boundary && frame_q.accepted;
  assign stream_table_tag_o = frame_q.tag;

  assign stream_take_o = '{valid: apply, found: choice_q.found, tag: choice_q.tag};

  // Count each frame once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      refused_q  <= 1'b0;
    end else begin
      accepted_q <= apply && choice_q.found;
      refused_q  <= apply && !choice_q.found;
    end
  end

  assign stream_latency_o = force_q.latency;
  assign stream_frame_code_o = force_q.frame_code;
  assign stream_streaming_o = mode_q.streaming;
  assign stream_cfg_accepted_o = accepted_q;
  assign stream_cfg_refused_o = refused_q;

endmodule
